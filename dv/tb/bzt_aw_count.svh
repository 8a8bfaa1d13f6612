// Write-backs per row, counted on AW, included in a test module

  int aw_of_row[longint unsigned];

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.awvalid && tb.awready) begin
      longint unsigned index;
      index = tb.awaddr >> 8;
      aw_of_row[index] = aw_of_row.exists(index) ? aw_of_row[index] + 1 : 1;
    end
  end

  function automatic int writes_to(input int table_id, input row_t row);
    longint unsigned index;
    index = ref_model.row_addr(table_id, row) >> 8;
    return aw_of_row.exists(index) ? aw_of_row[index] : 0;
  endfunction

// Table flush and invalidate while updates of the table keep arriving

module tb_corner_flush_updates;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  localparam int Rows = 24;
  localparam int Rounds = 8;

  row_t      rows[Rows];
  row_data_t versions[Rows][$];
  bit        watching;

  // Record every value of each row in acceptance order, as the model applies the updates
  always @(negedge tb.clk) begin
    if (watching) begin
      for (int index = 0; index < Rows; index++) begin
        row_data_t value;
        value = ref_model.image[ref_model.row_addr(0, rows[index]) >> 8];
        if (value !== versions[index][$]) versions[index].push_back(value);
      end
    end
  end

  // Position of a memory row among the recorded values, or -1
  function automatic int version_of(input int index, input row_data_t value);
    for (int version = versions[index].size() - 1; version >= 0; version--) begin
      if (versions[index][version] === value) return version;
    end
    return -1;
  endfunction

  // Stream of updates and lookups of the table's rows
  task automatic stream(input int requests);
    for (int count = 0; count < requests; count++) begin
      int index;
      index = $urandom_range(0, Rows - 1);
      if ($urandom_range(1, 100) <= 75) tb.update(0, 0, rows[index], random_payload(1'b0), $urandom_range(0, 6));
      else tb.lookup(0, 0, rows[index], $urandom_range(0, 6));
      if ($urandom_range(1, 100) <= 30) tb.update(1, 1, row_t'($urandom_range(0, 63)), random_payload(1'b0));
    end
  endtask

  initial begin
    tb.setup("tb_corner_flush_updates", 3_000_000, 1 << 20);

    // Six rows in each of four sets, two ways allowed, so rows are evicted during the walks
    for (int index = 0; index < Rows; index++) begin
      int set;
      set = tb.set_of(0, row_t'(40 + index / 6));
      rows[index] = tb.row_in_set(0, set, index % 6 == 0 ? row_t'(40 + index / 6) : rows[index-1] + 1);
      void'(ref_model.row_value(ref_model.row_addr(0, rows[index]), FMT_FP32));
      versions[index].push_back(ref_model.image[ref_model.row_addr(0, rows[index]) >> 8]);
    end
    tb.u_apb.set_way_mask(0, 16'h0003);
    tb.u_mem.write_latency_min = 100;
    tb.u_mem.write_latency_max = 400;
    watching = 1'b1;

    for (int round = 0; round < Rounds; round++) begin
      int floor[Rows];
      logic [31:0] done;
      longint unsigned start_cycle;
      int later;

      // Start the stream, and write the flush once it is under way
      stream(400);
      repeat (300 + 100 * round) @(posedge tb.clk);
      foreach (floor[index]) floor[index] = versions[index].size() - 1;
      $display("tb_corner_flush_updates: round %0d, %s of table 0 at cycle %0d", round,
               round % 2 ? "invalidate" : "flush", cycle);
      tb.u_apb.write(RegMaintCmd, {13'h0, 3'd0, 2'b00, 6'd0, 4'h0, SCOPE_TABLE,
                                   round % 2 ? MAINT_INVALIDATE : MAINT_FLUSH});
      start_cycle = cycle;
      do tb.u_apb.read(RegMaintDone, done); while (!done[0] && cycle - start_cycle < 200000);
      if (!done[0]) fail("tb_corner_flush_updates: command not done");

      // Every update accepted before the command is in memory, and later ones may be. An invalidate
      // also writes every dirty row, so the same holds for it
      later = 0;
      foreach (rows[index]) begin
        int version;
        version = version_of(index, tb.u_mem.peek_row(ref_model.row_addr(0, rows[index])));
        if (version < floor[index]) begin
          fail($sformatf("tb_corner_flush_updates: round %0d row %0d holds version %0d in memory, the flush owed %0d of %0d",
                         round, rows[index], version, floor[index], versions[index].size() - 1));
        end
        if (version > floor[index]) later++;
      end
      $display("tb_corner_flush_updates: round %0d done after %0d cycles, %0d rows already hold later updates",
               round, cycle - start_cycle, later);
      tb.u_apb.write(RegMaintDone, 32'h1);
      tb.wait_idle(200000, "stream");
    end

    watching = 1'b0;
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

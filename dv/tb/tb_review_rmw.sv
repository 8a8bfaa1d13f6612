// Read-modify-write ordering against later requests to the row

module tb_review_rmw;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.setup("tb_review_rmw", 3_000_000, 1 << 24);

    // Update then lookup of a resident row in consecutive slots
    $display("tb_review_rmw: update then lookup in consecutive slots");
    for (int index = 0; index < 24; index++) begin
      row_t row;
      row = row_t'(200 + index);
      tb.lookup(index % 2, index % 2, row);
      tb.wait_idle(5000, "residency");
      tb.update(index % 2, index % 2, row, random_payload(1'b0));
      tb.lookup(index % 2, index % 2, row);
      tb.update(index % 2, index % 2, row, random_payload(1'b1));
      tb.update(index % 2, index % 2, row, random_payload(1'b0));
      tb.lookup(index % 2, index % 2, row);
      tb.lookup(index % 2, index % 2, row);
      tb.wait_idle(5000, "update then lookup");
    end

    // Heavy same-row mix against the model
    $display("tb_review_rmw: random same-row update and lookup mix");
    tb.random_traffic(3000, 4, 6, 60, 0);
    tb.wait_idle(1_000_000, "same-row mix");

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

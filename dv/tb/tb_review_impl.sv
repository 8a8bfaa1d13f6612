// Cases of the review of changes made during implementation

module tb_review_impl;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam longint unsigned DrainTimeout = 200_000;

  `BZT_HARNESS

  // Cycle of the last B handshake of each write ID
  longint unsigned b_cycle_of[64];

  always @(posedge tb.clk) if (tb.rst_n && tb.bvalid && tb.bready) b_cycle_of[tb.bid] = cycle;

  // Repeated hits on flushed rows, then evictions that need every write-back entry
  task automatic flushed_hits();
    $display("tb_review_impl: hits on flushed rows, then dirty evictions");
    for (int row = 0; row < 32; row++) tb.update(0, 0, row_t'(row), random_payload(1'b0));
    tb.drain("dirty rows", DrainTimeout);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    for (int round = 0; round < 3; round++) begin
      for (int row = 0; row < 32; row++) begin
        tb.lookup(0, 0, row_t'(row));
        if (round > 0) tb.update(0, 0, row_t'(row), random_payload(1'b0));
      end
      tb.drain("hits on flushed rows", DrainTimeout);
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    end

    // Every row of tenant 0 into way 0 of its set, so each miss evicts a dirty row
    tb.u_apb.set_way_mask(0, 16'h0001);
    for (int row = 0; row < 32; row++) tb.update(0, 0, row_t'(row), random_payload(1'b0));
    for (int index = 0; index < 400; index++) begin
      tb.update(0, 0, row_t'($urandom_range(0, 2047)), random_payload(1'b0));
      tb.lookup(0, 0, row_t'($urandom_range(0, 31)));
    end
    tb.drain("evictions after the flushed hits", DrainTimeout);
    tb.u_apb.set_way_mask(0, 16'hFFFF);
  endtask

  // Lookups beside the second write of a key, whose older write fails on B
  task automatic older_write_error();
    $display("tb_review_impl: lookups beside a newer write whose older write fails");
    tb.u_mem.write_latency_min = 400;
    tb.u_mem.write_latency_max = 400;
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 120;
    for (int round = 0; round < 6; round++) begin
      row_t row, other;
      longint unsigned start_cycle;
      row = row_t'(3000 + round);
      other = tb.row_in_set(1, tb.set_of(1, row), row_t'(500000 + 1000 * round));
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);

      // Give the other row an estimate that the row never beats
      tb.u_apb.set_way_mask(1, 16'h0000);
      repeat (8) tb.lookup(1, 1, other);
      tb.drain("estimate of the other row", DrainTimeout);
      tb.u_apb.set_way_mask(1, 16'h0001);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.drain("dirty row", DrainTimeout);

      // The flush sends the first write, which will fail on B
      tb.u_mem.inject_write_error_once(ref_model.row_addr(1, row), AXI_SLVERR);
      tb.u_apb.write(RegMaintCmd, {13'h0, 3'd1, 2'b00, 6'd1, 4'h0, SCOPE_TABLE, MAINT_FLUSH});
      start_cycle = cycle;
      while (!(tb.awvalid && tb.awready && tb.awaddr == ref_model.row_addr(1, row)) && cycle - start_cycle < 20000) begin
        @(posedge tb.clk);
      end

      // Update the row and evict it, so a second write of the key waits behind the first
      tb.update(1, 1, row, random_payload(1'b0));
      tb.lookup(1, 1, other);

      tb.wait_idle(20000, "eviction of the row");

      // Both lookups take the row from the waiting entry, whose last W beat waits for the
      // first write's B, and neither is admitted. A lookup decided after the failed B gets
      // POISON
      ref_model.maybe_poison_key(tb.key_of(1, row), 1'b1);
      tb.lookup(1, 1, row, 30);
      tb.wait_idle(20000, "first lookup");
      tb.lookup(1, 1, row, 20 + 10 * round);
      tb.wait_idle(200000, "lookups beside the writes");
      tb.u_apb.wait_done(1, 200000, "flush with the failing write");
      ref_model.maybe_poison_key(tb.key_of(1, row), 1'b0);
      ref_model.poison_key(tb.key_of(1, row), 1'b1);

      // The key answers POISON until cleared
      tb.lookup(1, 1, row);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.drain("poisoned key", DrainTimeout);
      tb.u_apb.poison_clear(1, 1'b0, 200000);
      ref_model.poison_key(tb.key_of(1, row), 1'b0);
      ref_model.forget_row(ref_model.row_addr(1, row));
      tb.lookup(1, 1, row);
      tb.drain("cleared key", DrainTimeout);
      tb.u_mem.clear_errors();
      tb.u_apb.write(RegErrClear, 32'h1);
    end
    tb.u_apb.set_way_mask(1, 16'hFFFF);
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
  endtask

  // A lookup presented in each cycle around the B error of its key's only write. It waits for the
  // write or finds the key poisoned, and gets POISON either way
  task automatic write_b_edge();
    longint unsigned b_delay;
    longint earliest, latest;
    $display("tb_review_impl: lookup swept cycle by cycle across a failing B of its key");
    earliest = 0;
    latest = 0;
    tb.u_mem.write_latency_min = 300;
    tb.u_mem.write_latency_max = 300;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;
    tb.u_mem.read_latency_min = 100;
    tb.u_mem.read_latency_max = 100;
    b_delay = 0;
    for (int offset = -16; offset <= 10; offset++) begin
      row_t row, other;
      longint unsigned aw_cycle, start_cycle;
      logic [AxiIdW-1:0] write_id;
      row = row_t'(4000 + offset + 16);
      other = tb.row_in_set(1, tb.set_of(1, row), row_t'(700000 + 1000 * (offset + 16)));
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);
      tb.u_apb.set_way_mask(1, 16'h0000);
      repeat (4) tb.lookup(1, 1, other);
      tb.drain("estimate of the other row", DrainTimeout);
      tb.u_apb.set_way_mask(1, 16'h0001);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.drain("dirty row", DrainTimeout);

      // Evict the row and time its write
      tb.u_mem.inject_write_error_once(ref_model.row_addr(1, row), AXI_SLVERR);
      tb.lookup(1, 1, other);
      start_cycle = cycle;
      while (!(tb.awvalid && tb.awready && tb.awaddr == ref_model.row_addr(1, row)) && cycle - start_cycle < 20000) begin
        @(posedge tb.clk);
      end
      aw_cycle = cycle;
      write_id = tb.awid;

      // Measure the B once, then present the lookup at the offset from it
      if (b_delay == 0) begin
        while (!(tb.bvalid && tb.bready && tb.bid == write_id) && cycle - aw_cycle < 20000) @(posedge tb.clk);
        b_delay = cycle - aw_cycle;
        $display("tb_review_impl: B comes %0d cycles after AW", b_delay);
      end else begin
        while (longint'(cycle) < longint'(aw_cycle) + longint'(b_delay) + longint'(offset)) @(posedge tb.clk);
      end
      ref_model.poison_key(tb.key_of(1, row), 1'b1);
      tb.lookup(1, 1, row);
      start_cycle = cycle;
      tb.drain("lookup around the B", DrainTimeout);
      if (offset > -16) begin
        longint relative;
        relative = longint'(start_cycle) - longint'(b_cycle_of[write_id]);
        if (relative < earliest) earliest = relative;
        if (relative > latest) latest = relative;
      end
      tb.u_apb.poison_clear(1, 1'b0, 200000);
      ref_model.poison_key(tb.key_of(1, row), 1'b0);
      ref_model.forget_row(ref_model.row_addr(1, row));
      tb.lookup(1, 1, row);
      tb.drain("cleared key", DrainTimeout);
      tb.u_mem.clear_errors();
      tb.u_apb.write(RegErrClear, 32'h1);
    end
    $display("tb_review_impl: lookups queued from %0d to %0d cycles after the B", earliest, latest);
    if (earliest > -8 || latest < 4) fail("tb_review_impl: the lookups did not straddle the B");
    tb.u_apb.set_way_mask(1, 16'hFFFF);
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.u_mem.aw_ready_percent = 80;
    tb.u_mem.w_ready_percent = 80;
  endtask

  // W beats sent while AWREADY is held low
  task automatic w_before_aw();
    longint unsigned ahead;
    $display("tb_review_impl: W beats ahead of their AW");
    ahead = tb.u_mem.w_beats_ahead;
    tb.u_mem.w_ready_percent = 100;
    tb.u_apb.set_way_mask(2, 16'h0001);
    for (int row = 0; row < 64; row++) tb.update(2, 2, row_t'(row), random_payload(1'b0));
    tb.drain("dirty rows of tenant 2", DrainTimeout);
    for (int round = 0; round < 4; round++) begin
      tb.u_mem.aw_ready_percent = 0;
      for (int row = 0; row < 64; row++) begin
        tb.update(2, 2, tb.row_in_set(2, tb.set_of(2, row_t'(row)), row_t'(100000 + 20000 * round)), random_payload(1'b0));
      end
      for (int count = 0; count < 20000 && tb.awvalid !== 1'b1; count++) @(posedge tb.clk);
      repeat (100) @(posedge tb.clk);
      tb.u_mem.aw_ready_percent = 100;
      tb.drain("evictions with AWREADY held low", DrainTimeout);
    end
    $display("tb_review_impl: %0d W beats came before their AW", tb.u_mem.w_beats_ahead - ahead);
    if (tb.u_mem.w_beats_ahead == ahead) fail("tb_review_impl: no W beat came before its AW");
    tb.u_mem.aw_ready_percent = 80;
    tb.u_mem.w_ready_percent = 80;
    tb.u_apb.set_way_mask(2, 16'hFFFF);
  endtask

  // A command overlapping a waiting command's tenants is refused
  task automatic overlapping_refusal();
    logic [31:0] status;
    int refused;
    $display("tb_review_impl: flush of all refused while a stalled tenant's flush waits");
    host_cfg[3].credit_percent = 0;
    for (int index = 0; index < 400; index++) tb.lookup(3, 3, row_t'(index % 150));
    repeat (6000) @(posedge tb.clk);
    tb.u_apb.read(RegMaintStatus, status);
    refused = int'(status[23:16]);
    tb.u_apb.write(RegMaintCmd, {13'h0, 3'd3, 2'b00, 6'd0, 4'h0, SCOPE_TENANT, MAINT_FLUSH});
    repeat (200) @(posedge tb.clk);
    tb.u_apb.read_expect(RegMaintStatus, 32'h8, 32'h8);
    tb.u_apb.write_expect_error(RegMaintCmd, {13'h0, 3'd0, 2'b00, 6'd0, 4'h0, SCOPE_ALL, MAINT_FLUSH}, 4'hF);
    tb.u_apb.read(RegMaintStatus, status);
    if (int'(status[23:16]) != refused + 1) fail($sformatf("tb_review_impl: refused count %0d, expected %0d",
                                                           status[23:16], refused + 1));

    // A flush of another tenant's table is still accepted and completes
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    host_cfg[3].credit_percent = 100;
    tb.u_apb.wait_done(3, 200000, "flush of the released tenant");
    tb.wait_idle(200000, "released tenant");
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_ALL, 0, 0, 200000);
  endtask

  initial begin
    tb.setup("tb_review_impl", 4_000_000, 1 << 20);
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);

    flushed_hits();
    older_write_error();
    write_b_edge();
    w_before_aw();
    overlapping_refusal();

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

// Reset while write-backs, fills and responses are in flight

module tb_reset_writes;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  localparam int RowsPerTenant = 32;

  // Writes and reads on the memory port since the last reset
  int writes_sent;
  int writes_answered;
  int reads_sent;
  int reads_answered;

  always @(posedge tb.clk or negedge tb.rst_n) begin
    if (!tb.rst_n) begin
      writes_sent <= 0;
      writes_answered <= 0;
      reads_sent <= 0;
      reads_answered <= 0;
    end else begin
      if (tb.awvalid && tb.awready) writes_sent <= writes_sent + 1;
      if (tb.bvalid && tb.bready) writes_answered <= writes_answered + 1;
      if (tb.arvalid && tb.arready) reads_sent <= reads_sent + 1;
      if (tb.rvalid && tb.rready && tb.rlast) reads_answered <= reads_answered + 1;
    end
  end

  initial begin
    longint unsigned start_cycle;
    tb.start("tb_reset_writes", 2_000_000);
    tb.hosts_default();

    for (int round = 0; round < 2; round++) begin
      $display("tb_reset_writes: round %0d, dirty rows of every tenant", round);
      tb.default_tables();
      tb.u_mem.write_latency_min = 300;
      tb.u_mem.write_latency_max = 400;
      for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
        for (int row = 0; row < RowsPerTenant; row++) begin
          tb.update(tenant, tenant, row_t'(row + 100 * round), random_payload(1'b0));
        end
      end
      tb.wait_idle(200000, "dirty rows");

      // Start a flush of everything without waiting for it, with misses behind it
      $display("tb_reset_writes: round %0d, flush and misses in flight", round);
      tb.u_apb.write(RegMaintCmd, {13'h0, 3'd0, 2'b00, 6'd0, 4'h0, SCOPE_ALL, MAINT_FLUSH});
      for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
        for (int row = 0; row < 8; row++) tb.lookup(tenant, tenant, row_t'(2000 + 16 * round + row));
      end
      start_cycle = cycle;
      while ((writes_sent - writes_answered < 4 || reads_sent - reads_answered < 1 ||
              ref_model.outstanding_all() == 0) && cycle - start_cycle < 50000) begin
        @(posedge tb.clk);
      end
      if (writes_sent - writes_answered < 4 || reads_sent - reads_answered < 1 || ref_model.outstanding_all() == 0) begin
        fail($sformatf("tb_reset_writes: round %0d: %0d writes, %0d reads and %0d responses outstanding, expected work in flight at reset",
                       round, writes_sent - writes_answered, reads_sent - reads_answered,
                       ref_model.outstanding_all()));
      end
      #0.5;
      $display("tb_reset_writes: round %0d, reset with %0d writes, %0d reads and %0d responses outstanding", round,
               writes_sent - writes_answered, reads_sent - reads_answered, ref_model.outstanding_all());

      // Reset drops the flush, the writes and the responses, HBM keeps what it had
      for (int tenant = 0; tenant < MaxTenants; tenant++) host_queue[tenant].delete();
      tb.u_apb.abort();
      ref_model.reset_all();
      tb.lookup(round % tb.NumTenants, round % tb.NumTenants, row_t'(round));
      host_cfg[round % tb.NumTenants].offer_in_reset = 1'b1;
      tb.reset_block($urandom_range(2, 6));
      tb.hosts_default();
      tb.wait_idle(20000, "first request after reset");

      // The flush's place and done bit are cleared by the reset
      tb.u_apb.read_expect(RegMaintStatus, 32'h0, 32'h0000_03FF);
      tb.u_apb.read_expect(RegMaintDone, 32'h0, 32'hFFFF_FFFF);
      tb.u_apb.read_expect(RegIrqStatus, 32'h0, 32'hFFFF_FFFF);

      // Every row reads what HBM holds, then takes more updates
      $display("tb_reset_writes: round %0d, rows read back after reset", round);
      tb.default_tables();
      tb.u_mem.write_latency_min = 80;
      tb.u_mem.write_latency_max = 400;
      for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
        for (int row = 0; row < RowsPerTenant; row++) begin
          tb.lookup(tenant, tenant, row_t'(row + 100 * round));
          tb.update(tenant, tenant, row_t'(row + 100 * round), random_payload(1'b0));
        end
      end
      tb.wait_idle(400000, "traffic after reset");
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

// Read shares of four tenants with update misses and dirty victims at weights 4:2:1:1

module tb_perf_update_shares;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Window = 100000;
  localparam int Tenants = 4;
  localparam int Weights[Tenants] = '{4, 2, 1, 1};
  localparam int FirstMissRow = 1 << 16;
  localparam int PayloadPool = 16;

  `BZT_HARNESS

  int              tenant_of_id[64];
  longint unsigned bytes[Tenants];
  bit              counting;
  row_data_t       payloads[$];

  // Read bytes per tenant, by the table each AR addresses
  always @(posedge tb.clk) begin
    if (tb.arvalid && tb.arready) tenant_of_id[tb.arid] = int'((tb.araddr - tb.table_base(0)) >> 28);
    if (counting && tb.rvalid && tb.rready && tenant_of_id[tb.rid] < Tenants) bytes[tenant_of_id[tb.rid]] += 64;
  end

  task automatic read_wb_bytes(output longint unsigned wb_bytes[Tenants]);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      logic [31:0] value;
      tb.u_apb.read_counter(tenant, CTR_WB_ROW, value);
      wb_bytes[tenant] = value;
    end
  endtask

  initial begin
    int              placed;
    longint unsigned total, wb_total, wb_before[Tenants], wb_after[Tenants];
    int              queued[Tenants];

    tb.setup("tb_perf_update_shares", 800_000, 1 << 20);
    for (int tenant = 0; tenant < Tenants; tenant++) tb.u_apb.set_weight(tenant, Weights[tenant]);
    tb.fixed_memory(150, 1'b1, 1'b1);
    repeat (PayloadPool) payloads.push_back(random_payload(1'b0));

    // Fill every way of every set with a dirty row of one of the four tenants
    tb.fill_every_way(Tenants, placed, payloads);

    // Keep every queue full of updates of distinct rows, more than the weights can use
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      queued[tenant] = 5000 * Weights[tenant];
      for (int index = 0; index < queued[tenant]; index++) begin
        tb.update(tenant, tenant, row_t'(FirstMissRow + index), payloads[index % PayloadPool]);
      end
    end
    repeat (2000) @(posedge tb.clk);
    read_wb_bytes(wb_before);
    counting = 1'b1;
    for (int step = 0; step < Window / 10000; step++) begin
      repeat (10000) @(posedge tb.clk);
      $display("tb_perf_update_shares: cycle %0d, read bytes %0d %0d %0d %0d", cycle, bytes[0], bytes[1],
               bytes[2], bytes[3]);
    end
    counting = 1'b0;
    read_wb_bytes(wb_after);
    for (int tenant = 0; tenant < Tenants; tenant++) if (host_queue[tenant].size() == 0) begin
      fail($sformatf("tb_perf_update_shares: tenant %0d ran out of requests", tenant));
    end
    for (int tenant = 0; tenant < Tenants; tenant++) host_queue[tenant].delete();

    total = 0;
    wb_total = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      total += bytes[tenant];
      wb_total += wb_after[tenant] - wb_before[tenant];
    end
    $display("tb_perf_update_shares: %0d read bytes in %0d cycles, %0.4f of the read bandwidth", total, Window,
             real'(total) / real'(64 * Window));
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      real share, target, wb_share;
      share = total == 0 ? 0.0 : real'(bytes[tenant]) / real'(total);
      wb_share = wb_total == 0 ? 0.0 : real'(wb_after[tenant] - wb_before[tenant]) / real'(wb_total);
      target = real'(Weights[tenant]) / 8.0;
      $display("tb_perf_update_shares: tenant %0d write-back share %0.4f", tenant, wb_share);
      $display("MEASURE update_share_tenant%0d=%0.4f target=%0.4f", tenant, share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("tb_perf_update_shares: tenant %0d share %0.4f not within 5%% of %0.4f", tenant, share,
                       target));
      end
    end
    tb.wait_idle(200000, "drain");
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

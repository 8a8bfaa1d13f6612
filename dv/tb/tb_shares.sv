// Read shares of four tenants missing continuously at weights 4:2:1:1

module tb_shares;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Window = 100000;
  localparam int Tenants = 4;
  localparam int Weights[Tenants] = '{4, 2, 1, 1};

  `BZT_HARNESS

  int              tenant_of_id[64];
  longint unsigned bytes[Tenants];
  bit              counting;

  // Read bytes per tenant, by the table each AR addresses
  always @(posedge tb.clk) begin
    if (tb.arvalid && tb.arready) tenant_of_id[tb.arid] = int'((tb.araddr - tb.table_base(0)) >> 28);
    if (counting && tb.rvalid && tb.rready && tenant_of_id[tb.rid] < Tenants) bytes[tenant_of_id[tb.rid]] += 64;
  end

  initial begin
    longint unsigned total;
    tb.setup("tb_shares", 600_000, 1 << 24);
    for (int tenant = 0; tenant < Tenants; tenant++) tb.u_apb.set_weight(tenant, Weights[tenant]);
    tb.fixed_memory(150, 1'b0, 1'b1);

    // Keep every queue full of distinct rows
    for (int index = 0; index < 25000; index++) begin
      for (int tenant = 0; tenant < Tenants; tenant++) tb.lookup(tenant, tenant, row_t'(index));
    end
    repeat (2000) @(posedge tb.clk);
    counting = 1'b1;
    for (int step = 0; step < Window / 10000; step++) begin
      repeat (10000) @(posedge tb.clk);
      $display("tb_shares: cycle %0d, read bytes %0d %0d %0d %0d", cycle, bytes[0], bytes[1], bytes[2], bytes[3]);
    end
    counting = 1'b0;
    for (int tenant = 0; tenant < Tenants; tenant++) if (host_queue[tenant].size() == 0) begin
      fail($sformatf("tb_shares: tenant %0d ran out of requests", tenant));
    end
    for (int tenant = 0; tenant < Tenants; tenant++) host_queue[tenant].delete();

    total = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) total += bytes[tenant];
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      real share, target;
      share = total == 0 ? 0.0 : real'(bytes[tenant]) / real'(total);
      target = real'(Weights[tenant]) / 8.0;
      $display("MEASURE share_tenant%0d=%0.4f target=%0.4f", tenant, share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("tb_shares: tenant %0d share %0.4f not within 5%% of %0.4f", tenant, share, target));
      end
    end
    tb.wait_idle(100000, "drain");
    tb.finish();
  end

endmodule

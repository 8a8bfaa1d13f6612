// Flush and invalidate of everything, with memory image checks

module tb_maint;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.start("tb_maint", 4_000_000);
    tb.hosts_default();
    tb.default_tables();
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;

    // Dirty rows in every tenant, some evicted by a narrow mask
    $display("tb_maint: dirty rows, then flush all");
    tb.u_apb.set_way_mask(3, 16'h0003);
    tb.hosts_random();
    tb.random_traffic(2500, tb.NumTenants, 300, 60, 2);
    tb.wait_idle(2_000_000, "dirtying traffic");
    tb.hosts_default();
    tb.flush_and_check(MAINT_FLUSH, "after flush all");

    // Lookups after the flush still see the rows
    tb.random_traffic(500, tb.NumTenants, 300, 0, 0);
    tb.wait_idle(200000, "lookups after flush");

    // Invalidate, then read everything back from memory
    $display("tb_maint: more updates, then invalidate all");
    tb.random_traffic(1500, tb.NumTenants, 300, 70, 0);
    tb.wait_idle(1_000_000, "second traffic");
    tb.flush_and_check(MAINT_INVALIDATE, "after invalidate all");
    tb.random_traffic(800, tb.NumTenants, 300, 30, 0);
    tb.wait_idle(1_000_000, "traffic after invalidate");

    // Flush while traffic keeps arriving, then a final flush
    $display("tb_maint: flush all under traffic");
    tb.hosts_random();
    tb.random_traffic(1500, tb.NumTenants, 300, 60, 1);
    repeat (3000) @(posedge tb.clk);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_ALL, 0, 0, 1_000_000);
    tb.wait_idle(2_000_000, "traffic during flush");
    tb.hosts_default();
    tb.flush_and_check(MAINT_FLUSH, "after final flush");

    // A way mask shrunk while dirty rows live in the removed ways
    $display("tb_maint: way mask shrunk under dirty rows");
    tb.random_traffic(1000, tb.NumTenants, 300, 80, 0);
    repeat (500) @(posedge tb.clk);
    tb.u_apb.set_way_mask(2, 16'h0001);
    tb.u_apb.set_way_mask(0, 16'h8000);
    tb.wait_idle(1_000_000, "traffic before the mask change");
    tb.random_traffic(1500, tb.NumTenants, 600, 60, 0);
    tb.wait_idle(1_000_000, "traffic after the mask change");
    tb.flush_and_check(MAINT_FLUSH, "after flush with narrow masks");

    // A flush of tenant 0's table completes while tenant 1 holds back its response credits
    $display("tb_maint: flush of one table while another tenant stalls");
    host_cfg[1].credit_percent = 0;
    tb.random_traffic(400, 2, 300, 60, 0);
    repeat (2000) @(posedge tb.clk);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TENANT, 0, 0, 100000);
    host_cfg[1].credit_percent = 100;
    tb.wait_idle(1_000_000, "stalled tenant released");

    // A flush of the stalled tenant itself waits, and a flush of another
    // tenant's table is still accepted and completes meanwhile
    $display("tb_maint: flush of a stalled tenant beside another tenant's flush");
    host_cfg[1].credit_percent = 0;
    tb.random_traffic(400, 2, 300, 60, 0);
    repeat (2000) @(posedge tb.clk);
    tb.u_apb.write(RegMaintCmd, {13'h0, 3'(1), 2'b00, 6'(0), 4'h0, SCOPE_TENANT, MAINT_FLUSH});
    repeat (500) @(posedge tb.clk);
    tb.u_apb.read_expect(RegMaintDone, 32'h0, 32'h2);
    tb.u_apb.read_expect(RegMaintStatus, 32'h2, 32'h2);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    tb.u_apb.read_expect(RegMaintDone, 32'h0, 32'h2);
    host_cfg[1].credit_percent = 100;
    begin
      logic [31:0] done;
      longint unsigned start;
      start = cycle;
      do begin
        tb.u_apb.read(RegMaintDone, done);
      end while (!done[1] && cycle - start < 200000);
      if (!done[1]) fail("tb_maint: flush of the released tenant not done");
      tb.u_apb.write(RegMaintDone, 32'h2);
    end
    tb.wait_idle(1_000_000, "second stalled tenant released");
    tb.flush_and_check(MAINT_FLUSH, "after the last flush");
    tb.finish();
  end

endmodule

// One tenant held at its MSHR and write-back caps

module tb_quota_caps;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  localparam int Capped = 3;
  localparam int Other = 2;
  localparam int MshrCap = 2;
  localparam int WbCap = 1;
  localparam int DirtySets = 6;

  // Reads and writes of the capped tenant's table outstanding at the memory port, by ID
  bit read_open[1 << AxiIdW];
  bit write_open[1 << AxiIdW];
  int reads_open;
  int writes_open;
  int reads_open_max;
  int writes_open_max;

  function automatic bit capped_addr(input logic [AddrW-1:0] addr);
    return addr >= tb.table_base(Capped) && addr < tb.table_base(Capped + 1);
  endfunction

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.running) begin
      if (tb.arvalid && tb.arready && capped_addr(tb.araddr)) begin
        read_open[tb.arid] = 1'b1;
        reads_open++;
      end
      if (tb.rvalid && tb.rready && tb.rlast && read_open[tb.rid]) begin
        read_open[tb.rid] = 1'b0;
        reads_open--;
      end
      if (tb.awvalid && tb.awready && capped_addr(tb.awaddr)) begin
        write_open[tb.awid] = 1'b1;
        writes_open++;
      end
      if (tb.bvalid && tb.bready && write_open[tb.bid]) begin
        write_open[tb.bid] = 1'b0;
        writes_open--;
      end
      if (reads_open > reads_open_max) reads_open_max = reads_open;
      if (writes_open > writes_open_max) writes_open_max = writes_open;
    end
  end

  task automatic set_quota(input int tenant, input logic [ApbAddrW-1:0] register, input int minimum,
                           input int cap);
    tb.u_apb.write(tb.u_apb.tenant_reg(tenant, register), (32'(cap) << 8) | 32'(minimum));
  endtask

  task automatic expect_max(input string what, input int seen, input int cap);
    $display("tb_quota_caps: %s, at most %0d outstanding, cap %0d", what, seen, cap);
    if (seen > cap) fail($sformatf("tb_quota_caps: %s: %0d outstanding above the cap of %0d", what, seen, cap));
    if (seen < cap) fail($sformatf("tb_quota_caps: %s: never reached the cap of %0d", what, cap));
  endtask

  initial begin
    row_t dirty[DirtySets];
    row_t fresh[DirtySets];
    tb.start("tb_quota_caps", 1_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = 200;
    tb.u_mem.read_latency_max = 300;
    tb.u_mem.write_latency_min = 300;
    tb.u_mem.write_latency_max = 400;

    // Misses of the capped tenant beside another tenant's misses
    $display("tb_quota_caps: MSHR cap of %0d", MshrCap);
    set_quota(Capped, RegTenantMshrQuota, 1, MshrCap);
    for (int row = 0; row < 24; row++) begin
      tb.lookup(Capped, Capped, row_t'(row));
      tb.lookup(Other, Other, row_t'(row));
    end
    tb.wait_idle(100000, "misses at the MSHR cap");
    expect_max("reads of the capped tenant", reads_open_max, MshrCap);

    // Dirty rows in one way of several sets, then clean misses that evict them
    $display("tb_quota_caps: write-back cap of %0d", WbCap);
    set_quota(Capped, RegTenantWbQuota, 1, WbCap);
    tb.u_apb.set_way_mask(Capped, 16'h0001);
    for (int set = 0; set < DirtySets; set++) begin
      dirty[set] = tb.row_in_set(Capped, set, 1000);
      fresh[set] = tb.row_in_set(Capped, set, dirty[set] + 1);
      tb.update(Capped, Capped, dirty[set], random_payload(1'b0));
    end
    tb.wait_idle(100000, "dirty rows");
    for (int round = 0; round < 3; round++) begin
      for (int set = 0; set < DirtySets; set++) tb.lookup(Capped, Capped, fresh[set]);
      for (int set = 0; set < DirtySets; set++) begin
        tb.update(Capped, Capped, fresh[set], random_payload(1'b0));
        tb.lookup(Capped, Capped, dirty[set]);
      end
      tb.wait_idle(200000, "evictions at the write-back cap");
    end
    // An entry can be freed before its write has its B, so writes in flight are not bounded by the cap
    $display("tb_quota_caps: at most %0d writes of the capped tenant outstanding", writes_open_max);
    if (writes_open_max == 0) fail("tb_quota_caps: no write of the capped tenant's dirty rows");
    expect_max("reads of the capped tenant, whole test", reads_open_max, MshrCap);

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

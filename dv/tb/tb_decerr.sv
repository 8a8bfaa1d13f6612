// Decode errors: disabled table, wrong owner, row out of range

module tb_decerr;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    logic [31:0] count;
    int expected;
    tb.start("tb_decerr", 1_000_000);
    tb.hosts_default();
    tb.default_tables(1000);
    tb.u_apb.set_table(40, 1'b0, FMT_FP32, 0, 40'h20_0000_0000, 1000);

    // Identity, build and refused register writes
    $display("tb_decerr: identity and refused register writes");
    tb.u_apb.read_expect(RegId, BlockIdValue, '1);
    tb.u_apb.read_expect(RegConfig, {8'(tb.NumRespRows), 8'(tb.NumMshrs), 8'($clog2(tb.NumSets)),
                                     4'(tb.NumTenants), 3'b000, tb.Training}, '1);
    tb.u_apb.write_expect_error(RegId, 32'h0, 4'hF);
    tb.u_apb.write_expect_error(RegConfig, 32'h0, 4'hF);
    tb.u_apb.write_expect_error(tb.u_apb.tenant_reg(0, RegTenantWayMask), 32'h0, 4'h3);
    tb.u_apb.read_expect(tb.u_apb.tenant_reg(0, RegTenantWayMask), 32'h0000_FFFF, '1);
    tb.u_apb.write_expect_error(RegMaintCmd, 32'h0000_0003, 4'hF);
    tb.u_apb.write_expect_error(RegMaintCmd, 32'h0000_000D, 4'hF);
    tb.u_apb.read_expect(RegMaintStatus, 32'h0002_0000, 32'h00FF_0000);

    $display("tb_decerr: lookups and updates of tenant 0 that must fail decode");
    expected = 0;
    for (int round = 0; round < 4; round++) begin
      tb.lookup(0, 40, row_t'(round));
      tb.update(0, 40, row_t'(round), random_payload(1'b0));
      tb.lookup(0, 1, row_t'(round));
      tb.update(0, 1, row_t'(round), random_payload(1'b0));
      tb.lookup(0, 0, row_t'(1000 + round));
      tb.update(0, 0, row_t'(1000 + round), random_payload(1'b0));
      tb.lookup(0, 0, row_t'(28'hFFF_FFFF - round));
      tb.update(0, 0, row_t'(28'hFFF_FFFF - round), random_payload(1'b0));
      expected += 8;

      // Good requests in between, including the last row
      tb.update(0, 0, row_t'(999 - round), random_payload(1'b0));
      tb.lookup(0, 0, row_t'(999 - round));
    end
    tb.wait_idle(100000, "decode errors");
    tb.u_apb.read_counter(0, CTR_DECERR, count);
    if (count != expected) fail($sformatf("tb_decerr: DECERRS of tenant 0 expected %0d seen %0d", expected, count));

    // Enable the table and give it to tenant 0, then the same requests succeed
    $display("tb_decerr: table enabled and owned");
    tb.u_apb.set_table(40, 1'b1, FMT_BF16, 0, 40'h20_0000_0000, 1000);
    tb.u_apb.set_table(1, 1'b1, FMT_BF16, 0, tb.table_base(1), 1000);
    for (int round = 0; round < 4; round++) begin
      tb.lookup(0, 40, row_t'(round));
      tb.update(0, 40, row_t'(round), random_payload(1'b0));
      tb.lookup(0, 1, row_t'(round));
      tb.update(0, 1, row_t'(round), random_payload(1'b0));
      tb.lookup(0, 1, row_t'(round));
    end
    tb.wait_idle(100000, "enabled tables");

    // Disable the table again: requests see DECERR
    tb.u_apb.set_table(40, 1'b0, FMT_BF16, 0, 40'h20_0000_0000, 1000);
    tb.lookup(0, 40, 0);
    tb.update(0, 40, 0, random_payload(1'b0));
    tb.wait_idle(100000, "disabled again");

    tb.u_apb.set_table(40, 1'b1, FMT_BF16, 0, 40'h20_0000_0000, 1000);
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

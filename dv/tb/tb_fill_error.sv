// Fill errors, merged waiters, write errors and poisoned keys

module tb_fill_error;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  task automatic expect_log(input err_code_e code, input int tenant, input int table_id, input row_t row);
    logic [31:0] status, logged_row;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    if (!status[0] || status[7:4] != code || status[10:8] != tenant || status[21:16] != table_id ||
        logged_row[27:0] != row) begin
      fail($sformatf("tb_fill_error: error log %h row %0d, expected code %0d tenant %0d table %0d row %0d",
                     status, logged_row[27:0], code, tenant, table_id, row));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
  endtask

  initial begin
    tb.setup("tb_fill_error", 2_000_000);
    tb.u_apb.write(RegErrClear, 32'h1);

    // Every fill of a range of rows fails
    $display("tb_fill_error: SLVERR on every fill of rows 300 to 309 of table 0");
    tb.u_mem.add_error_range(tb.table_base(0) + 300 * 256, tb.table_base(0) + 310 * 256 - 1, AXI_SLVERR, 1'b0);
    for (int row = 300; row < 310; row++) ref_model.poison_key(tb.key_of(0, row_t'(row)), 1'b1);
    for (int index = 0; index < 200; index++) begin
      row_t row;
      row = row_t'($urandom_range(295, 314));
      if ($urandom_range(0, 1)) tb.update(0, 0, row, random_payload(1'b0));
      else tb.lookup(0, 0, row);
    end
    tb.wait_idle(200000, "range errors");
    tb.u_mem.clear_errors();
    for (int row = 300; row < 310; row++) ref_model.poison_key(tb.key_of(0, row_t'(row)), 1'b0);
    for (int row = 300; row < 310; row++) tb.lookup(0, 0, row_t'(row));
    tb.wait_idle(20000, "rows after the errors");
    tb.u_apb.write(RegErrClear, 32'h1);

    // One failed fill with merged lookups and updates
    $display("tb_fill_error: one failed fill with merged waiters");
    for (int round = 0; round < 8; round++) begin
      row_t row;
      row = row_t'(400 + round);
      tb.u_mem.inject_read_error_once(tb.table_base(1) + (AddrW'(row) << 8), round % 2 ? AXI_DECERR : AXI_SLVERR);
      ref_model.poison_key(tb.key_of(1, row), 1'b1);
      tb.lookup(1, 1, row);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.update(1, 1, row, random_payload(1'b0));
      tb.lookup(1, 1, row);
      tb.wait_idle(20000, "merged waiters");
      if (round == 0) expect_log(ERR_FILL, 1, 1, row);
      ref_model.poison_key(tb.key_of(1, row), 1'b0);
      tb.lookup(1, 1, row);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.lookup(1, 1, row);
      tb.wait_idle(20000, "after the failed fill");
    end

    // A write-back answered with an error poisons its key until cleared
    $display("tb_fill_error: error on B poisons the key");
    begin
      row_t row;
      row = 77;
      tb.update(2, 2, row, random_payload(1'b0));
      tb.wait_idle(20000, "dirty row");
      tb.u_apb.write(RegErrClear, 32'h1);
      tb.u_mem.inject_write_error_once(tb.table_base(2) + (AddrW'(row) << 8), AXI_SLVERR);
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 2, 2, 100000);
      ref_model.poison_key(tb.key_of(2, row), 1'b1);
      tb.lookup(2, 2, row);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.lookup(2, 2, row);
      tb.wait_idle(20000, "poisoned key");
      expect_log(ERR_WRITE, 2, 2, row);

      // Clear the key: the row comes back from memory as it was before the update
      tb.u_apb.poison_clear(2, 1'b0, 200000);
      ref_model.poison_key(tb.key_of(2, row), 1'b0);
      ref_model.forget_row(tb.table_base(2) + (AddrW'(row) << 8));
      tb.lookup(2, 2, row);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.lookup(2, 2, row);
      tb.wait_idle(20000, "cleared key");
    end

    $display("tb_fill_error: an uncorrectable data word cannot be injected through the ports, not tested here");
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

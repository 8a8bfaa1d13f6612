// Directed lookups, updates, state errors, state commands and registers

module tb_ada_rows;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;
  import bzt_pool_ref_pkg::key_of;

  `BZT_ADA_HARNESS

  // Tables: stepped FP32 and BF16, raw FP32 and BF16, and two that share words
  localparam int StepFp32 = 1;
  localparam int StepBf16 = 2;
  localparam int RawFp32 = 3;
  localparam int RawBf16 = 4;
  localparam int SharedFp32 = 5;
  localparam int SharedBf16 = 6;
  localparam int Bf16Base = 64;
  localparam int SharedBase = 96;

  localparam logic [ApbAddrW-1:0] Unlisted[11] = '{
      12'h01C, 12'h028, 12'h02C, 12'h05C, 12'h07C, 12'h098, 12'h0FC, 12'h200, 12'h3FC, 12'h800, 12'hFFC
  };
  localparam logic [ApbAddrW-1:0] ReadOnly[8] = '{
      AdaRegId, AdaRegConfig, AdaRegStatus, AdaRegErrStatus, AdaRegErrRow, AdaRegErrCount,
      AdaRegStateRdata, AdaRegStateStatus
  };

  localparam logic [31:0] LearningRate = 32'h3C23_D70A;
  localparam logic [31:0] Epsilon = 32'h322B_CC77;

  // Registers after reset
  task automatic reset_values();
    logic [31:0] config_value;
    config_value = {3'h0, 5'($clog2(tb.StateRows)), 4'h0, 4'(tb.PayCredits), 8'(tb.ReqCredits),
                    4'(tb.NumTenants), 4'h0};
    $display("tb_ada_rows: registers after reset");
    tb.reg_expect(AdaRegId, AdaIdValue, "ID");
    tb.reg_expect(AdaRegConfig, config_value, "CONFIG");
    tb.reg_expect(AdaRegIrqStatus, '0, "IRQ_STATUS");
    tb.reg_expect(AdaRegIrqEnable, '0, "IRQ_ENABLE");
    tb.reg_expect(AdaRegCtrl, '0, "CTRL");
    tb.reg_expect(AdaRegTenant, '0, "TENANT");
    // The host grants response credits from the first cycles on
    tb.reg_expect(AdaRegStatus, {4'h0, 4'(tb.PayCredits), 8'(tb.ReqCredits), 8'h01}, "STATUS",
                  32'h00FF_FFFF);
    tb.reg_expect(AdaRegLr, '0, "LR");
    tb.reg_expect(AdaRegEps, '0, "EPS");
    tb.reg_expect(AdaRegErrStatus, '0, "ERR_STATUS");
    tb.reg_expect(AdaRegErrRow, '0, "ERR_ROW");
    tb.reg_expect(AdaRegErrCount, '0, "ERR_COUNT");
    tb.reg_expect(AdaRegErrClear, '0, "ERR_CLEAR");
    tb.reg_expect(AdaRegStateCmd, '0, "STATE_CMD");
    tb.reg_expect(AdaRegStateAddr, '0, "STATE_ADDR");
    tb.reg_expect(AdaRegStateWdata, '0, "STATE_WDATA");
    tb.reg_expect(AdaRegStateRdata, '0, "STATE_RDATA");
    tb.reg_expect(AdaRegStateStatus, '0, "STATE_STATUS");
    tb.reg_expect(AdaRegStateInit, '0, "STATE_INIT");
    tb.reg_expect(AdaRegEccCorrected, '0, "ECC_CORRECTED");
    for (int counter = 0; counter < AdaNumCounters; counter++)
      tb.reg_expect(tb.counter_reg(ada_counter_e'(counter)), '0, "counter");
    for (int table_id = 0; table_id < NumTables; table_id++) begin
      tb.reg_expect(tb.table_reg(table_id, AdaRegTableCtrl), '0, "TABLE_CTRL");
      tb.reg_expect(tb.table_reg(table_id, AdaRegTableStateBase), '0, "TABLE_STATE_BASE");
      tb.reg_expect(tb.table_reg(table_id, AdaRegTableStateRows), '0, "TABLE_STATE_ROWS");
      tb.reg_expect(tb.table_reg(table_id, 12'hC), '0, "unlisted table offset");
    end
    foreach (Unlisted[index]) tb.reg_expect(Unlisted[index], '0, "unlisted offset");
    if (tb.irq !== 1'b0) fail("tb_ada_rows: irq_o high after reset");
  endtask

  // Writes the engine must refuse, each with the model's PSLVERR
  task automatic refused_writes();
    $display("tb_ada_rows: refused register writes");

    // Partial strobes and read-only registers, no effect and no log
    tb.reg_write(AdaRegCtrl, 32'h1, 4'h1);
    tb.reg_write(AdaRegLr, 32'h3F80_0000, 4'h7);
    tb.reg_write(AdaRegTenant, 32'h1, 4'h1);
    foreach (ReadOnly[index]) tb.reg_write(ReadOnly[index], 32'hFFFF_FFFF);
    tb.reg_expect(AdaRegCtrl, '0, "CTRL after refused writes");
    tb.reg_expect(AdaRegLr, '0, "LR after a partial write");
    tb.reg_expect(AdaRegId, AdaIdValue, "ID after a write");

    // Unlisted offsets take writes without PSLVERR and still read zero
    tb.reg_write(12'h01C, 32'hFFFF_FFFF);
    tb.reg_write(12'h800, 32'hFFFF_FFFF);
    tb.reg_expect(12'h01C, '0, "unlisted offset after a write");

    // A tenant at or above the tenant count is refused and logged. At full
    // size bits 2:0 hold every tenant.
    if (tb.NumTenants < 8) begin
      tb.reg_write(AdaRegTenant, 32'(tb.NumTenants));
      tb.reg_expect(AdaRegTenant, '0, "TENANT after a refused write");
    end

    // Regions past the end of the store
    tb.reg_write(tb.table_reg(9, AdaRegTableStateBase), 32'(tb.StateRows - 4));
    tb.reg_write(tb.table_reg(9, AdaRegTableStateRows), 32'd5);
    tb.reg_write(tb.table_reg(9, AdaRegTableStateRows), 32'd4);
    tb.reg_write(tb.table_reg(9, AdaRegTableStateBase), 32'(tb.StateRows - 3));
    tb.reg_expect(tb.table_reg(9, AdaRegTableStateBase), 32'(tb.StateRows - 4), "base kept");
    tb.reg_write(tb.table_reg(9, AdaRegTableStateRows), 32'd0);
    tb.reg_write(tb.table_reg(10, AdaRegTableStateRows), 32'(tb.StateRows));
    tb.reg_write(tb.table_reg(10, AdaRegTableStateBase), 32'd1);
    tb.reg_write(tb.table_reg(10, AdaRegTableStateRows), 32'(tb.StateRows + 1));
    tb.reg_expect(tb.table_reg(10, AdaRegTableStateRows), 32'(tb.StateRows), "rows kept");
    tb.reg_write(tb.table_reg(10, AdaRegTableStateRows), 32'd0);

    // State commands: no op, and an address past the store
    tb.reg_write(AdaRegStateCmd, 32'h0);
    tb.reg_write(AdaRegStateCmd, {18'h0, 6'd9, 8'h0});
    if (tb.StateRows < (1 << 18)) begin
      tb.reg_write(AdaRegStateAddr, 32'(tb.StateRows));
      tb.reg_write(AdaRegStateCmd, {30'h0, STATE_OP_READ});
      tb.reg_write(AdaRegStateCmd, {30'h0, STATE_OP_WRITE});
    end
    tb.reg_write(AdaRegStateAddr, 32'hFFFC_0000);
    tb.reg_expect(AdaRegStateAddr, '0, "STATE_ADDR bits above the field");
    tb.reg_expect(AdaRegStateStatus, '0, "STATE_STATUS after refused commands");
    tb.check_registers("refused writes");
  endtask

  task automatic setup();
    $display("tb_ada_rows: tables, regions and their initial values");
    tb.set_lr(LearningRate);
    tb.set_eps(Epsilon);
    tb.set_table(StepFp32, 1'b1, FMT_FP32, 0, 64);
    tb.set_table(StepBf16, 1'b1, FMT_BF16, Bf16Base, 32);
    tb.set_table(RawFp32, 1'b0, FMT_FP32, 0, 0);
    tb.set_table(RawBf16, 1'b0, FMT_BF16, 0, 0);
    tb.set_table(SharedFp32, 1'b1, FMT_FP32, SharedBase, 16);
    tb.set_table(SharedBf16, 1'b1, FMT_BF16, SharedBase + 4, 8);
    tb.reg_write(AdaRegIrqEnable, 32'h3);
    tb.state_init(StepFp32, 32'h3DCC_CCCD);
    repeat (4) @(posedge tb.clk);
    if (tb.irq !== 1'b1) fail("tb_ada_rows: irq_o low after a state command ended");
    tb.reg_expect(AdaRegIrqStatus, {30'h0, tb.ada_ref.irq_status}, "IRQ_STATUS after INIT");
    tb.reg_write(AdaRegIrqStatus, 32'h2);
    tb.state_init(StepBf16, 32'h0000_0000);
    tb.state_init(SharedFp32, 32'h3F80_0000);
    // A table with no region walks no word
    tb.state_init(RawFp32, 32'h4000_0000);
    tb.reg_write(AdaRegIrqStatus, 32'h3);
    tb.reg_write(AdaRegIrqEnable, 32'h1);
    repeat (4) @(posedge tb.clk);
    if (tb.irq !== 1'b0) fail("tb_ada_rows: irq_o high with IRQ_STATUS clear");
    tb.check_registers("setup");
    tb.enable(1'b1);
  endtask

  task automatic lookups_and_updates();
    $display("tb_ada_rows: lookups");
    for (int index = 0; index < 6; index++) begin
      tb.lookup(RawFp32, row_t'(index * 1000));
      tb.lookup(StepFp32, row_t'(index));
      tb.lookup(RawBf16, row_t'(28'hFFF_FFFF - index));
    end
    tb.wait_quiet(20000, "lookups");

    $display("tb_ada_rows: stepped updates, one row back to back and rows apart");
    for (int index = 0; index < 4; index++) tb.update(StepFp32, 0, tb.random_grad(FMT_FP32));
    tb.lookup(StepFp32, 0);
    for (int index = 0; index < 4; index++) tb.update(StepBf16, 0, tb.random_grad(FMT_BF16));
    tb.lookup(StepBf16, 0);
    for (int row = 1; row < 6; row++) begin
      tb.update(StepFp32, row_t'(row), tb.random_grad(FMT_FP32), row);
      tb.update(StepBf16, row_t'(row), tb.random_grad(FMT_BF16), row);
    end
    tb.wait_quiet(20000, "stepped updates");

    $display("tb_ada_rows: two updates of one row at every spacing from 0 to 24 cycles");
    for (int spacing = 0; spacing <= 24; spacing++) begin
      tb.update(StepFp32, 7, tb.random_grad(FMT_FP32), 40);
      tb.update(StepFp32, 7, tb.random_grad(FMT_FP32), spacing);
    end
    tb.wait_quiet(50000, "spacings");

    $display("tb_ada_rows: tables that share state words");
    for (int index = 0; index < 6; index++) begin
      tb.update(SharedFp32, 8, tb.random_grad(FMT_FP32));
      tb.update(SharedBf16, 4, tb.random_grad(FMT_BF16));
    end
    tb.wait_quiet(20000, "shared words");

    $display("tb_ada_rows: gradients with zeros, subnormals and overflowing squares");
    tb.update(StepFp32, 20, '0);
    tb.update(StepFp32, 21, tb.random_grad(FMT_FP32, 30));
    tb.update(StepFp32, 21, tb.random_grad(FMT_FP32, 30));
    tb.update(StepBf16, 20, tb.random_grad(FMT_BF16, 30));
    tb.update(StepFp32, 22, tb.random_grad(FMT_FP32, 0, 1, 20));
    tb.update(StepBf16, 21, tb.random_grad(FMT_BF16, 0, 200, 254));
    tb.update(StepBf16, 21, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "special gradients");

    $display("tb_ada_rows: raw updates in both formats, special bits kept");
    for (int index = 0; index < 4; index++) begin
      ada_tb_row_t bits;
      for (int word = 0; word < 64; word++) bits[word*32+:32] = $urandom();
      bits[31:0] = 32'h7FA0_0001;
      bits[63:32] = 32'hFFC1_7F81;
      tb.update(RawFp32, row_t'(index), bits);
      tb.update(RawBf16, row_t'(index), bits);
    end
    tb.lookup(RawFp32, 0);
    tb.wait_quiet(20000, "raw updates");
  endtask

  task automatic range_errors();
    $display("tb_ada_rows: rows past the state region, DECERR from the engine");
    tb.update(StepFp32, 64, tb.random_grad(FMT_FP32));
    tb.lookup(StepFp32, 64);
    tb.update(StepFp32, 63, tb.random_grad(FMT_FP32));
    tb.update(StepBf16, 32, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 28'hFFF_FFFF, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 31, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "range errors");
    tb.check_registers("range errors");
  endtask

  task automatic store_errors();
    logic [31:0] value;
    $display("tb_ada_rows: an uncorrectable state word, POISON from the engine");
    tb.clear_errors();
    tb.corrupt_word(30, 1'b1);
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32), 20);
    tb.lookup(StepFp32, 30);
    tb.update(StepFp32, 29, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32), 40);
    tb.wait_quiet(20000, "poisoned word");
    tb.state_read(30, value);
    tb.check_registers("poisoned word");

    $display("tb_ada_rows: the poisoned word rewritten, then stepped again");
    tb.state_write(30, 32'h3F00_0000);
    tb.state_read(30, value);
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 30, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "rewritten word");

    $display("tb_ada_rows: two updates of a poisoned word at every spacing from 0 to 16 cycles");
    tb.corrupt_word(33, 1'b1);
    for (int spacing = 0; spacing <= 16; spacing++) begin
      tb.update(StepFp32, 33, tb.random_grad(FMT_FP32), 40);
      tb.update(StepFp32, 33, tb.random_grad(FMT_FP32), spacing);
    end
    tb.wait_quiet(50000, "poisoned word at every spacing");
    tb.state_write(33, 32'h3F80_0000);
    tb.update(StepFp32, 33, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "poisoned word rewritten");

    $display("tb_ada_rows: a word with one bit in error");
    tb.corrupt_word(Bf16Base + 9, 1'b0);
    tb.state_read(Bf16Base + 9, value);
    tb.state_read(Bf16Base + 9, value);
    tb.update(StepBf16, 9, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 9, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "corrected word");
    tb.state_read(Bf16Base + 9, value);
    tb.check_registers("corrected word");

    $display("tb_ada_rows: a poisoned word shared by two tables");
    tb.corrupt_word(SharedBase + 5, 1'b1);
    tb.update(SharedFp32, 5, tb.random_grad(FMT_FP32));
    tb.update(SharedBf16, 1, tb.random_grad(FMT_BF16));
    tb.update(SharedFp32, 6, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "shared poisoned word");
    tb.state_init(SharedFp32, 32'h3F80_0000);
    tb.update(SharedBf16, 1, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "shared word initialised");
    tb.check_registers("store errors");
  endtask

  task automatic row_server_errors();
    $display("tb_ada_rows: POISON and DECERR from the row server, the state step kept");
    tb.clear_errors();
    tb.u_server.poison_row[key_of(table_t'(StepFp32), 40)] = 1'b1;
    tb.update(StepFp32, 40, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 40, tb.random_grad(FMT_FP32));
    tb.lookup(StepFp32, 40);
    tb.wait_quiet(20000, "row server POISON");
    tb.u_server.poison_row.delete();
    tb.update(StepFp32, 40, tb.random_grad(FMT_FP32));
    tb.u_server.decerr_table[StepBf16] = 1'b1;
    tb.wait_quiet(20000, "after POISON");
    tb.check_registers("row server POISON");
    tb.clear_errors();
    tb.update(StepBf16, 12, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 12, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 12, tb.random_grad(FMT_BF16));
    tb.update(RawBf16, 12, tb.random_grad(FMT_BF16));
    tb.lookup(StepBf16, 12);
    tb.wait_quiet(20000, "row server DECERR");
    tb.u_server.decerr_table[StepBf16] = 1'b0;
    tb.update(StepBf16, 12, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "after DECERR");
    tb.check_registers("row server errors");
    tb.check_store("row server errors", 40, 1);
    tb.check_store("row server errors", Bf16Base + 12, 1);
  endtask

  task automatic state_commands();
    logic [31:0] value;
    $display("tb_ada_rows: indirect write and read, INIT of a region");
    for (int index = 0; index < 6; index++) begin
      int word;
      word = index == 5 ? tb.StateRows - 1 : $urandom_range(200, tb.StateRows - 1);
      tb.state_write(word, $urandom());
      tb.state_read(word, value);
    end
    tb.state_write(48, 32'h4080_0000);
    tb.update(StepFp32, 48, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "update after WRITE");
    tb.state_init(StepBf16, 32'h3E80_0000);
    tb.update(StepBf16, 0, tb.random_grad(FMT_BF16));
    tb.update(StepBf16, 31, tb.random_grad(FMT_BF16));
    tb.wait_quiet(20000, "updates after INIT");
    tb.check_store("after INIT", Bf16Base, 32);

    // A command while another is busy is refused
    tb.set_table(12, 1'b0, FMT_FP32, 200, tb.StateRows < 4200 ? tb.StateRows - 200 : 4000);
    tb.reg_write(AdaRegStateInit, 32'h3F80_0000);
    tb.reg_write(AdaRegStateCmd, {18'h0, 6'd12, 6'h0, STATE_OP_INIT});
    tb.reg_write(AdaRegStateCmd, {30'h0, STATE_OP_READ});
    tb.reg_expect(AdaRegStatus, 32'h2, "STATUS.fence while INIT walks", 32'h2);
    tb.wait_state_done("INIT of a large region");
    tb.reg_expect(AdaRegStatus, 32'h0, "STATUS.fence after INIT", 32'h2);
    tb.check_registers("state commands");
  endtask

  task automatic counters_and_log();
    $display("tb_ada_rows: counters cleared by a write, the log and its clear");
    tb.reg_write(tb.counter_reg(ACTR_LOOKUPS), 32'hFFFF_FFFF);
    tb.reg_write(tb.counter_reg(ACTR_OWN_RSPS), '0);
    tb.reg_write(AdaRegEccCorrected, '0);
    tb.check_registers("counters cleared");
    tb.clear_errors();
    tb.check_registers("log cleared");
    tb.update(StepFp32, 100, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "one range error");
    tb.check_registers("one event logged");
    tb.update(StepFp32, 70, tb.random_grad(FMT_FP32), 30);
    tb.update(StepBf16, 40, tb.random_grad(FMT_BF16), 30);
    tb.wait_quiet(20000, "events after the first");
    tb.check_registers("log with overflow");
  endtask

  task automatic refused_traffic();
    int other;
    other = (tb.ada_ref.tenant + 1) % tb.NumTenants;
    $display("tb_ada_rows: requests and payload beats of another tenant");
    tb.clear_errors();
    tb.refused_request(other, RawFp32, 5, OP_LOOKUP);
    tb.lookup(RawFp32, 5);
    tb.refused_request(other, StepFp32, 6, OP_UPDATE);
    tb.stray_row(other, tb.random_grad(FMT_FP32));
    tb.update(StepFp32, 6, tb.random_grad(FMT_FP32), 30);
    tb.wait_quiet(20000, "other tenant");
    tb.check_registers("other tenant");

    // Log a payload of another tenant as the first event
    tb.clear_errors();
    tb.stray_row(other, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "payload of another tenant");
    tb.check_registers("payload of another tenant");

    $display("tb_ada_rows: a request beyond the 16 intake credits");
    tb.clear_errors();
    tb.enable(1'b0);
    for (int index = 0; index < 16; index++) tb.lookup(RawBf16, row_t'(index));
    tb.refused_request(tb.ada_ref.tenant, RawBf16, 99, OP_LOOKUP);
    while (tb.u_host.items.size() > 0) @(posedge tb.clk);
    repeat (10) @(posedge tb.clk);
    tb.reg_expect(AdaRegStatus, 32'h0, "STATUS with the intake queue full", 32'h1);
    tb.enable(1'b1);
    tb.wait_quiet(20000, "full intake queue");
    tb.check_registers("request beyond the credits");

    $display("tb_ada_rows: a payload row beyond the 8 payload credits");
    tb.clear_errors();
    tb.enable(1'b0);
    for (int index = 0; index < 8; index++)
      tb.update(index % 2 ? StepBf16 : RawFp32, row_t'(index), tb.random_grad(
                index % 2 ? FMT_BF16 : FMT_FP32));
    while (tb.u_host.items.size() > 0) @(posedge tb.clk);
    tb.stray_row(tb.ada_ref.tenant, tb.random_grad(FMT_FP32));
    while (tb.u_host.rows.size() > 0) @(posedge tb.clk);
    repeat (10) @(posedge tb.clk);
    tb.enable(1'b1);
    tb.wait_quiet(20000, "payload beyond the credits");
    tb.check_registers("payload beyond the credits");

    $display("tb_ada_rows: payloads ahead of their requests");
    tb.u_host.payload_ahead = 3;
    for (int index = 0; index < 12; index++)
      tb.update(StepFp32, row_t'(index % 4), tb.random_grad(FMT_FP32), index % 3 ? 0 : 25);
    tb.wait_quiet(20000, "payloads ahead");
    tb.u_host.payload_ahead = 0;
  endtask

  // Responses from the row server while none is owed, of the engine's tenant
  // and of another. Both are dropped, and only the first is logged.
  task automatic strays();
    rsp_user_t user;
    longint unsigned responses_before;
    $display("tb_ada_rows: responses from the row server while none is owed");
    tb.clear_errors();
    responses_before = tb.u_host.responses;
    user = '{tag: 7'd93, opcode: OP_LOOKUP, status: ST_OKAY};
    tb.u_server.raw_beats.push_back('{tb.ada_ref.tenant, user, 1'b1, {16{$urandom()}}, 1'b1});
    user.tag = 7'd94;
    tb.u_server.raw_beats.push_back('{tenant_t'((tb.ada_ref.tenant + 1) % tb.NumTenants), user,
                                      1'b1, '0, 1'b1});
    while (tb.u_server.raw_beats.size() > 0) @(posedge tb.clk);
    repeat (10) @(posedge tb.clk);
    if (tb.u_host.responses != responses_before)
      fail($sformatf("tb_ada_rows: %0d responses reached the host from strays",
                     tb.u_host.responses - responses_before));
    tb.check_registers("stray responses");
    tb.lookup(RawFp32, 93);
    tb.wait_quiet(20000, "lookup after the strays");
  endtask

  // Downstream credits held back by the row server, with requests and then
  // updates waiting for them
  task automatic credits_withheld();
    $display("tb_ada_rows: downstream credits held back with requests waiting");
    tb.u_server.credit_delay_min = 200;
    tb.u_server.credit_delay_max = 200;
    for (int index = 0; index < 20; index++) tb.lookup(RawFp32, row_t'(index));
    tb.wait_quiet(20000, "lookups beyond the request credits");
    for (int index = 0; index < 10; index++)
      tb.update(RawFp32, row_t'(index), tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "updates beyond the payload credits");
    tb.u_server.credit_delay_min = 3;
    tb.u_server.credit_delay_max = 3;
    tb.check_registers("credits held back");
  endtask

  task automatic tenant_change();
    int other;
    other = tb.NumTenants - 1;
    $display("tb_ada_rows: TENANT refused under traffic, taken when idle");
    tb.u_server.latency_min = 300;
    tb.u_server.latency_max = 400;
    for (int index = 0; index < 12; index++) tb.lookup(RawFp32, row_t'(index));
    while (tb.u_host.items.size() > 0) @(posedge tb.clk);
    repeat (20) @(posedge tb.clk);
    tb.clear_errors();
    tb.reg_write(AdaRegTenant, 32'(other));
    tb.wait_quiet(20000, "traffic under a refused TENANT write");
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 60;
    tb.reg_write(AdaRegTenant, 32'(other));
    tb.reg_expect(AdaRegTenant, 32'(other), "TENANT after a write when idle");
    tb.reg_expect(AdaRegStatus, {4'h0, 4'(tb.PayCredits), 8'(tb.ReqCredits), 8'h01},
                  "STATUS after TENANT", 32'h000F_FF01);
    tb.refused_request(0, RawFp32, 1, OP_LOOKUP);
    for (int index = 0; index < 6; index++) begin
      tb.lookup(StepFp32, row_t'(index));
      tb.update(StepFp32, row_t'(index), tb.random_grad(FMT_FP32));
      tb.update(RawBf16, row_t'(index), tb.random_grad(FMT_BF16));
    end
    tb.wait_quiet(20000, "traffic of the new tenant");
    tb.check_registers("new tenant");
    tb.reg_write(AdaRegTenant, 32'h0);
    tb.lookup(StepFp32, 3);
    tb.update(StepFp32, 3, tb.random_grad(FMT_FP32));
    tb.wait_quiet(20000, "tenant 0 again");
  endtask

  // A TENANT write taken while idle keeps the response credits held when it
  // names the tenant already served. Bits above 2:0 are ignored.
  task automatic same_tenant_write();
    logic [31:0] status;
    $display("tb_ada_rows: TENANT written with the tenant already served");
    tb.u_host.credit_percent = 0;
    repeat (4) @(posedge tb.clk);
    tb.reg_write(AdaRegTenant, 32'hFFFF_FFF8);
    tb.reg_read(AdaRegStatus, status);
    if (status[31:24] !== 8'(tb.ada_ref.rsp_credits_held()))
      fail($sformatf("tb_ada_rows: %0d response credits held after the TENANT write, %0d expected",
                     status[31:24], tb.ada_ref.rsp_credits_held()));
    tb.u_host.credit_percent = 100;
    tb.lookup(StepFp32, 3);
    tb.wait_quiet(20000, "after the TENANT write");
  endtask

  // Response credits granted beyond 255 are lost
  task automatic credit_saturation();
    $display("tb_ada_rows: 300 response credits granted, 255 held");
    tb.u_host.credit_limit = 300;
    while (tb.u_host.granted < 300) @(posedge tb.clk);
    repeat (4) @(posedge tb.clk);
    tb.check_registers("response credits saturated");
    for (int index = 0; index < 8; index++) tb.lookup(RawFp32, row_t'(index));
    tb.wait_quiet(20000, "traffic with saturated credits");
    tb.check_registers("traffic with saturated credits");
  endtask

  initial begin
    tb.start("tb_ada_rows", 2_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 60;
    reset_values();
    refused_writes();
    setup();
    lookups_and_updates();
    range_errors();
`ifdef BZT_NETLIST
    $display("tb_ada_rows: state store errors left out, the netlist has no path into the store");
`else
    store_errors();
`endif
    row_server_errors();
    state_commands();
    counters_and_log();
    refused_traffic();
    strays();
    credits_withheld();
    tenant_change();
    tb.check_registers("end");
    tb.check_store("end", 0, 128);
    same_tenant_write();
    tb.check_registers("after a TENANT write of the same tenant");
    credit_saturation();
    tb.finish();
  end

endmodule

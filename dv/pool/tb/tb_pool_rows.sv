// Directed forward and backward bags, empty bags and refused entries

module tb_pool_rows;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int FwdFp32Table = 2;
  localparam int FwdBf16Table = 3;
  localparam int BwdFp32Table = 4;
  localparam int BwdBf16Table = 5;
  localparam logic [63:0] Formats = 64'hAAAA_AAAA_AAAA_AAAA;

  bzt_pool_fwd_case fwd_cases[$];
  bzt_pool_bwd_case bwd_cases[$];

  function automatic int table_of(input format_e format, input bit backward);
    if (backward) return format == FMT_BF16 ? BwdBf16Table : BwdFp32Table;
    return format == FMT_BF16 ? FwdBf16Table : FwdFp32Table;
  endfunction

  // Registers after reset, and accesses that must be refused
  task automatic registers();
    logic [31:0] config_value, status_value;
    logic [31:0] unused;
    logic error;
    config_value = {
      tb.Training ? 4'(GradRows) : 4'h0,
      tb.Training ? 4'(tb.PayCredits) : 4'h0,
      8'(tb.ReqCredits),
      8'(tb.NumSlots),
      4'(tb.NumTenants),
      3'h0,
      tb.Training
    };
    status_value = {4'h0, tb.Training ? 4'(tb.PayCredits) : 4'h0, 8'(tb.ReqCredits), 15'h0, 1'b1};
    tb.reg_expect(PoolRegId, PoolIdValue);
    tb.reg_expect(PoolRegConfig, config_value);
    tb.reg_expect(PoolRegStatus, status_value);
    tb.reg_expect(PoolRegCtrl, '0);
    tb.reg_expect(PoolRegTenant, '0);
    tb.reg_expect(PoolRegErrStatus, '0);
    tb.reg_expect(PoolRegErrCount, '0);
    tb.reg_expect(12'h01C, '0);
    tb.reg_expect(12'h200, '0);
    for (int counter = 0; counter < PoolNumCounters; counter++)
      tb.reg_expect(tb.counter_reg(pool_counter_e'(counter)), '0);

    // Read-only registers and partial strobes are refused, not logged
    tb.u_apb.write_expect_error(PoolRegId, 32'h1234_5678, 4'hF);
    tb.u_apb.write_expect_error(PoolRegStatus, 32'h0, 4'hF);
    tb.u_apb.write_expect_error(PoolRegErrCount, 32'h0, 4'hF);
    tb.u_apb.write_expect_error(PoolRegCtrl, 32'h1, 4'h1);
    tb.reg_expect(PoolRegCtrl, '0);
    tb.reg_expect(PoolRegErrStatus, '0);

    // Unlisted offsets ignore writes, and ERR_CLEAR reads zero
    tb.u_apb.transfer(1'b1, 12'h01C, 32'hFFFF_FFFF, 4'hF, unused, error);
    if (error) fail("tb_pool_rows: PSLVERR on a write to an unlisted offset");
    tb.reg_expect(12'h01C, '0);
    tb.reg_expect(PoolRegErrClear, '0);

    // A tenant at or above the tenant count is refused and logged. At full size bits 2:0 hold every
    // tenant, so a write with upper bits set names a tenant below the count and is taken.
    if (tb.NumTenants < 8) begin
      tb.u_apb.write_expect_error(PoolRegTenant, 32'(tb.NumTenants), 4'hF);
      pool_ref.error_event(POOL_ERR_TENANT, '0, '0, '0, '0);
    end else begin
      tb.reg_write(PoolRegTenant, 32'hFFFF_FFF8);
      tb.reg_expect(PoolRegTenant, '0);
    end
    tb.u_apb.write_expect_error(PoolRegTenant, 32'h1, 4'h1);
    tb.check_log_model("tenant refused");
    tb.reg_expect(PoolRegTenant, '0);
    tb.reg_expect(PoolRegIrqStatus, 32'(tb.NumTenants < 8));
    if (tb.irq !== 1'b0) fail("tb_pool_rows: irq_o high with IRQ_ENABLE clear");
    tb.reg_write(PoolRegIrqEnable, 32'h1);
    if (tb.NumTenants >= 8) begin
      // Make an error event to raise the interrupt: a TENANT write refused because the engine is not
      // idle is made later, so use a refused entry here
      tb.enable(1'b1);
      tb.send_entry(tb.make_entry(0, 0, 32'h3F80_0000, DIR_FORWARD, 1'b1, 16'hEEEE), 1'b0);
      tb.send_entry(tb.make_entry(1, 0, 32'h3F80_0000, DIR_BACKWARD, 1'b0, 16'hEEEE), 1'b1);
      tb.wait_quiet(2000, "entry refused for the interrupt");
      tb.enable(1'b0);
      tb.check_log_model("refused entry");
    end
    repeat (2) @(posedge tb.clk);
    if (tb.irq !== 1'b1) fail("tb_pool_rows: irq_o low with an error event enabled");
    tb.reg_write(PoolRegIrqStatus, 32'h1);
    repeat (2) @(posedge tb.clk);
    if (tb.irq !== 1'b0) fail("tb_pool_rows: irq_o high after IRQ_STATUS was cleared");
    tb.clear_errors();
    tb.reg_expect(PoolRegErrStatus, '0);
    tb.reg_expect(PoolRegErrCount, '0);

    // An idle engine takes a tenant write
    tb.reg_write(PoolRegTenant, 32'h1);
    tb.reg_expect(PoolRegTenant, 32'h1);
    tb.reg_write(PoolRegTenant, 32'h0);
  endtask

  // Every NumPy forward case as one bag, its rows placed in the row server and the model
  task automatic forward_cases(input int first_bag_id);
    int row_base;
    row_base = 1000;
    foreach (fwd_cases[index]) begin
      int table_id;
      table_id = table_of(fwd_cases[index].format, 1'b0);
      foreach (fwd_cases[index].rows[entry]) begin
        row_t row;
        row = row_t'(row_base + entry);
        tb.u_server.set_row(table_t'(table_id), row, fwd_cases[index].rows[entry]);
        pool_ref.set_row(table_t'(table_id), row, fwd_cases[index].rows[entry]);
        tb.send_entry(
            tb.make_entry(
            table_id, row, fwd_cases[index].weights[entry], DIR_FORWARD, 1'b0, first_bag_id + index
            ), entry == fwd_cases[index].rows.size() - 1, $urandom_range(0, 2));
      end
      row_base += 100;
    end
    tb.wait_quiet(200000, "forward cases");

    // Compare with NumPy directly as well
    foreach (fwd_cases[index]) begin
      bag_id_t bag_id;
      bag_id = bag_id_t'(first_bag_id + index);
      if (!pool_ref.seen_rows.exists(bag_id))
        fail($sformatf("tb_pool_rows: forward case %0d not seen", index));
      else if (pool_ref.seen_rows[bag_id] !== fwd_cases[index].out) begin
        fail($sformatf(
             "tb_pool_rows: forward case %0d (format %0d, %0d entries): NumPy %h, output %h",
             index,
             fwd_cases[index].format,
             fwd_cases[index].rows.size(),
             fwd_cases[index].out,
             pool_ref.seen_rows[bag_id]
             ));
      end
    end
  endtask

  // Every NumPy backward case as a bag of one update, checked through the row it lands in
  task automatic backward_cases(input int first_bag_id);
    pool_row_t rows_before[$];
    foreach (bwd_cases[index]) begin
      int   table_id;
      row_t row;
      table_id = table_of(bwd_cases[index].format, 1'b1);
      row = row_t'(5000 + index);
      rows_before.push_back(tb.u_server.peek_row(table_t'(table_id), row));
      tb.send_grad(bwd_cases[index].grad, $urandom_range(0, 6));
      tb.send_entry(tb.make_entry(
                    table_id, row, bwd_cases[index].weight, DIR_BACKWARD, 1'b0, first_bag_id + index
                    ), 1'b1, $urandom_range(0, 6));
    end
    tb.wait_quiet(200000, "backward cases");
    foreach (bwd_cases[index]) begin
      int table_id;
      pool_row_t expected, seen;
      table_id = table_of(bwd_cases[index].format, 1'b1);
      expected = row_add(bwd_cases[index].format, rows_before[index], bwd_cases[index].payload);
      seen = tb.u_server.peek_row(table_t'(table_id), row_t'(5000 + index));
      if (seen !== expected) begin
        fail($sformatf(
             "tb_pool_rows: backward case %0d (format %0d, weight %h): row %h, expected %h",
             index,
             bwd_cases[index].format,
             bwd_cases[index].weight,
             seen,
             expected
             ));
      end
    end
  endtask

  // Empty bags of both directions, an empty entry inside a bag, and more empty backward bags than buffer rows
  task automatic empty_bags(input int bag_id);
    tb.send_entry(tb.make_entry(FwdFp32Table, 0, 32'h3F80_0000, DIR_FORWARD, 1'b1, bag_id), 1'b1);
    tb.send_entry(tb.make_entry(FwdBf16Table, 0, 32'h3F80_0000, DIR_FORWARD, 1'b1, bag_id + 1),
                  1'b1);
    tb.send_entry(tb.make_entry(FwdFp32Table, 7, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 8, 32'h4000_0000, DIR_FORWARD, 1'b1, bag_id + 2),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 9, 32'h4040_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                  1'b1);
    tb.send_entry(tb.make_entry(FwdFp32Table, 10, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 3),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 10, 32'h3F80_0000, DIR_FORWARD, 1'b1, bag_id + 3),
                  1'b1);
    if (tb.Training) begin
      for (int index = 0; index < GradRows + 2; index++) begin
        tb.send_grad(tb.random_row(1'b0), $urandom_range(0, 3));
        tb.send_entry(tb.make_entry(
                      index % 2 ? BwdBf16Table : BwdFp32Table,
                      0,
                      32'h3F80_0000,
                      DIR_BACKWARD,
                      1'b1,
                      bag_id + 4 + index
                      ), 1'b1);
      end
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdFp32Table, 20, 32'h3F00_0000, DIR_BACKWARD, 1'b0, bag_id + 20),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 20, 32'hBF00_0000, DIR_BACKWARD, 1'b1, bag_id + 20),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 21, 32'h4000_0000, DIR_BACKWARD, 1'b0, bag_id + 20),
                    1'b1);
    end
    tb.wait_quiet(50000, "empty bags");
    if (pool_ref.count_errors != 0) fail("tb_pool_rows: empty entries made an error event");
  endtask

  // Refused entries: each logged with its code, and the bag still framed by its last entry
  task automatic refusals(input int bag_id);
    tb.clear_errors();

    // A format mismatch in the middle of a forward bag
    tb.send_entry(tb.make_entry(FwdFp32Table, 30, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdBf16Table, 31, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 99),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 32, 32'h4000_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    tb.wait_quiet(20000, "format refusal");
    tb.check_log_model("format refusal");
    if (pool_ref.error_events.size() != 1 || pool_ref.error_events[0].code != POOL_ERR_FORMAT) begin
      fail("tb_pool_rows: the model did not refuse the format mismatch");
    end
    tb.check_counters("format refusal");
    tb.clear_errors();

    // A bag whose last entry is refused, followed by a normal bag
    tb.send_entry(tb.make_entry(FwdBf16Table, 33, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 34, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1),
                  1'b1);
    tb.send_entry(tb.make_entry(FwdBf16Table, 35, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                  1'b1);
    tb.wait_quiet(20000, "last entry refused");
    tb.check_log_model("last entry refused");

    if (tb.Training) begin
      // A forward entry inside a backward bag, and a backward entry inside a forward bag
      tb.clear_errors();
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdFp32Table, 40, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 3),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 41, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 3),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 42, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 3),
                    1'b1);
      tb.wait_quiet(20000, "direction refusal in a backward bag");
      tb.check_log_model("direction refusal");
      tb.send_entry(tb.make_entry(FwdFp32Table, 43, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 4),
                    1'b0);
      tb.send_entry(tb.make_entry(FwdFp32Table, 44, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 4),
                    1'b1);

      // A backward bag whose entries after the first are all refused still takes its gradient row
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdBf16Table, 45, 32'h3F80_0000, DIR_BACKWARD, 1'b1, bag_id + 5),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 46, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 5),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdBf16Table, 47, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 5),
                    1'b1);
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdFp32Table, 48, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 6),
                    1'b1);
      tb.wait_quiet(20000, "refusals in backward bags");
    end else begin
      // The inference top refuses every backward entry, the first of a bag included
      tb.clear_errors();
      tb.send_entry(tb.make_entry(FwdFp32Table, 40, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 3),
                    1'b0);
      tb.send_entry(tb.make_entry(FwdFp32Table, 41, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 3),
                    1'b1);
      tb.wait_quiet(20000, "backward refusal");
      tb.check_log_model("backward refusal");
      tb.send_entry(tb.make_entry(FwdBf16Table, 42, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 4),
                    1'b1);
      tb.send_entry(tb.make_entry(FwdBf16Table, 43, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 5),
                    1'b1);
      tb.wait_quiet(20000, "only entry refused");
    end
    tb.check_counters("refusals");
  endtask

  // Rows that meet: the same row twice in a bag, a lookup after an update of its row
  task automatic meetings(input int bag_id);
    tb.send_entry(tb.make_entry(FwdFp32Table, 60, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 60, 32'hC000_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 61, 32'h3F00_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 60, 32'h3E80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    if (tb.Training) begin
      for (int round = 0; round < 3; round++) begin
        int table_id;
        table_id = round % 2 ? BwdBf16Table : BwdFp32Table;
        tb.send_grad(tb.random_row(1'b1));
        tb.send_entry(
            tb.make_entry(
            table_id, 70, tb.random_weight(1'b0), DIR_BACKWARD, 1'b0, bag_id + 1 + 2 * round),
            1'b0);
        tb.send_entry(
            tb.make_entry(
            table_id, 70, tb.random_weight(1'b0), DIR_BACKWARD, 1'b0, bag_id + 1 + 2 * round),
            1'b1);
        tb.send_entry(tb.make_entry(
                      table_id, 70, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2 + 2 * round),
                      1'b0);
        tb.send_entry(tb.make_entry(
                      table_id, 71, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2 + 2 * round),
                      1'b1);
      end
    end
    tb.wait_quiet(50000, "rows that meet");
  endtask

  // Row errors from the row server, logged in entry order at the drain
  task automatic row_errors(input int bag_id);
    tb.clear_errors();
    tb.u_server.poison_row[key_of(FwdFp32Table, 80)] = 1'b1;
    tb.send_entry(tb.make_entry(FwdFp32Table, 79, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 80, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    tb.wait_quiet(20000, "poisoned row");
    tb.check_log_model("poisoned row");
    tb.u_server.poison_row.delete();
    tb.clear_errors();
    tb.u_server.decerr_table[FwdBf16Table] = 1'b1;
    tb.send_entry(tb.make_entry(FwdBf16Table, 81, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1),
                  1'b1);
    tb.send_entry(tb.make_entry(FwdBf16Table, 82, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                  1'b0);
    tb.send_entry(tb.make_entry(FwdBf16Table, 83, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                  1'b1);
    if (tb.Training) begin
      tb.u_server.decerr_table[BwdFp32Table] = 1'b1;
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdFp32Table, 84, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 3),
                    1'b1);
    end
    tb.wait_quiet(20000, "DECERR rows");
    tb.check_log_model("DECERR rows");
    tb.check_counters("row errors");
    tb.u_server.decerr_table[FwdBf16Table] = 1'b0;
    tb.u_server.decerr_table[BwdFp32Table] = 1'b0;
  endtask

  // A format write between the entries of a bag: later entries of the table are refused
  task automatic format_inside_bag(input int bag_id);
    longint unsigned taken;
    tb.clear_errors();
    taken = tb.idx_taken_count;
    tb.send_entry(tb.make_entry(6, 120, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    wait (tb.idx_taken_count > taken);
    repeat (20) @(posedge tb.clk);
    tb.set_format(6, FMT_BF16);
    tb.send_entry(tb.make_entry(6, 121, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(8, 122, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    tb.send_entry(tb.make_entry(6, 123, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1), 1'b0);
    tb.send_entry(tb.make_entry(7, 124, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1), 1'b1);
    tb.wait_quiet(20000, "format write inside a bag");
    tb.check_log_model("format write inside a bag");
    if (pool_ref.refused[POOL_ERR_FORMAT] == 0) fail("tb_pool_rows: the model refused nothing");
    tb.set_format(6, FMT_FP32);
  endtask

  // Responses that the engine must drop: a wrong opcode or length before the right response, a tag that
  // waits for no response, and a response of another tenant
  task automatic protocol_errors(input int bag_id);
    longint unsigned first_serial;
    int answered;
    // A wrong opcode, then responses ending at each wrong length: after one, two or three beats, or
    // running past the fourth
    for (int round = 0; round < 5; round++) begin
      int kind;
      string what;
      kind = round == 0 ? 1 : 2;
      tb.u_server.force_length = round == 0 ? 0 : round == 4 ? 5 : round;
      what = round == 0 ? "wrong opcode" : $sformatf("wrong length %0d", tb.u_server.force_length);
      tb.clear_errors();
      tb.u_server.latency_min = 300;
      tb.u_server.latency_max = 300;
      first_serial = tb.u_server.serial;
      tb.send_entry(tb.make_entry(
                    FwdFp32Table, 130, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + round), 1'b0);
      tb.send_entry(tb.make_entry(
                    FwdFp32Table, 131, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + round), 1'b1);
      wait (tb.u_server.serial == first_serial + 2 && tb.u_server.done.size() == 2);
      tb.u_server.force_inject = kind;
      wait (tb.u_server.force_inject < 0);
      tb.wait_quiet(20000, what);
      tb.check_log_model(what);
      tb.check_counters(what);
    end
    tb.u_server.force_length = 0;

    // An update answered with the wrong opcode and with two beats
    if (tb.Training) begin
      for (int kind = 1; kind <= 2; kind++) begin
        tb.clear_errors();
        first_serial = tb.u_server.serial;
        tb.send_grad(tb.random_row(1'b0));
        tb.send_entry(tb.make_entry(
                      BwdFp32Table, 140, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 5 + kind),
                      1'b0);
        tb.send_entry(tb.make_entry(
                      BwdFp32Table, 141, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 5 + kind),
                      1'b1);
        wait (tb.u_server.serial == first_serial + 2 && tb.u_server.done.size() == 2);
        tb.u_server.force_inject = kind;
        wait (tb.u_server.force_inject < 0);
        tb.wait_quiet(20000, "update answered wrongly");
        tb.check_log_model(kind == 1 ? "update with a wrong opcode" : "update of two beats");
        tb.check_counters(kind == 1 ? "update with a wrong opcode" : "update of two beats");
      end
    end

    // The first lookup is answered last, so the later ones name slots that wait for nothing
    tb.clear_errors();
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 20;
    first_serial = tb.u_server.serial;
    answered = tb.u_server.answered_count;
    tb.u_server.extra_latency[first_serial] = 300;
    for (int index = 0; index < 3; index++) begin
      tb.send_entry(tb.make_entry(
                    FwdBf16Table, row_t'(132 + index), 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 3
                    ), index == 2);
    end
    wait (tb.u_server.answered_count >= answered + 2);
    tb.u_server.force_inject = 0;
    wait (tb.u_server.force_inject < 0);
    tb.u_server.force_inject = 3;
    wait (tb.u_server.force_inject < 0);
    tb.wait_quiet(20000, "response to a slot waiting for none");
    tb.check_log_model("tag waiting for no response");
    tb.check_counters("tag waiting for no response");
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 80;
  endtask

  // An entry taken in the access cycle of a format write uses the new format
  task automatic format_in_access_cycle(input int bag_id);
    longint unsigned taken;
    logic [63:0] bits;
    tb.clear_errors();
    taken = tb.idx_taken_count;
    tb.send_entry(tb.make_entry(FwdFp32Table, 140, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    wait (tb.idx_taken_count > taken);
    repeat (20) @(posedge tb.clk);
    bits = tb.format_mirror;
    bits[10] = FMT_BF16;
    fork
      tb.u_apb.write(PoolRegFormatLo, bits[31:0]);
      begin
        // Offer the entry in the cycle after the setup cycle, so that it is taken in the access cycle
        @(posedge tb.clk iff (tb.psel && !tb.penable));
        @(negedge tb.clk);
        tb.send_entry(tb.make_entry(10, 141, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
        taken = tb.idx_taken_count;
        @(negedge tb.clk);
        pool_ref.format_bits = bits;
        if (!tb.pready || !tb.idx_tvalid || !tb.idx_tready) begin
          fail(
              "tb_pool_rows: the entry is not offered and ready in the access cycle of the format write");
        end
        @(negedge tb.clk);
        if (tb.idx_taken_count != taken + 1)
          fail("tb_pool_rows: the entry was not taken in the access cycle");
      end
    join
    tb.format_mirror = bits;
    tb.u_server.table_format[10] = FMT_BF16;
    tb.wait_quiet(20000, "format write in the access cycle");
    tb.check_log_model("entry taken in the access cycle of a format write");
    if (pool_ref.refused[POOL_ERR_FORMAT] == 0) fail("tb_pool_rows: the model refused nothing");
    tb.set_format(10, FMT_FP32);
  endtask

  // Bags longer than the ring, forward and backward
  task automatic long_bags(input int bag_id);
    for (int index = 0; index < 3 * tb.NumSlots; index++) begin
      tb.send_entry(tb.make_entry(
                    FwdBf16Table,
                    row_t'(index % 50),
                    tb.random_weight(
                        1'b0
                    ),
                    DIR_FORWARD,
                    index % 37 == 5,
                    bag_id
                    ), index == 3 * tb.NumSlots - 1);
    end
    if (tb.Training) begin
      tb.send_grad(tb.random_row(1'b0), 200);
      for (int index = 0; index < 2 * tb.NumSlots + 3; index++) begin
        tb.send_entry(
            tb.make_entry(
            BwdFp32Table, row_t'(index % 40), tb.random_weight(1'b0), DIR_BACKWARD, 1'b0, bag_id + 1
            ), index == 2 * tb.NumSlots + 2);
      end
      tb.send_entry(tb.make_entry(BwdFp32Table, 5, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                    1'b0);
      tb.send_entry(tb.make_entry(BwdFp32Table, 6, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 2),
                    1'b1);
    end
    tb.wait_quiet(100000, "bags longer than the ring");
  endtask

  // STALLS counts the cycles in which the head entry waits for the request port or its gradient row
  task automatic stalls(input int bag_id);
    logic [31:0] stalls_at_start, stalls_at_end;
    tb.reg_read(tb.counter_reg(PCTR_STALLS), stalls_at_start);
    tb.u_server.req_ready_percent = 0;
    tb.send_entry(tb.make_entry(FwdFp32Table, 90, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 91, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 92, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    repeat (200) @(posedge tb.clk);
    tb.u_server.req_ready_percent = 100;
    tb.wait_quiet(20000, "request port held");
    tb.reg_read(tb.counter_reg(PCTR_STALLS), stalls_at_end);
    $display("tb_pool_rows: STALLS grew by %0d while the request port was held for 200 cycles",
             stalls_at_end - stalls_at_start);
    if (stalls_at_end - stalls_at_start < 150 || stalls_at_end - stalls_at_start > 260) begin
      fail($sformatf(
           "tb_pool_rows: STALLS grew by %0d while the request port was held for 200 cycles",
           stalls_at_end - stalls_at_start
           ));
    end
    if (tb.Training) begin
      tb.reg_read(tb.counter_reg(PCTR_STALLS), stalls_at_start);
      tb.send_entry(tb.make_entry(BwdFp32Table, 93, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 1),
                    1'b1);
      tb.send_grad(tb.random_row(1'b0), 300);
      tb.wait_quiet(20000, "gradient row late");
      tb.reg_read(tb.counter_reg(PCTR_STALLS), stalls_at_end);
      $display("tb_pool_rows: STALLS grew by %0d while a gradient row was 300 cycles late",
               stalls_at_end - stalls_at_start);
      if (stalls_at_end - stalls_at_start < 250 || stalls_at_end - stalls_at_start > 360) begin
        fail($sformatf(
             "tb_pool_rows: STALLS grew by %0d while a gradient row was 300 cycles late",
             stalls_at_end - stalls_at_start
             ));
      end
    end
  endtask

  // CTRL.enable cleared in the middle of a bag: no entry is taken after the access cycle, and the bag
  // finishes once the engine is enabled again
  task automatic enable_cut(input int bag_id);
    longint unsigned taken;
    for (int index = 0; index < 40; index++) begin
      tb.send_entry(
          tb.make_entry(
          FwdBf16Table, row_t'(100 + index), tb.random_weight(1'b0), DIR_FORWARD, 1'b0, bag_id),
          index == 39, index % 3);
    end
    wait (tb.idx_taken_count > 0 && tb.idx_items.size() < 30);
    tb.enable(1'b0);

    // Count the entries taken up to the end of the access cycle, whose monitor runs at its closing edge
    @(negedge tb.clk);
    taken = tb.idx_taken_count;
    repeat (300) @(posedge tb.clk);
    if (tb.idx_taken_count != taken) begin
      fail($sformatf(
           "tb_pool_rows: %0d entries taken after the access cycle that cleared CTRL.enable",
           tb.idx_taken_count - taken
           ));
    end
    if (pool_ref.bags_checked != 0 && pool_ref.bags.size() == 0)
      fail("tb_pool_rows: the cut bag left the engine");
    tb.enable(1'b1);
    tb.wait_quiet(20000, "bag cut by CTRL.enable");
  endtask

  // TENANT writes: refused while requests are outstanding, taken when idle, and the new tenant used
  task automatic tenant_writes(input int bag_id);
    bit taken;
    logic [31:0] count_before, count_after;
    tb.clear_errors();
    tb.u_server.latency_min = 400;
    tb.u_server.latency_max = 400;
    tb.send_entry(tb.make_entry(FwdFp32Table, 110, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b0);
    tb.send_entry(tb.make_entry(FwdFp32Table, 111, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id), 1'b1);
    wait (tb.u_server.done.size() == 2);
    tb.reg_read(PoolRegErrCount, count_before);
    tb.tenant_write(tb.NumTenants - 1, taken);
    if (taken) fail("tb_pool_rows: TENANT write taken with two lookups outstanding");
    tb.reg_read(PoolRegErrCount, count_after);
    if (count_after != count_before + 1)
      fail("tb_pool_rows: a refused TENANT write did not count an error event");
    tb.check_log_model("tenant write refused");
    tb.reg_expect(PoolRegTenant, '0);
    tb.wait_quiet(20000, "lookups under a refused tenant write");
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 80;
    tb.tenant_write(tb.NumTenants - 1, taken);
    if (!taken) fail("tb_pool_rows: TENANT write refused on an idle engine");
    tb.reg_expect(PoolRegTenant, 32'(tb.NumTenants - 1));
    tb.send_entry(tb.make_entry(FwdFp32Table, 112, 32'h3F80_0000, DIR_FORWARD, 1'b0, bag_id + 1),
                  1'b1);
    if (tb.Training) begin
      tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry(BwdBf16Table, 113, 32'h3F80_0000, DIR_BACKWARD, 1'b0, bag_id + 2),
                    1'b1);
    end
    tb.wait_quiet(20000, "traffic of the new tenant");
    tb.set_tenant(0);
  endtask

  initial begin
    int loaded;
    tb.start("tb_pool_rows", 2_000_000);
    if (read_fwd_cases("dv/tests/cases/pool_fwd.txt", fwd_cases) <= 0)
      fail("tb_pool_rows: pool_fwd.txt missing");
    if (read_bwd_cases("dv/tests/cases/pool_bwd.txt", bwd_cases) <= 0)
      fail("tb_pool_rows: pool_bwd.txt missing");
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 80;

    $display("tb_pool_rows: registers after reset");
    registers();
    tb.set_formats(Formats);
    tb.enable(1'b1);

    $display("tb_pool_rows: %0d forward bags from the NumPy cases", fwd_cases.size());
    forward_cases(16'h1000);
    tb.check_counters("forward cases");

    if (tb.Training) begin
      $display("tb_pool_rows: %0d backward updates from the NumPy cases", bwd_cases.size());
      backward_cases(16'h2000);
      tb.check_counters("backward cases");
    end

    $display("tb_pool_rows: empty bags");
    empty_bags(16'h3000);

    $display("tb_pool_rows: refused entries");
    refusals(16'h4000);

    $display("tb_pool_rows: rows that meet");
    meetings(16'h5000);

    $display("tb_pool_rows: row errors");
    row_errors(16'h6000);

    $display("tb_pool_rows: format write inside a bag");
    format_inside_bag(16'h6400);

    $display("tb_pool_rows: responses to drop");
    protocol_errors(16'h6500);

    $display("tb_pool_rows: format write taking effect in its access cycle");
    format_in_access_cycle(16'h6600);

    $display("tb_pool_rows: bags longer than the ring");
    long_bags(16'h6700);

    $display("tb_pool_rows: stall counter");
    stalls(16'h6100);

    $display("tb_pool_rows: CTRL.enable cleared inside a bag");
    enable_cut(16'h6200);

    $display("tb_pool_rows: TENANT writes");
    tenant_writes(16'h6300);

    $display("tb_pool_rows: the forward cases again under random latency and backpressure");
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 400;
    tb.u_server.req_ready_percent = 60;
    tb.u_server.pay_ready_percent = 70;
    tb.out_ready_percent = 50;
    forward_cases(16'h7000);

    tb.check_counters("end");
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule

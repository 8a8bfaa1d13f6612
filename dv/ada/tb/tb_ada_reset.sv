// Reset of the engine, its host and its row server in mid-traffic

module tb_ada_reset;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  `BZT_ADA_HARNESS

  localparam int Fp32Table = 0;
  localparam int Bf16Table = 1;
  localparam int RawFp32 = 2;
  localparam int RawBf16 = 3;
  localparam int Rows = 256;
  localparam int Rounds = 7;

  logic [31:0] learning_rate;

  // Tables, regions and values, as software must set them after every reset
  task automatic initialise();
    tb.set_lr(learning_rate);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(Fp32Table, 1'b1, FMT_FP32, 0, Rows);
    tb.set_table(Bf16Table, 1'b1, FMT_BF16, Rows, Rows);
    tb.set_table(RawFp32, 1'b0, FMT_FP32, 0, 0);
    tb.set_table(RawBf16, 1'b0, FMT_BF16, 0, 0);
    tb.state_init(Fp32Table, 32'h3DCC_CCCD);
    tb.state_init(Bf16Table, 32'h3F00_0000);
    tb.enable(1'b1);
  endtask

  task automatic traffic(input int count, input bit one_row);
    for (int index = 0; index < count; index++) begin
      int draw, table_id;
      row_t row;
      draw = $urandom_range(0, 99);
      table_id = draw < 35 ? Fp32Table : draw < 65 ? Bf16Table : draw < 80 ? RawFp32 : RawBf16;
      row = one_row ? 3 : row_t'($urandom_range(0, 12));
      if ($urandom_range(0, 99) < 25) tb.lookup(table_id, row, $urandom_range(0, 3));
      else
        tb.update(table_id, row, tb.random_grad(table_id % 2 ? FMT_BF16 : FMT_FP32),
                  $urandom_range(0, 9) == 0 ? $urandom_range(1, 20) : 0);
    end
  endtask

  // Release reset with an update on the host request port and the first beat
  // of its payload in the first cycle after it, a transfer on every other
  // input port and an APB write. The update is taken and held until software
  // has set the engine up again, and is then served as any other: stepped if
  // its table is an Adagrad table by then, raw otherwise.
  task automatic first_cycle_update(input string what);
    int table_id;
    row_t row;
    table_id = $urandom_range(Fp32Table, RawBf16);
    row = row_t'($urandom_range(0, 12));
    tb.update(table_id, row, tb.random_grad(table_id % 2 ? FMT_BF16 : FMT_FP32));
    learning_rate = 32'h3C00_0000 + 32'($urandom_range(0, 1 << 20));
    $display("tb_ada_reset: %s: update of table %0d row %0d and its payload in the first cycle",
             what, table_id, row);
    fork
      tb.set_lr(learning_rate);
      tb.reset_release();
    join

    // Registers are at their reset values, nothing is logged, the update and its payload are held
    repeat (12) @(posedge tb.clk);
    tb.reg_expect(AdaRegLr, learning_rate, "LR written in the first cycle after reset");
    tb.reg_expect(AdaRegCtrl, '0, "CTRL after reset");
    tb.reg_expect(AdaRegTenant, '0, "TENANT after reset");
    tb.reg_expect(AdaRegStateStatus, '0, "STATE_STATUS after reset");
    for (int index = 0; index < 4; index++) begin
      tb.reg_expect(tb.table_reg(index, AdaRegTableCtrl), '0, "TABLE_CTRL after reset");
      tb.reg_expect(tb.table_reg(index, AdaRegTableStateRows), '0, "TABLE_STATE_ROWS after reset");
    end
    for (int counter = 0; counter < AdaNumCounters; counter++)
      tb.reg_expect(tb.counter_reg(ada_counter_e'(counter)), '0, "counter after reset");
    tb.reg_expect(AdaRegErrStatus, '0, "ERR_STATUS after reset");
    tb.reg_expect(AdaRegErrRow, '0, "ERR_ROW after reset");
    tb.reg_expect(AdaRegErrCount, '0, "ERR_COUNT after reset");
    if (tb.ada_ref.events.size() != 0)
      fail($sformatf("tb_ada_reset: %s: %0d events logged after reset, expected none (%s)", what,
                     tb.ada_ref.events.size(), tb.ada_ref.events_text()));
    if (tb.ada_ref.taken.size() != 1 || tb.ada_ref.ready_rows.size() != 1)
      fail($sformatf("tb_ada_reset: %s: %0d requests and %0d payload rows held after reset, expected one each",
                     what, tb.ada_ref.taken.size(), tb.ada_ref.ready_rows.size()));
    tb.reg_expect(AdaRegStatus, {4'h0, 4'(tb.PayCredits), 8'(tb.ReqCredits), 8'h00},
                  "STATUS with a request held", 32'h000F_FF03);

    // Software initialises the state again before it sends updates of Adagrad tables
    initialise();
    tb.wait_quiet(50000, $sformatf("the update of the first cycle after %s", what));
    tb.check_registers($sformatf("after %s", what));
  endtask

  // Reset with requests, payloads, responses and possibly a state command in flight
  task automatic reset_in_traffic(input int round);
    $display("tb_ada_reset: round %0d, reset at cycle %0d with %0d requests outstanding, %0d taken and %0d admitted requests not yet sent",
             round, cycle, tb.u_host.outstanding_count, tb.ada_ref.taken.size(),
             tb.ada_ref.forwards.size());
    tb.reset_assert($urandom_range(1, 6));
    first_cycle_update($sformatf("reset %0d in traffic", round));
  endtask

  // Wait with a loop, because some simulators evaluate a wait condition
  // before the process reaches it
  task automatic wait_until_taken(input longint unsigned count);
    while (tb.requests_taken < count) @(posedge tb.clk);
  endtask

  initial begin
    tb.start("tb_ada_reset", 3_000_000, 1'b1);
    first_cycle_update("the reset at power-up");

    for (int round = 0; round < Rounds; round++) begin
      longint unsigned start_count, threshold;
      tb.u_server.latency_min = 20;
      tb.u_server.latency_max = $urandom_range(20, 400);
      tb.u_server.req_ready_percent = $urandom_range(50, 100);
      tb.u_server.pay_ready_percent = $urandom_range(50, 100);
      tb.u_server.poison_percent = $urandom_range(0, 3);
      tb.u_server.decerr_percent = $urandom_range(0, 3);
      tb.u_host.ready_percent = $urandom_range(30, 100);
      tb.u_host.credit_percent = $urandom_range(20, 100);
      tb.u_host.payload_ahead = $urandom_range(0, 2);
      traffic(400, round == 4);
      start_count = tb.requests_taken;
      threshold = start_count + $urandom_range(20, 300);
      case (round)
        // Updates admitted and stepped while the row server takes nothing, so that
        // the reset falls between their state writes and their payloads
        2: begin
          wait_until_taken(start_count + 20);
          tb.u_server.req_ready_percent = 0;
          while (tb.ada_ref.forwards.size() < 30 && tb.ada_ref.taken.size() < 16) @(posedge tb.clk);
          repeat (40) @(posedge tb.clk);
        end
        // A walk in progress
        3: begin
          threshold = start_count + $urandom_range(20, 100);
          wait_until_taken(threshold);
          fork
            tb.state_init(Bf16Table, 32'h3F80_0000);
            begin
              while (!tb.cmd_open) @(posedge tb.clk);
              repeat ($urandom_range(5, 200)) @(posedge tb.clk);
            end
          join_any
        end
        // Updates of one row back to back, the state forwarded between them
        4: begin
          threshold = start_count + $urandom_range(40, 150);
          wait_until_taken(threshold);
          repeat ($urandom_range(0, 5)) @(posedge tb.clk);
        end
        default: begin
          wait_until_taken(threshold);
          repeat ($urandom_range(0, 40)) @(posedge tb.clk);
          if ($urandom_range(0, 1)) @(negedge tb.clk);
        end
      endcase
      disable fork;
      tb.u_server.req_ready_percent = 100;
      reset_in_traffic(round);
      traffic(300, 1'b0);
      tb.wait_quiet(500000, $sformatf("traffic after reset %0d", round));
      tb.check_registers($sformatf("round %0d", round));
      tb.check_stepped_words($sformatf("round %0d", round));
    end

    // A reset with nothing in flight, then traffic to the end
    tb.reset_assert(3);
    first_cycle_update("a reset with nothing in flight");
    traffic(200, 1'b0);
    tb.wait_quiet(500000, "final traffic");
    tb.check_registers("end");
    tb.finish();
  end

endmodule

// Random Adagrad, pass-through and lookup traffic under backpressure, errors and register writes

module tb_ada_stress;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  `BZT_ADA_HARNESS

  localparam int NumTablesUsed = 12;
  localparam int Rounds = 8;
  localparam int RequestsPerRound = 1500;

  typedef struct {
    bit      adagrad;
    format_e format;
    int      base;
    int      rows;
  } plan_t;

  plan_t plan[NumTablesUsed];
  int    area;
  bit    feeding;
  int    actions[string];

  // Tables 0 to 3 step, 2 and 3 share words, 4 to 7 pass raw, 8 and 9 have
  // small regions so that many rows fall outside, 10 and 11 change their
  // Adagrad bit under traffic. Every region lies in the words initialised at
  // the start.
  task automatic plan_tables();
    int span;
    span = area / 16;
    for (int table_id = 0; table_id < NumTablesUsed; table_id++) begin
      plan[table_id].adagrad = table_id < 4 || table_id == 8 || table_id == 9 || table_id == 10;
      plan[table_id].format = format_e'(table_id % 2);
      plan[table_id].base = table_id * span;
      plan[table_id].rows = span;
    end
    plan[3].base = plan[2].base + span / 2;
    plan[8].rows = 4;
    plan[9].rows = 6;
    foreach (plan[table_id])
      tb.set_table(table_id, plan[table_id].adagrad, plan[table_id].format, plan[table_id].base,
                   plan[table_id].rows);
  endtask

  function automatic row_t pick_row(input int table_id);
    int span;
    span = plan[table_id].rows + (table_id == 8 || table_id == 9 ? 4 : 0);
    if ($urandom_range(0, 99) < 60) return row_t'($urandom_range(0, 5));
    if ($urandom_range(0, 99) < 3) return row_t'($urandom());
    return row_t'($urandom_range(0, span - 1));
  endfunction

  function automatic int pick_gap();
    int draw;
    draw = $urandom_range(0, 99);
    if (draw < 80) return 0;
    if (draw < 97) return $urandom_range(1, 12);
    return $urandom_range(20, 120);
  endfunction

  task automatic push_request();
    int draw, table_id, other;
    draw = $urandom_range(0, 199);
    other = (tb.ada_ref.tenant + $urandom_range(1, tb.NumTenants - 1)) % tb.NumTenants;
    if (draw == 0) begin
      tb.refused_request(other, $urandom_range(0, NumTablesUsed - 1), pick_row(0),
                         opcode_e'($urandom_range(0, 1)));
      return;
    end
    if (draw == 1) begin
      tb.stray_row(other, tb.random_grad(FMT_FP32));
      return;
    end
    draw = $urandom_range(0, 99);
    if (draw < 25) begin
      tb.lookup($urandom_range(0, NumTablesUsed - 1), pick_row(0), pick_gap());
      return;
    end
    if (draw < 65) table_id = $urandom_range(0, 3);
    else if (draw < 80) table_id = $urandom_range(4, 7);
    else table_id = $urandom_range(8, 11);
    tb.update(table_id, pick_row(table_id),
              tb.random_grad(plan[table_id].format, $urandom_range(0, 19) == 0 ? 2 : 0),
              pick_gap());
  endtask

  task automatic feeder(input int count);
    for (int index = 0; index < count; index++) begin
      while (tb.u_host.items.size() >= 24) @(posedge tb.clk);
      push_request();
    end
    feeding = 1'b0;
  endtask

  function automatic logic [31:0] random_scalar(input int low, input int high);
    return {1'b0, 8'($urandom_range(low, high)), 23'($urandom())};
  endfunction

  // A hot state word of a stepping table
  function automatic int hot_word();
    int table_id;
    table_id = $urandom_range(0, 3);
    return plan[table_id].base + $urandom_range(0, 5);
  endfunction

  // One register write, state command, fault or pause, at random
  task automatic action();
    int draw;
    draw = $urandom_range(0, 99);
    if (draw < 12) begin
      actions["lr"]++;
      tb.set_lr(random_scalar(112, 124));
    end else if (draw < 22) begin
      actions["eps"]++;
      tb.set_eps($urandom_range(0, 3) == 0 ? 32'h0 : random_scalar(90, 115));
    end else if (draw < 32) begin
      int table_id;
      table_id = $urandom_range(10, 11);
      plan[table_id].adagrad = !plan[table_id].adagrad;
      actions["adagrad bit"]++;
      tb.reg_write(tb.table_reg(table_id, AdaRegTableCtrl),
                   {30'h0, plan[table_id].format, plan[table_id].adagrad});
    end else if (draw < 38) begin
      int table_id;
      table_id = $urandom_range(8, 9);
      plan[table_id].rows = $urandom_range(0, 8);
      actions["region size"]++;
      tb.reg_write(tb.table_reg(table_id, AdaRegTableStateRows), 32'(plan[table_id].rows));
    end else if (draw < 44) begin
      int table_id;
      table_id = $urandom_range(8, 9);
      plan[table_id].base = $urandom_range(0, area - 16);
      actions["region move"]++;
      tb.set_table(table_id, plan[table_id].adagrad, plan[table_id].format, plan[table_id].base,
                   plan[table_id].rows);
    end else if (draw < 56) begin
      logic [31:0] value;
      actions["READ"]++;
      tb.state_read(hot_word(), value);
    end else if (draw < 64) begin
      actions["WRITE"]++;
      tb.state_write(hot_word(), $urandom_range(0, 1) ? 32'h0 : random_scalar(100, 130));
    end else if (draw < 68) begin
      int table_id;
      table_id = $urandom_range(0, 3);
      actions["INIT"]++;
      tb.state_init(table_id, random_scalar(100, 127));
    end else if (draw < 80) begin
      int word;
      word = hot_word();
      if (tb.word_quiet(word)) begin
        bit two;
        two = $urandom_range(0, 2) != 0;
        actions[two ? "flip two bits" : "flip one bit"]++;
        tb.corrupt_word(word, two);
      end
    end else if (draw < 84) begin
      actions["repair"]++;
      tb.state_init($urandom_range(0, 3), random_scalar(100, 127));
    end else if (draw < 88) begin
      if (tb.u_host.outstanding_count >= 4 && !tb.ada_ref.idle()) begin
        actions["TENANT under traffic"]++;
        tb.reg_write(AdaRegTenant, 32'((tb.ada_ref.tenant + 1) % tb.NumTenants));
      end
    end else begin
      actions["enable cleared"]++;
      tb.enable(1'b0);
      repeat ($urandom_range(50, 600)) @(posedge tb.clk);
      tb.enable(1'b1);
    end
  endtask

  // Counters and the log are cleared at quiet points only, because the
  // specification does not give the cycle in which a port event counts
  task automatic clear_some(input int round);
    if ($urandom_range(0, 1)) begin
      for (int counter = 0; counter < AdaNumCounters; counter++)
        if ($urandom_range(0, 1)) tb.reg_write(tb.counter_reg(ada_counter_e'(counter)), '0);
      tb.reg_write(AdaRegEccCorrected, '0);
    end
    if ($urandom_range(0, 1)) tb.clear_errors();
    tb.check_registers($sformatf("round %0d, cleared", round));
  endtask

  task automatic controller();
    while (feeding) begin
      repeat ($urandom_range(60, 500)) @(posedge tb.clk);
      if (feeding) action();
    end
  endtask

  // Host, row server and error settings of one round
  task automatic configure(input int round);
    int style;
    style = round % 4;
    tb.u_host.request_percent = style == 0 ? 100 : $urandom_range(30, 100);
    tb.u_host.payload_percent = style == 0 ? 100 : $urandom_range(50, 100);
    tb.u_host.ready_percent = style == 0 ? 100 : $urandom_range(20, 100);
    tb.u_host.credit_percent = style == 0 ? 100 : $urandom_range(10, 100);
    tb.u_host.credit_limit = style == 3 ? $urandom_range(2, 6) : $urandom_range(16, 128);
    tb.u_host.payload_ahead = $urandom_range(0, 3);
    tb.u_host.payload_delay = style == 2 ? 40 : 0;
    tb.u_server.latency_min = style == 0 ? 20 : $urandom_range(20, 100);
    tb.u_server.latency_max = style == 0 ? 20 : $urandom_range(tb.u_server.latency_min, 400);
    tb.u_server.req_ready_percent = style == 0 ? 100 : $urandom_range(40, 100);
    tb.u_server.pay_ready_percent = style == 0 ? 100 : $urandom_range(40, 100);
    tb.u_server.credit_delay_min = 3;
    tb.u_server.credit_delay_max = style == 1 ? 40 : 3 + $urandom_range(0, 10);
    tb.u_server.poison_percent = $urandom_range(0, 3);
    tb.u_server.decerr_percent = $urandom_range(0, 3);
    $display("tb_ada_stress: round %0d: host %0d%% requests, %0d%% beats, %0d%% ready, %0d%% credits up to %0d, %0d rows ahead",
             round, tb.u_host.request_percent, tb.u_host.payload_percent, tb.u_host.ready_percent,
             tb.u_host.credit_percent, tb.u_host.credit_limit, tb.u_host.payload_ahead);
    $display("tb_ada_stress: round %0d: row server latency %0d to %0d, ready %0d%% and %0d%%, credits after %0d to %0d cycles, %0d%% POISON, %0d%% DECERR",
             round, tb.u_server.latency_min, tb.u_server.latency_max, tb.u_server.req_ready_percent,
             tb.u_server.pay_ready_percent, tb.u_server.credit_delay_min,
             tb.u_server.credit_delay_max, tb.u_server.poison_percent, tb.u_server.decerr_percent);
  endtask

  initial begin
    tb.start("tb_ada_stress", 5_000_000);
    area = tb.StateRows < 4096 ? tb.StateRows : 4096;

    // Initialise every word the tables will use through a table that covers them
    tb.set_lr(32'h3C23_D70A);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(63, 1'b0, FMT_FP32, 0, area);
    tb.state_init(63, 32'h3DCC_CCCD);
    plan_tables();
    tb.enable(1'b1);

    for (int round = 0; round < Rounds; round++) begin
      configure(round);
      feeding = 1'b1;
      fork
        feeder(RequestsPerRound);
        controller();
      join
      tb.wait_quiet(2_000_000, $sformatf("round %0d", round));
      tb.check_registers($sformatf("round %0d", round));
      clear_some(round);
    end

    foreach (actions[name]) $display("tb_ada_stress: %0d times %s", actions[name], name);
    tb.check_stepped_words("end");
    tb.finish();
  end

endmodule

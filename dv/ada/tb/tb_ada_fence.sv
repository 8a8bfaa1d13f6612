// State commands as fences against updates of Adagrad tables

module tb_ada_fence;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  `BZT_ADA_HARNESS

  localparam int Fp32Table = 1;
  localparam int Bf16Table = 2;
  localparam int RawTable = 3;
  localparam int EmptyTable = 4;
  localparam int SweepCycles = 16;

  int fp32_rows;
  int bf16_base;
  int bf16_rows;
  int closest_before;
  int held_after_presenting;
  int cases_before;
  int cases_held;

  function automatic longint unsigned key(input int table_id, input row_t row);
    return {table_t'(table_id), row};
  endfunction

  // Queue requests that the test presents by hand, with the payloads of the
  // updates among them already held by the engine
  task automatic prepare(input ada_host_item_t items[$]);
    int rows;
    tb.u_host.paused = 1'b1;
    rows = 0;
    foreach (items[index]) begin
      tb.u_host.items.push_back(items[index]);
      if (items[index].opcode == OP_UPDATE) rows++;
    end
    tb.u_host.payload_ahead = rows;
    while (tb.u_host.rows.size() > 0 || tb.u_host.early_rows != rows) @(posedge tb.clk);
    repeat (8) @(posedge tb.clk);
  endtask

  task automatic finish_case(input string what);
    tb.u_host.payload_ahead = 0;
    tb.u_host.paused = 1'b0;
    tb.wait_quiet(50000, what);
  endtask

  function automatic ada_host_item_t item(input int table_id, input row_t row, input opcode_e opcode);
    format_e format;
    format = table_id == Bf16Table ? FMT_BF16 : FMT_FP32;
    return tb.make_item(table_t'(table_id), row, opcode,
                        opcode == OP_UPDATE ? tb.random_grad(format) : '0, 0);
  endfunction

  // Write the command's operands, then the command itself
  task automatic command_operands(input state_op_e op, input int table_id, input int word,
                                  input logic [31:0] value);
    if (op == STATE_OP_INIT) tb.reg_write(AdaRegStateInit, value);
    else begin
      tb.reg_write(AdaRegStateAddr, 32'(word));
      tb.reg_write(AdaRegStateWdata, value);
    end
  endtask

  task automatic command(input state_op_e op, input int table_id);
    tb.reg_write(AdaRegStateCmd, {18'h0, 6'(table_id), 6'h0, op});
  endtask

  // Requests presented from the cycle after the command's access cycle: a
  // lookup and a raw update, which pass during the fence, then updates of the
  // first and the last word of the command, an update outside the region and
  // a lookup behind them, which wait
  task automatic cycle_after(input state_op_e op);
    ada_host_item_t items[$];
    int table_id, first_row, last_row, word;
    longint unsigned access, stepped_first, stepped_last;
    logic [31:0] status;
    table_id = op == STATE_OP_INIT ? Bf16Table : Fp32Table;
    first_row = op == STATE_OP_INIT ? 0 : 7;
    last_row = op == STATE_OP_INIT ? bf16_rows - 1 : 7;
    word = op == STATE_OP_INIT ? bf16_base : 7;
    $display("tb_ada_fence: %s, then requests from the cycle after its access cycle",
             op == STATE_OP_INIT ? "INIT" : "WRITE");
    items.push_back(item(RawTable, 40, OP_LOOKUP));
    items.push_back(item(RawTable, 41, OP_UPDATE));
    items.push_back(item(table_id, row_t'(first_row), OP_UPDATE));
    items.push_back(item(table_id, row_t'(last_row), OP_UPDATE));
    items.push_back(item(EmptyTable, 3, OP_UPDATE));
    items.push_back(item(RawTable, 42, OP_LOOKUP));
    prepare(items);
    command_operands(op, table_id, word, 32'h3E00_0000 + $urandom_range(0, 1000));
    fork
      command(op, table_id);
      begin
        @(tb.cmd_taken_event);
        access = cycle;
        repeat (items.size()) begin
          @(negedge tb.clk);
          tb.u_host.present_head();
        end
        // An INIT of the whole region is still walking here
        if (op == STATE_OP_INIT) begin
          tb.reg_read(AdaRegStatus, status);
          if (!status[AdaStatusFence]) fail("tb_ada_fence: STATUS.fence clear while INIT walks");
        end
      end
    join
    tb.wait_state_done("command");
    finish_case("requests after the command");

    // The lookup and the raw update were admitted while the command was busy,
    // the updates of Adagrad tables after it
    stepped_first = tb.key_admit_cycle[key(table_id, row_t'(first_row))];
    stepped_last = tb.key_admit_cycle[key(table_id, row_t'(last_row))];
    $display("tb_ada_fence: access cycle %0d: lookup admitted %0d, raw update %0d, Adagrad updates %0d and %0d, range update %0d, lookup behind %0d",
             access, tb.key_admit_cycle[key(RawTable, 40)] - access,
             tb.key_admit_cycle[key(RawTable, 41)] - access, stepped_first - access,
             stepped_last - access, tb.key_admit_cycle[key(EmptyTable, 3)] - access,
             tb.key_admit_cycle[key(RawTable, 42)] - access);
    if (tb.key_admit_cycle[key(RawTable, 41)] >= stepped_first)
      fail("tb_ada_fence: the raw update was not admitted ahead of the fenced update");
    if (tb.key_admit_cycle[key(RawTable, 42)] <= stepped_first)
      fail("tb_ada_fence: the lookup behind the fenced update was admitted before it");
  endtask

  // An update presented in cycle P and the command's access cycle at P + d,
  // for every d: those admitted up to the access cycle use the old state and
  // those admitted after use the state the command wrote
  task automatic sweep(input state_op_e op);
    $display("tb_ada_fence: %s with an update presented 0 to %0d cycles before its access cycle",
             op == STATE_OP_INIT ? "INIT" : "WRITE", SweepCycles);
    for (int offset = 0; offset <= SweepCycles; offset++) begin
      ada_host_item_t items[$];
      row_t row;
      longint unsigned access, presented, admitted;
      row = row_t'(op == STATE_OP_INIT ? 100 : 20 + offset);
      items.push_back(item(Fp32Table, row, OP_UPDATE));
      prepare(items);
      command_operands(op, Fp32Table, int'(row), 32'h3F00_0000 + 32'(offset));
      @(negedge tb.clk);
      fork
        begin
          repeat (3) @(negedge tb.clk);
          tb.u_host.present_head();
        end
        begin
          repeat (offset) @(negedge tb.clk);
          command(op, Fp32Table);
        end
      join
      access = tb.cmd_access_cycle;
      tb.wait_state_done("command");
      finish_case("sweep");
      admitted = tb.key_admit_cycle[key(Fp32Table, row)];
      presented = tb.last_req_present_cycle;
      if (admitted <= access) begin
        cases_before++;
        if (int'(access - admitted) < closest_before) closest_before = int'(access - admitted);
        $display("tb_ada_fence: presented %0d cycles before the access cycle, admitted %0d cycles before it",
                 access - presented, access - admitted);
      end else begin
        cases_held++;
        if (presented < access) held_after_presenting++;
        $display("tb_ada_fence: presented %0d cycles before the access cycle, held by the fence and admitted %0d cycles after it",
                 access - presented, admitted - access);
      end
      tb.check_store("sweep", int'(row), 1);
    end
  endtask

  // A READ is no fence: it returns the word after some prefix of the updates admitted before it
  task automatic read_under_updates();
    $display("tb_ada_fence: READ of a word while it is stepped back to back");
    for (int round = 0; round < 6; round++) begin
      logic [31:0] value, status;
      for (int index = 0; index < 24; index++)
        tb.update(Fp32Table, 3, tb.random_grad(FMT_FP32));
      repeat (20 + 7 * round) @(posedge tb.clk);
      tb.state_read(3, value);
      tb.reg_read(AdaRegStatus, status);
      if (status[AdaStatusFence]) fail("tb_ada_fence: STATUS.fence set after a READ");
      tb.wait_quiet(50000, "READ under updates");
    end
  endtask

  initial begin
    tb.start("tb_ada_fence", 2_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 60;
    fp32_rows = tb.StateRows / 2 < 512 ? tb.StateRows / 2 : 512;
    bf16_base = tb.StateRows / 2;
    bf16_rows = tb.StateRows / 2 < 2048 ? tb.StateRows / 2 : 2048;
    closest_before = 1 << 30;
    tb.set_lr(32'h3C23_D70A);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(Fp32Table, 1'b1, FMT_FP32, 0, fp32_rows);
    tb.set_table(Bf16Table, 1'b1, FMT_BF16, bf16_base, bf16_rows);
    tb.set_table(RawTable, 1'b0, FMT_FP32, 0, 0);
    tb.set_table(EmptyTable, 1'b1, FMT_FP32, 0, 0);
    tb.state_init(Fp32Table, 32'h3DCC_CCCD);
    tb.state_init(Bf16Table, 32'h3F80_0000);
    tb.enable(1'b1);

    for (int round = 0; round < 2; round++) begin
      cycle_after(STATE_OP_INIT);
      cycle_after(STATE_OP_WRITE);
    end
    tb.check_store("after the fences", bf16_base, 1);
    tb.check_store("after the fences", bf16_base + bf16_rows - 1, 1);
    tb.check_store("after the fences", 7, 1);
    sweep(STATE_OP_WRITE);
    sweep(STATE_OP_INIT);
    read_under_updates();

    $display("MEASURE ada_fence_cases before=%0d closest_before=%0d held=%0d held_after_presenting=%0d longest_command=%0d",
             cases_before, closest_before, cases_held, held_after_presenting, tb.cmd_longest);
    if (closest_before > 1)
      fail($sformatf("tb_ada_fence: no update admitted within a cycle of the access cycle (closest %0d)",
                     closest_before));
    if (held_after_presenting == 0)
      fail("tb_ada_fence: no update presented before the command was held by it");
    tb.check_registers("end");
    tb.finish();
  end

endmodule

// Adagrad state unit test

module tb_ada_state;
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );

`ifdef ADA_STATE_ROWS
  localparam int unsigned StateRows = `ADA_STATE_ROWS;
`else
  localparam int unsigned StateRows = LayoutStateRows;
`endif

  // Offsets from the cycle in which an update is on admit_i (A + 1): its G,
  // its rate output and its state write
  localparam int GDelay = AdmitToG - 1;
  localparam int RateDelay = AdmitToRate - 1;
  localparam int WriteDelay = AdmitToStateWrite - 1;

  // Spacings of two updates on admit_i. Intake admits in phase 0 of the
  // frame only, so it makes multiples of four. The unit allows every spacing
  // from four but seven, at which a read would meet the write before it.
  localparam int MinSpacing = FrameCycles;
  localparam int MaxSpacing = 16;
  localparam int PortClashSpacing = AdmitToStateWrite - AdmitToStateRead;

  localparam int BurstUpdates = 10;
  localparam int RandomUpdates = 6000;
  localparam int HistoryKept = 64;
  localparam int ReadLimit = 7;
  localparam int MaxErrorsShown = 20;
  localparam int RandomInitMax = 2048;
  localparam longint WatchdogCycles = 2_000_000 + 4 * longint'(StateRows);

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  ada_admit_t      admit;
  ada_g_t          g;
  ada_rate_in_t    rate;
  ada_state_cmd_t  cmd;
  ada_state_done_t done;
  ada_err_evt_t    err;
  logic            corrected;

  bzt_ada_state #(
      .StateRows(StateRows)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .admit_i        (admit),
      .g_i            (g),
      .rate_o         (rate),
      .cmd_i          (cmd),
      .done_o         (done),
      .err_o          (err),
      .ctr_corrected_o(corrected)
  );

  always #5 clk = ~clk;

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run
  always @(negedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "tb_ada_state: watchdog expired after %0d cycles", cycle);
  end

  // -------------------------------------------------------------------------
  // Plans, expectations and the model
  // -------------------------------------------------------------------------

  typedef struct {
    bit        check_m;
    fp32_t     m;
    fp32_t     lr;
    fp32_t     eps;
    ada_side_t side;
  } rate_exp_t;

  typedef struct {
    tag_t   tag;
    table_t table_id;
    row_t   row;
  } err_exp_t;

  // One content of a state word: after a state write, a walk or a flip
  typedef struct {
    longint issued;
    longint written;
    fp32_t  value;
    bit     corrected;
    bit     uncorrectable;
  } word_state_t;

  ada_admit_t      admit_plan            [longint];
  fp32_t           g_plan                [longint];
  ada_state_cmd_t  cmd_plan              [longint];
  bit              reset_plan            [longint];
  rate_exp_t       rate_exp              [longint];
  err_exp_t        err_exp               [longint];
  bit              corrected_exp         [longint];

  // Model of each initialised word, in admission order
  fp32_t           model_m               [int];
  bit              model_poisoned        [int];
  bit              model_correctable     [int];
  longint          last_step             [int];
  word_state_t     history               [int]          [$];

  longint          last_admit = -100;
  longint          fence_start = -1;
  longint          fence_end = -1;
  bit              cmd_busy = 1'b0;
  bit              done_seen = 1'b0;
  longint          done_cycle = 0;
  ada_state_done_t done_value;

  int              errors = 0;
  int              updates = 0;
  int              stepped = 0;
  int              poisoned_updates = 0;
  int              corrected_updates = 0;
  int              forwarded_updates = 0;
  int              reads = 0;
  int              inits = 0;
  int              writes = 0;
  int              resets = 0;
  int              rate_checks = 0;
  int              spacing_count         [MaxSpacing+1];

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Values
  // -------------------------------------------------------------------------

  function automatic fp32_t make_fp32(bit sign, int unsigned exponent, logic [22:0] man);
    return {sign, 8'(exponent), man};
  endfunction

  // G as norm makes it: mostly small positive values, with the odd special
  function automatic fp32_t random_g(bit specials);
    int unsigned choice;
    choice = $urandom_range(999);
    if (specials) begin
      if (choice < 20) return Fp32PosZero;
      if (choice < 35) return make_fp32(1'b0, 0, 23'($urandom()));
      if (choice < 42) return make_fp32(1'b0, 255, '0);
      if (choice < 48) return Fp32QuietNan;
      if (choice < 70) return make_fp32(1'b1, $urandom_range(100, 130), 23'($urandom()));
      if (choice < 80) return make_fp32(1'b0, $urandom_range(200, 254), 23'($urandom()));
    end
    return make_fp32(1'b0, $urandom_range(100, 128), 23'($urandom()));
  endfunction

  function automatic fp32_t random_init();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 5) return Fp32PosZero;
    if (choice < 8) return make_fp32(1'b0, 0, 23'($urandom()));
    return make_fp32(1'b0, $urandom_range(90, 130), 23'($urandom()));
  endfunction

  function automatic int random_addr();
    return int'($urandom_range(StateRows - 1));
  endfunction

  // -------------------------------------------------------------------------
  // Backdoor of the state RAM
  // -------------------------------------------------------------------------

  state_code_t backdoor_code;
  int          backdoor_addr;

`ifdef BZT_RAM_MACROS
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroRows = (StateRows + MacroDepth - 1) / MacroDepth;

  event peek_event;
  event poke_event;

  for (genvar row = 0; row < MacroRows; row++) begin : g_backdoor
    always @(peek_event) begin
      if (backdoor_addr / MacroDepth == row) begin
        backdoor_code = dut.u_ram.g_macro.g_rows[row].g_cols[0].g_narrow.u_macro.mem[
            backdoor_addr%MacroDepth];
      end
    end
    always @(poke_event) begin
      if (backdoor_addr / MacroDepth == row) begin
        dut.u_ram.g_macro.g_rows[row].g_cols[0].g_narrow.u_macro.mem[backdoor_addr%MacroDepth] =
            backdoor_code;
      end
    end
  end

  task automatic peek(input int addr, output state_code_t code);
    backdoor_addr = addr;
    ->peek_event;
    #0;
    code = backdoor_code;
  endtask

  task automatic poke(input int addr, input state_code_t code);
    backdoor_addr = addr;
    backdoor_code = code;
    ->poke_event;
    #0;
  endtask
`else
  task automatic peek(input int addr, output state_code_t code);
    code = dut.u_ram.g_flops.mem_q[addr];
  endtask

  task automatic poke(input int addr, input state_code_t code);
    dut.u_ram.g_flops.mem_q[addr] = code;
  endtask
`endif

  // -------------------------------------------------------------------------
  // Driver and checker, at the falling edge
  // -------------------------------------------------------------------------

  always @(negedge clk) begin
    rst_n = !reset_plan.exists(cycle);
    admit = '0;
    g     = '0;
    cmd   = '0;
    if (admit_plan.exists(cycle)) begin
      admit = admit_plan[cycle];
      admit_plan.delete(cycle);
    end
    if (g_plan.exists(cycle)) begin
      g = '{valid: 1'b1, value: g_plan[cycle]};
      g_plan.delete(cycle);
    end
    if (cmd_plan.exists(cycle)) begin
      cmd = cmd_plan[cycle];
      cmd_plan.delete(cycle);
    end

    // Check once a reset that starts at this edge has taken effect
    #1;
    check_outputs();
  end

  function automatic void check_outputs();
    if (!rst_n) begin
      if (rate.valid || err.valid || done.valid || corrected) begin
        report_error("output valid in reset");
      end
      return;
    end

    // Rate output of every update
    if (rate_exp.exists(cycle)) begin
      rate_exp_t exp;
      exp = rate_exp[cycle];
      rate_exp.delete(cycle);
      rate_checks++;
      if (!rate.valid) begin
        report_error("rate output missing");
      end else if (rate.side != exp.side || rate.lr != exp.lr || rate.eps != exp.eps) begin
        report_error($sformatf(
                     "rate side %p lr %h eps %h, expected %p %h %h",
                     rate.side,
                     rate.lr,
                     rate.eps,
                     exp.side,
                     exp.lr,
                     exp.eps
                     ));
      end else if (exp.check_m && rate.m !== exp.m) begin
        report_error($sformatf("m %h, expected %h", rate.m, exp.m));
      end
    end else if (rate.valid) begin
      report_error("rate output not expected");
    end

    // Poison events
    if (err_exp.exists(cycle)) begin
      err_exp_t exp;
      exp = err_exp[cycle];
      err_exp.delete(cycle);
      if (!err.valid || err.code != ADA_ERR_STATE_POISON || err.tag != exp.tag ||
          err.table_id != exp.table_id || err.row != exp.row) begin
        report_error($sformatf(
                     "error event %p, expected STATE_POISON tag %0d table %0d row %0d",
                     err,
                     exp.tag,
                     exp.table_id,
                     exp.row
                     ));
      end
    end else if (err.valid) begin
      report_error($sformatf("error event %p not expected", err));
    end

    // Corrected words used
    if (corrected_exp.exists(cycle)) begin
      corrected_exp.delete(cycle);
      if (!corrected) report_error("corrected word not counted");
    end else if (corrected) begin
      report_error("corrected word counted but not expected");
    end

    // Command ends
    if (done.valid) begin
      if (!cmd_busy || done_seen) begin
        report_error("command end without a command");
      end
      done_seen  = 1'b1;
      done_cycle = cycle;
      done_value = done;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Planning
  // -------------------------------------------------------------------------

  function automatic void record_state(int addr, longint issued, longint written, fp32_t value,
                                       bit corrected, bit uncorrectable);
    history[addr].push_back('{issued, written, value, corrected, uncorrectable});
    if (history[addr].size() > HistoryKept) void'(history[addr].pop_front());
  endfunction

  // Plan an update on admit_i in cycle at, and what the unit must answer
  function automatic void plan_update(longint at, ada_kind_e kind, int addr, fp32_t g_value);
    ada_admit_t entry;
    rate_exp_t  exp;
    longint     spacing;

    spacing = at - last_admit;
    if (at <= cycle || spacing < MinSpacing || spacing == PortClashSpacing) begin
      $fatal(1, "tb_ada_state: update planned at %0d after %0d, now %0d", at, last_admit, cycle);
    end
    if (kind == ADA_KIND_STEP && fence_start >= 0 && at > fence_start &&
        (fence_end < 0 || at < fence_end + 2)) begin
      $fatal(1, "tb_ada_state: stepped update planned at %0d inside a fence", at);
    end
    if (kind == ADA_KIND_STEP && !model_m.exists(addr)) begin
      $fatal(1, "tb_ada_state: stepped update of word %0d, which is not initialised", addr);
    end
    last_admit = at;
    updates++;

    entry = '{
        valid: 1'b1,
        kind: kind,
        format: format_e'($urandom_range(1)),
        buf_row: buf_row_t'($urandom_range(AdaBufferRows - 1)),
        addr: state_addr_t'(addr),
        lr: make_fp32(1'b0, $urandom_range(110, 126), 23'($urandom())),
        eps: make_fp32(1'b0, $urandom_range(90, 110), 23'($urandom())),
        tag: tag_t'($urandom()),
        table_id: table_t'($urandom()),
        row: row_t'($urandom())
    };
    if (kind != ADA_KIND_STEP) entry.addr = state_addr_t'($urandom());
    admit_plan[at] = entry;

    exp.check_m = 1'b0;
    exp.m = '0;
    exp.lr = entry.lr;
    exp.eps = entry.eps;
    exp.side = '{kind: kind, status: ST_OKAY, format: entry.format, buf_row: entry.buf_row};

    if (kind == ADA_KIND_RANGE) begin
      exp.side.status = ST_DECERR;
    end else if (kind == ADA_KIND_STEP) begin
      stepped++;
      g_plan[at+GDelay] = g_value;
      if (last_step.exists(addr) && at - last_step[addr] < PortClashSpacing) begin
        forwarded_updates++;
      end
      if (last_step.exists(addr) && at - last_step[addr] <= MaxSpacing) begin
        spacing_count[at-last_step[addr]]++;
      end
      last_step[addr] = at;
      if (model_poisoned[addr]) begin
        poisoned_updates++;
        exp.side.status = ST_POISON;
        err_exp[at+RateDelay] = '{tag: entry.tag, table_id: entry.table_id, row: entry.row};
      end else begin
        model_m[addr] = bzt_ref_fp32_add(model_m[addr], g_value);
        exp.check_m = 1'b1;
        exp.m = model_m[addr];
        if (model_correctable[addr]) begin
          corrected_updates++;
          corrected_exp[at+RateDelay] = 1'b1;
          model_correctable[addr] = 1'b0;
        end
        record_state(addr, at, at + WriteDelay, model_m[addr], 1'b0, 1'b0);
      end
    end
    rate_exp[at+RateDelay] = exp;
  endfunction

  // Wait for n cycles, n >= 1, ending at a falling edge
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until every planned update has left the unit
  task automatic wait_quiet();
    while (cycle <= last_admit + WriteDelay + 1) @(negedge clk);
  endtask

  // Flip one or two bits of a quiet, clean word through the backdoor
  task automatic inject(int addr, int flips);
    state_code_t code;
    int first;
    int second;
    if (!model_m.exists(
            addr
        ) || model_poisoned[addr] || model_correctable[addr] || (last_step.exists(
            addr
        ) && cycle <= last_step[addr] + WriteDelay)) begin
      $fatal(1, "tb_ada_state: flip of word %0d, which is not clean and quiet", addr);
    end
    peek(addr, code);
    first = $urandom_range(StateCodeW - 1);
    second = (first + 1 + $urandom_range(StateCodeW - 2)) % StateCodeW;
    code[first] = !code[first];
    if (flips == 2) begin
      code[second] = !code[second];
      model_poisoned[addr] = 1'b1;
    end else begin
      model_correctable[addr] = 1'b1;
    end
    poke(addr, code);
    record_state(addr, cycle, cycle, model_m[addr], flips == 1, flips == 2);
  endtask

  // Run one state command from cycle at and wait for its end. INIT and WRITE
  // fence stepped updates from at until two cycles after the end.
  task automatic run_command(longint at, state_op_e op, int addr, int count, fp32_t value);
    longint limit;
    if (at <= cycle || cmd_busy) $fatal(1, "tb_ada_state: command planned at %0d", at);
    cmd_plan[at] = '{
        valid: 1'b1,
        op: op,
        addr: state_addr_t'(addr),
        count: state_count_t'(count),
        data: value
    };
    cmd_busy = 1'b1;
    done_seen = 1'b0;
    if (op != STATE_OP_READ) begin
      fence_start = at;
      fence_end   = -1;
      for (int word = addr; word < addr + count; word++) begin
        model_m[word] = value;
        model_poisoned[word] = 1'b0;
        model_correctable[word] = 1'b0;
        record_state(word, at, at, value, 1'b0, 1'b0);
      end
    end
    limit = at + ((op == STATE_OP_READ) ? ReadLimit : int'(FenceDrainCycles) + count);
    while (!done_seen && cycle <= limit) @(negedge clk);
    if (!done_seen) begin
      report_error($sformatf(
                   "command %s of word %0d did not end by cycle %0d", op.name(), addr, limit));
      done_cycle = cycle;
    end
    cmd_busy = 1'b0;
    if (op == STATE_OP_READ) begin
      reads++;
      check_read(at, addr);
    end else begin
      fence_end = done_cycle;
      if (op == STATE_OP_INIT) inits++;
      else writes++;
    end
  endtask

  // A read returns the word after some prefix of the states before it, one
  // that holds every state written before the command
  function automatic void check_read(longint at, int addr);
    int first;
    int last;
    bit match;
    if (!history.exists(addr) || history[addr].size() == 0) return;
    first = 0;
    last  = -1;
    for (int index = 0; index < history[addr].size(); index++) begin
      if (history[addr][index].written < at) first = index;
      if (history[addr][index].issued <= at) last = index;
    end
    match = 1'b0;
    for (int index = first; index <= last; index++) begin
      word_state_t state;
      state = history[addr][index];
      if (done_value.uncorrectable == state.uncorrectable &&
          done_value.corrected == state.corrected &&
          (state.uncorrectable || done_value.rdata == state.value)) begin
        match = 1'b1;
      end
    end
    if (!match) begin
      report_error($sformatf(
                   "read of word %0d gave %h corrected %b uncorrectable %b, expected state %0d to %0d, last %h %b %b",
                   addr,
                   done_value.rdata,
                   done_value.corrected,
                   done_value.uncorrectable,
                   first,
                   last,
                   history[addr][last].value,
                   history[addr][last].corrected,
                   history[addr][last].uncorrectable
                   ));
    end
  endfunction

  // First cycle at which a stepped update may follow the last fence
  function automatic longint after_fence();
    longint at;
    at = cycle + 1;
    if (fence_end >= 0 && at < fence_end + 2) at = fence_end + 2;
    if (at < last_admit + MinSpacing) at = last_admit + MinSpacing;
    if (at - last_admit == PortClashSpacing) at++;
    return at;
  endfunction

  // -------------------------------------------------------------------------
  // Scenarios
  // -------------------------------------------------------------------------

  // Give a set of words fresh values with WRITE commands
  task automatic rewrite(int addr_a, int addr_b);
    wait_quiet();
    run_command(cycle + 1, STATE_OP_WRITE, addr_a, 1, random_init());
    if (addr_b != addr_a) run_command(cycle + 1, STATE_OP_WRITE, addr_b, 1, random_init());
  endtask

  // Updates of one word, two words alternating, in pairs or at random, at
  // one spacing, starting from a clean, correctable or poisoned first word
  task automatic hazard_burst(int spacing, int pattern, int flips);
    int     addr_a;
    int     addr_b;
    longint at;
    addr_a = random_addr();
    addr_b = ($urandom_range(1) == 0) ? (addr_a ^ 1) : random_addr();
    if (addr_b == addr_a) addr_b = addr_a ^ 1;
    rewrite(addr_a, addr_b);
    wait_quiet();
    if (flips != 0) inject(addr_a, flips);
    at = after_fence();
    for (int update = 0; update < BurstUpdates; update++) begin
      int addr;
      case (pattern)
        0: addr = addr_a;
        1: addr = (update % 2 == 0) ? addr_a : addr_b;
        2: addr = ((update / 2) % 2 == 0) ? addr_a : addr_b;
        default: addr = ($urandom_range(1) == 0) ? addr_a : addr_b;
      endcase
      plan_update(at, ADA_KIND_STEP, addr, random_g(1'b0));
      at += spacing;
    end
    wait_quiet();
    run_command(cycle + 1, STATE_OP_READ, addr_a, 1, '0);
    run_command(cycle + 1, STATE_OP_READ, addr_b, 1, '0);

    // Rewrite a poisoned word and step it again from the new value
    if (flips == 2) begin
      run_command(cycle + 1, STATE_OP_WRITE, addr_a, 1, random_init());
      at = after_fence();
      for (int update = 0; update < 4; update++) begin
        plan_update(at, ADA_KIND_STEP, addr_a, random_g(1'b0));
        at += spacing;
      end
      wait_quiet();
      run_command(cycle + 1, STATE_OP_READ, addr_a, 1, '0);
    end
  endtask

  task automatic hazard_sweep();
    for (int spacing = MinSpacing; spacing <= MaxSpacing; spacing++) begin
      if (spacing == PortClashSpacing) continue;
      $display("tb_ada_state: hazard bursts at spacing %0d, cycle %0d", spacing, cycle);
      for (int pattern = 0; pattern < 4; pattern++) begin
        for (int flips = 0; flips <= 2; flips++) begin
          hazard_burst(spacing, pattern, flips);
        end
      end
    end
  endtask

  // Fences: an update admitted in the command's cycle, the first update after
  // the fence, one to the last word walked, raw updates and reads beside it
  task automatic fence_cases();
    int     base;
    int     count;
    int     last_word;
    longint at;
    longint fence_at;
    $display("tb_ada_state: fence cases, cycle %0d", cycle);
    for (int trial = 0; trial < 24; trial++) begin
      count = (trial % 6 == 5) ? 0 : $urandom_range(1, 40);
      base = $urandom_range(StateRows - 41);
      last_word = base + ((count == 0) ? 0 : count - 1);
      wait_quiet();
      run_command(cycle + 1, STATE_OP_INIT, base, (count == 0) ? 1 : count, random_init());

      // Stepped updates of the region up to the command's own cycle, raw
      // updates during the fence
      at = cycle + 1;
      if (at < last_admit + MinSpacing) at = last_admit + MinSpacing;
      if (at - last_admit == PortClashSpacing) at++;
      for (int update = 0; update < 3; update++) begin
        plan_update(at, ADA_KIND_STEP, (update == 1) ? last_word : base, random_g(1'b0));
        at += (trial % 2 == 0) ? 4 : 5;
      end
      fence_at = at - ((trial % 2 == 0) ? 4 : 5);
      for (int update = 0; update < 5; update++) begin
        plan_update(fence_at + 4 + 4 * update, (update % 2 == 0) ? ADA_KIND_RAW : ADA_KIND_RANGE, 0,
                    '0);
      end
      wait_cycles(int'(fence_at - cycle - 1));
      if (trial % 3 == 0) begin
        run_command(fence_at, STATE_OP_WRITE, last_word, 1, random_init());
      end else begin
        run_command(fence_at, STATE_OP_INIT, base, count, random_init());
      end

      // The first stepped update the fence lets through, to the last word
      // and then the first
      at = after_fence();
      plan_update(at, ADA_KIND_STEP, last_word, random_g(1'b0));
      plan_update(at + 4, ADA_KIND_STEP, base, random_g(1'b0));
      plan_update(at + 8, ADA_KIND_STEP, last_word, random_g(1'b0));
      run_command(cycle + 1, STATE_OP_READ, last_word, 1, '0);
      wait_quiet();
      run_command(cycle + 1, STATE_OP_READ, base, 1, '0);
      run_command(cycle + 1, STATE_OP_READ, last_word, 1, '0);
    end
  endtask

  // Reads of a word while it is stepped at full rate
  task automatic reads_under_traffic();
    int     addr;
    longint at;
    $display("tb_ada_state: reads under traffic, cycle %0d", cycle);
    for (int trial = 0; trial < 20; trial++) begin
      addr = random_addr();
      rewrite(addr, addr);
      at = after_fence();
      for (int update = 0; update < 30; update++) begin
        plan_update(at, ADA_KIND_STEP, addr, random_g(1'b0));
        at += (trial % 3 == 0) ? 5 : 4;
      end
      wait_cycles($urandom_range(30, 60));
      for (int read = 0; read < 6; read++) begin
        run_command(cycle + 1 + $urandom_range(3), STATE_OP_READ, addr, 1, '0);
      end
      wait_quiet();
      run_command(cycle + 1, STATE_OP_READ, addr, 1, '0);
    end
  endtask

  // Random traffic over a few words, with flips, reads and fences
  task automatic random_traffic(int count);
    int     pool  [8];
    int     words;
    longint at;
    $display("tb_ada_state: %0d random updates, cycle %0d", count, cycle);
    wait_quiet();
    for (int word = 0; word < 8; word++) pool[word] = random_addr();
    run_command(cycle + 1, STATE_OP_INIT, 0, StateRows, random_init());
    at = after_fence();
    for (int update = 0; update < count; update++) begin
      int        choice;
      int        addr;
      ada_kind_e kind;
      choice = $urandom_range(999);
      addr   = pool[$urandom_range(7)];
      kind   = (choice < 80) ? ADA_KIND_RAW : (choice < 130) ? ADA_KIND_RANGE : ADA_KIND_STEP;
      plan_update(at, kind, addr, random_g(1'b1));
      if ($urandom_range(3) == 0) begin
        at += 4 * $urandom_range(1, 4);
      end else begin
        at += 4;
      end
      if (at - last_admit == PortClashSpacing) at++;

      // Now and then let time catch up and run a command or a flip
      if (update % 40 == 39) begin
        choice = $urandom_range(9);
        if (choice < 4) begin
          wait_cycles(int'(at - cycle - 1));
          run_command(cycle + 1, STATE_OP_READ, pool[$urandom_range(7)], 1, '0);
        end else if (choice < 6) begin
          wait_quiet();
          addr = pool[$urandom_range(7)];
          if (!model_poisoned[addr] && !model_correctable[addr]) inject(addr, $urandom_range(1, 2));
        end else if (choice < 8) begin
          wait_cycles(int'(at - cycle - 1));
          run_command(cycle + 1, STATE_OP_WRITE, pool[$urandom_range(7)], 1, random_init());
        end else begin
          wait_cycles(int'(at - cycle - 1));
          addr  = pool[$urandom_range(7)];
          words = 1 + $urandom_range(StateRows - 1 - addr);
          if (words > RandomInitMax) words = RandomInitMax;
          run_command(cycle + 1, STATE_OP_INIT, addr, words, random_init());
        end
        at = after_fence();
        if (at < cycle + 1) at = cycle + 1;
      end
      if (update % 1000 == 999) $display("tb_ada_state: %0d random updates planned", update + 1);
    end
    wait_quiet();
    foreach (pool[word]) run_command(cycle + 1, STATE_OP_READ, pool[word], 1, '0);
  endtask

  // Reset in mid-traffic, in a walk and in a read, with a command and an
  // update in the first cycle after it
  task automatic reset_in_traffic();
    int     addr;
    longint at;
    longint reset_at;
    $display("tb_ada_state: reset in mid-traffic, cycle %0d", cycle);
    for (int trial = 0; trial < 6; trial++) begin
      addr = random_addr();
      rewrite(addr, addr);
      at = after_fence();
      for (int update = 0; update < 20; update++) begin
        plan_update(at, (update % 5 == 4 || trial >= 4) ? ADA_KIND_RAW : ADA_KIND_STEP, addr,
                    random_g(1'b0));
        at += 4;
      end

      // Leave a command running into the reset
      if (trial >= 4) begin
        cmd_plan[cycle+1] = '{
            valid: 1'b1,
            op: (trial == 4) ? STATE_OP_INIT : STATE_OP_READ,
            addr: '0,
            count: state_count_t'(StateRows),
            data: random_init()
        };
        cmd_busy = 1'b1;
        done_seen = 1'b0;
      end
      reset_at = cycle + ((trial == 5) ? 3 : $urandom_range(10, 70));
      wait_cycles(int'(reset_at - cycle - 1));
      for (int hold = 0; hold < 3; hold++) reset_plan[reset_at+hold] = 1'b1;
      wait_cycles(3);
      resets++;

      // Drop everything planned and held, and forget the store
      admit_plan.delete();
      g_plan.delete();
      cmd_plan.delete();
      rate_exp.delete();
      err_exp.delete();
      corrected_exp.delete();
      model_m.delete();
      model_poisoned.delete();
      model_correctable.delete();
      last_step.delete();
      history.delete();
      last_admit  = -100;
      fence_start = -1;
      fence_end   = -1;
      cmd_busy    = 1'b0;

      // First cycle after reset: a raw update and an INIT of the word
      plan_update(reset_at + 3, ADA_KIND_RAW, 0, '0);
      run_command(reset_at + 3, STATE_OP_INIT, addr, 1, random_init());
      at = after_fence();
      for (int update = 0; update < 6; update++) begin
        plan_update(at, ADA_KIND_STEP, addr, random_g(1'b0));
        at += 4;
      end
      wait_quiet();
      run_command(cycle + 1, STATE_OP_READ, addr, 1, '0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Test
  // -------------------------------------------------------------------------

  initial begin
    admit = '0;
    g = '0;
    cmd = '0;
    for (int hold = 0; hold < 4; hold++) reset_plan[hold] = 1'b1;
    wait_cycles(6);

    $display("tb_ada_state: %0d state words, INIT of the whole store", StateRows);
    run_command(cycle + 1, STATE_OP_INIT, 0, StateRows, random_init());

    hazard_sweep();
    fence_cases();
    reads_under_traffic();
    random_traffic(RandomUpdates);
    reset_in_traffic();
    wait_quiet();
    wait_cycles(10);

    if (admit_plan.size() != 0 || rate_exp.size() != 0 || err_exp.size() != 0 ||
        corrected_exp.size() != 0) begin
      report_error("plans or expectations left over at the end");
    end
    $display(
        "tb_ada_state: %0d updates, %0d stepped, %0d forwarded, %0d poisoned, %0d corrected, %0d rate checks",
        updates, stepped, forwarded_updates, poisoned_updates, corrected_updates, rate_checks);
    $display("tb_ada_state: %0d reads, %0d INIT, %0d WRITE, %0d resets", reads, inits, writes,
             resets);
    for (int spacing = MinSpacing; spacing <= MaxSpacing; spacing++) begin
      $display("tb_ada_state: stepped updates of one word at spacing %0d: %0d", spacing,
               spacing_count[spacing]);
    end
    if (errors == 0) begin
      $display("tb_ada_state: PASS");
    end else begin
      $fatal(1, "tb_ada_state: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule

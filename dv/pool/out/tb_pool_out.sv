// Pooling output test

module tb_pool_out;
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);

  localparam int unsigned RandomBags = 6000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam int unsigned OutLatency = 2;
  localparam longint WatchdogCycles = 400000;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS,
    READY_SPARSE
  } ready_mode_e;

  typedef struct {
    data_t          data;
    logic           last;
    pool_out_user_t user;
  } out_expect_t;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  pool_result_t   result;
  logic           out_free;
  logic           out_tvalid;
  logic           out_tready;
  data_t          out_tdata;
  logic           out_tlast;
  pool_out_user_t out_tuser;
  logic           ctr_fwd_bag;
  logic           ctr_bwd_bag;
  logic           ctr_err_bag;

  bzt_pool_out dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .result_i     (result),
      .out_free_o   (out_free),
      .out_tvalid_o (out_tvalid),
      .out_tready_i (out_tready),
      .out_tdata_o  (out_tdata),
      .out_tlast_o  (out_tlast),
      .out_tuser_o  (out_tuser),
      .ctr_fwd_bag_o(ctr_fwd_bag),
      .ctr_bwd_bag_o(ctr_bwd_bag),
      .ctr_err_bag_o(ctr_err_bag)
  );

  always #5 clk = ~clk;

  // Model state
  out_expect_t  expected                  [$];
  pool_result_t bag_beats                 [$];
  longint       cycle = 0;
  int           credits = OutQueueBeats;
  bit           handshake_q = 1'b0;
  bit           last_fwd_q = 1'b0;
  bit           last_bwd_q = 1'b0;
  bit           last_err_q = 1'b0;
  bit           stalled_q = 1'b0;
  out_expect_t  held_q;
  ready_mode_e  ready_mode = READY_ALWAYS;
  int           burst_left = 0;
  bit           burst_ready = 1'b1;
  int           gap_chance = 30;
  bag_id_t      next_bag_id = '0;

  // Counters
  int           errors = 0;
  int           bags_sent = 0;
  int           beats_out = 0;
  int           fwd_bags = 0;
  int           bwd_bags = 0;
  int           err_bags = 0;
  int           bf16_beats = 0;
  int           full_cycles = 0;
  int           credit_waits = 0;
  int           resets = 0;
  int           latency_checks = 0;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_out: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------

  // One accumulator value, weighted towards BF16 ties and the range ends
  function automatic fp32_t draw_lane();
    fp32_t value;
    value = $urandom();
    case ($urandom_range(
        11
    ))
      0: value[15:0] = 16'h8000;
      1: value[15:0] = $urandom_range(1) ? 16'h7FFF : 16'h8001;
      2: value[30:16] = $urandom_range(1) ? 15'h7F7F : 15'h7F80;
      3: value[30:23] = 8'h00;
      4: value[30:0] = 31'h7FC0_0000;
      5: value[30:0] = '0;
      6: value[30:0] = 31'h7F80_0000;
      default: ;
    endcase
    return value;
  endfunction

  function automatic status_e draw_status();
    case ($urandom_range(
        9
    ))
      0: return ST_POISON;
      1: return ST_DECERR;
      default: return ST_OKAY;
    endcase
  endfunction

  function automatic out_expect_t model_beat(pool_result_t beat);
    out_expect_t want;
    want.last = (beat.direction == DIR_BACKWARD) || (beat.beat == beat_t'(BeatsPerRow - 1));
    want.user = '{bag_id: beat.bag_id, direction: beat.direction, status: beat.status};
    want.data = '0;
    if (beat.direction == DIR_FORWARD) begin
      for (int lane = 0; lane < PoolLanes; lane++) begin
        if (beat.format == FMT_BF16) begin
          want.data[lane*Bf16W+:Bf16W] = 16'(bzt_pool_ref_bf16_round_exact(beat.lanes[lane]));
        end else if (lane < Fp32PerBeat) begin
          want.data[lane*Fp32W+:Fp32W] = beat.lanes[lane];
        end
      end
    end
    return want;
  endfunction

  // Queue the result beats of one bag, as mac gives them
  task automatic plan_bag(direction_e direction);
    pool_result_t beat;
    format_e      format;
    status_e      status;
    format = format_e'($urandom_range(1));
    status = draw_status();
    for (int index = 0; index < ((direction == DIR_FORWARD) ? BeatsPerRow : 1); index++) begin
      beat           = '0;
      beat.valid     = 1'b1;
      beat.beat      = beat_t'(index);
      beat.format    = format;
      beat.direction = direction;
      beat.bag_id    = next_bag_id;
      beat.status    = status;
      if (direction == DIR_FORWARD) begin
        for (int lane = 0; lane < PoolLanes; lane++) beat.lanes[lane] = draw_lane();
      end
      bag_beats.push_back(beat);
    end
    next_bag_id++;
  endtask

  function automatic pool_result_t idle_result();
    pool_result_t beat;
    beat       = '0;
    beat.beat  = beat_t'($urandom());
    beat.lanes = {16{$urandom()}};
    return beat;
  endfunction

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  function automatic bit draw_ready();
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return $urandom_range(99) < 70;
      READY_SPARSE: return $urandom_range(99) < 15;
      default: begin
        if (burst_left == 0) begin
          burst_ready = !burst_ready;
          burst_left  = burst_ready ? $urandom_range(1, 40) : $urandom_range(1, 120);
        end
        burst_left--;
        return burst_ready;
      end
    endcase
  endfunction

  // Run one cycle from its falling edge: check the port, drive the inputs
  task automatic step(input bit start_bags);
    out_expect_t want;
    out_expect_t seen;
    bit          handshake;
    int          need;

    // Credit and counter pulses of the beat taken in the cycle before
    if (out_free !== handshake_q)
      report_error($sformatf("out_free %b expected %b", out_free, handshake_q));
    if (ctr_fwd_bag !== last_fwd_q || ctr_bwd_bag !== last_bwd_q || ctr_err_bag !== last_err_q)
    begin
      report_error($sformatf(
                   "bag counters %b%b%b expected %b%b%b",
                   ctr_fwd_bag,
                   ctr_bwd_bag,
                   ctr_err_bag,
                   last_fwd_q,
                   last_bwd_q,
                   last_err_q
                   ));
    end
    if (out_free === 1'b1) credits++;
    if (credits > int'(OutQueueBeats)) report_error("more credits back than spent");

    // The presented beat stays while it waits
    seen = '{data: out_tdata, last: out_tlast, user: out_tuser};
    if (stalled_q && (out_tvalid !== 1'b1 || seen !== held_q)) begin
      report_error("output changed while stalled");
    end

    out_tready = draw_ready();
    handshake  = (out_tvalid === 1'b1) && out_tready;
    if (handshake) begin
      if (expected.size() == 0) begin
        report_error("beat with nothing expected");
      end else begin
        want = expected.pop_front();
        if (seen !== want) begin
          report_error($sformatf(
                       "beat of bag %h: last %b user %h data %h, expected last %b user %h data %h",
                       want.user.bag_id,
                       seen.last,
                       seen.user,
                       seen.data,
                       want.last,
                       want.user,
                       want.data
                       ));
        end
      end
      beats_out++;
    end else if (out_tvalid !== 1'b0 && out_tvalid !== 1'b1) begin
      report_error("output valid unknown");
    end
    handshake_q = handshake;
    last_fwd_q  = handshake && seen.last && (seen.user.direction == DIR_FORWARD);
    last_bwd_q  = handshake && seen.last && (seen.user.direction == DIR_BACKWARD);
    last_err_q  = handshake && seen.last && (seen.user.status != ST_OKAY);
    if (last_fwd_q) fwd_bags++;
    if (last_bwd_q) bwd_bags++;
    if (last_err_q) err_bags++;
    stalled_q = (out_tvalid === 1'b1) && !out_tready;
    held_q    = seen;

    // Give the next result beat, spending a bag's credits at its first beat
    if (bag_beats.size() == 0 && start_bags && $urandom_range(99) >= gap_chance) begin
      plan_bag(($urandom_range(2) == 0) ? DIR_BACKWARD : DIR_FORWARD);
    end
    result = idle_result();
    if (bag_beats.size() > 0) begin
      need = (bag_beats[0].direction == DIR_FORWARD) ? BeatsPerRow : 1;
      if (bag_beats[0].beat != '0) begin
        result = bag_beats.pop_front();
      end else if (credits >= need) begin
        credits -= need;
        result = bag_beats.pop_front();
        bags_sent++;
      end else begin
        credit_waits++;
      end
    end
    if (result.valid) begin
      expected.push_back(model_beat(result));
      if (result.format == FMT_BF16) bf16_beats++;
    end
    if (credits == 0 && !out_tready) full_cycles++;

    @(negedge clk);
    cycle++;
  endtask

  task automatic run_bags(int count, ready_mode_e mode, int gap);
    int target;
    ready_mode = mode;
    gap_chance = gap;
    target = bags_sent + count;
    while (bags_sent < target || bag_beats.size() > 0) step(bags_sent < target);
  endtask

  task automatic drain_all();
    int waited;
    ready_mode = READY_ALWAYS;
    waited = 0;
    while ((expected.size() > 0 || bag_beats.size() > 0 || credits != int'(OutQueueBeats)) &&
           waited < 1000) begin
      step(1'b0);
      waited++;
    end
    if (expected.size() != 0 || credits != int'(OutQueueBeats)) begin
      report_error($sformatf("%0d beats left, %0d credits back", expected.size(), credits));
    end
  endtask

  // Send one bag into an empty queue and check the cycles to the port
  task automatic check_latency(direction_e direction);
    longint sent_at;
    drain_all();
    ready_mode = READY_ALWAYS;
    plan_bag(direction);
    sent_at = cycle;
    step(1'b0);
    while (out_tvalid !== 1'b1 && cycle < sent_at + 10) step(1'b0);
    if (cycle - sent_at != OutLatency) begin
      report_error($sformatf(
                   "first beat after %0d cycles, expected %0d", cycle - sent_at, OutLatency));
    end
    latency_checks++;
    drain_all();
  endtask

  // Assert reset in the middle of a cycle with beats queued
  task automatic reset_mid_traffic(int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    expected.delete();
    bag_beats.delete();
    credits     = OutQueueBeats;
    handshake_q = 1'b0;
    last_fwd_q  = 1'b0;
    last_bwd_q  = 1'b0;
    last_err_q  = 1'b0;
    stalled_q   = 1'b0;
    result      = idle_result();
    for (int count = 0; count <= cycles; count++) begin
      if (out_tvalid !== 1'b0 || out_free !== 1'b0 || ctr_fwd_bag !== 1'b0 ||
          ctr_bwd_bag !== 1'b0 || ctr_err_bag !== 1'b0) begin
        report_error("outputs active in reset");
      end
      if (count < cycles) begin
        @(negedge clk);
        cycle++;
      end
    end
    rst_n = 1'b1;
    resets++;
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    result     = '0;
    out_tready = 1'b0;

    // Leave reset with a result in the first cycle
    repeat (3) @(negedge clk);
    cycle = 3;
    rst_n = 1'b1;
    $display("tb_pool_out: first-cycle result and output latency");
    plan_bag(DIR_FORWARD);
    drain_all();
    check_latency(DIR_FORWARD);
    check_latency(DIR_BACKWARD);

    // One-entry bags back to back with the port always ready
    $display("tb_pool_out: back-to-back bags, port always ready");
    run_bags(400, READY_ALWAYS, 0);
    drain_all();

    // Backpressure of every kind, with the queue filled to its credits
    $display("tb_pool_out: %0d bags under backpressure", RandomBags);
    for (int round = 0; round < 4; round++) begin
      run_bags(RandomBags / 8, READY_RANDOM, 10);
      run_bags(RandomBags / 16, READY_BURSTS, 0);
      run_bags(RandomBags / 32, READY_SPARSE, 40);
      run_bags(RandomBags / 32, READY_ALWAYS, 50);
      $display("tb_pool_out: %0d bags sent, %0d beats out, %0d cycles full", bags_sent, beats_out,
               full_cycles);
      if (round == 1) begin
        ready_mode = READY_SPARSE;
        repeat (30) step(1'b1);
        reset_mid_traffic($urandom_range(1, 4));
      end
    end
    drain_all();

    // Fill the queue, then reset
    ready_mode = READY_SPARSE;
    repeat (200) step(1'b1);
    reset_mid_traffic(2);
    plan_bag(DIR_FORWARD);
    drain_all();

    $display("tb_pool_out: %0d bags, %0d beats (%0d BF16), %0d forward, %0d backward, %0d error",
             bags_sent, beats_out, bf16_beats, fwd_bags, bwd_bags, err_bags);
    $display("tb_pool_out: %0d cycles with every credit spent, %0d credit waits, %0d resets",
             full_cycles, credit_waits, resets);
    if (bags_sent < RandomBags || full_cycles < 1000 || credit_waits < 1000 || resets < 2 ||
        latency_checks < 2 || err_bags < 100 || bwd_bags < 100) begin
      report_error("too little traffic of some kind");
    end
    if (errors == 0) $display("tb_pool_out: PASS");
    else $fatal(1, "tb_pool_out: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

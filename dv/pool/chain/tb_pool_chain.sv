// Pooling ring, accumulate and output test

`ifdef BZT_LAYOUT
`define BZT_POOL_CHAIN_SLOTS 32
`else
`define BZT_POOL_CHAIN_SLOTS 128
`endif

module tb_pool_chain #(
    parameter int unsigned NumSlots = `BZT_POOL_CHAIN_SLOTS
);
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_double(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );

  localparam int unsigned RandomBags = 3000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam int unsigned LatencyLimit = 16;
  localparam longint WatchdogCycles = 2000000;
  localparam tenant_t OwnTenant = tenant_t'(3);

  typedef enum int {
    BAD_NONE,
    BAD_TAG,
    BAD_OPCODE,
    BAD_SHORT,
    BAD_LONG
  } bad_e;

  // One response beat to send, with the error it should raise
  typedef struct {
    data_t         data;
    tenant_t       tid;
    logic          last;
    rsp_user_t     user;
    pool_err_evt_t error;
    bit            free_tag;
    bit            no_gap;
  } rsp_beat_t;

  typedef struct {
    pool_cmd_t entry;
    data_t     row[BeatsPerRow];
    status_e   rsp_status;
  } plan_entry_t;

  typedef struct {
    data_t          data;
    logic           last;
    pool_out_user_t user;
  } out_expect_t;

  typedef struct {
    longint    ready_at;
    rsp_beat_t beats[$];
  } rsp_job_t;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           rsp_tvalid;
  logic           rsp_tready;
  data_t          rsp_tdata;
  tenant_t        rsp_tid;
  logic           rsp_tlast;
  rsp_user_t      rsp_tuser;
  pool_alloc_t    alloc;
  logic           slot_free;
  pool_err_evt_t  rsp_err;
  pool_err_evt_t  row_err;
  pool_drain_t    drain;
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

  bzt_pool_rob #(
      .NumSlots(NumSlots)
  ) u_rob (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rsp_tvalid_i(rsp_tvalid),
      .rsp_tready_o(rsp_tready),
      .rsp_tdata_i (rsp_tdata),
      .rsp_tid_i   (rsp_tid),
      .rsp_tlast_i (rsp_tlast),
      .rsp_tuser_i (rsp_tuser),
      .alloc_i     (alloc),
      .slot_free_o (slot_free),
      .tenant_i    (OwnTenant),
      .rsp_err_o   (rsp_err),
      .row_err_o   (row_err),
      .drain_o     (drain),
      .out_free_i  (out_free)
  );

  bzt_pool_mac u_mac (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .drain_i (drain),
      .result_o(result)
  );

  bzt_pool_out u_out (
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
  plan_entry_t   pending             [       $];
  plan_entry_t   slot_plan           [NumSlots];
  bit            slot_open           [NumSlots];
  rsp_job_t      jobs                [       $];
  rsp_beat_t     sending             [       $];
  out_expect_t   expected            [       $];
  pool_err_evt_t rsp_err_want        [       $];
  pool_err_evt_t row_err_want        [       $];
  longint        cycle = 0;
  int            free_tag = -1;
  int            tail = 0;
  int            held = 0;
  bag_id_t       next_bag_id = '0;
  int            max_latency = 40;
  int            bad_chance = 0;
  int            ready_chance = 100;
  int            gap_chance = 20;
  int            bag_max = 8;
  bit            in_order = 1'b0;
  int            issue_chance = 90;

  // Counters
  int            errors = 0;
  int            bags_planned = 0;
  int            bags_out = 0;
  int            beats_out = 0;
  int            entries_taken = 0;
  int            bad_sent = 0;
  int            duplicates = 0;
  int            foreign_beats = 0;
  int            resets = 0;
  int            fwd_count = 0;
  int            bwd_count = 0;
  int            err_count = 0;
  int            fwd_want = 0;
  int            bwd_want = 0;
  int            err_want = 0;
  longint        last_rsp_cycle = 0;
  longint        first_out_cycle = 0;
  longint        last_out_cycle = 0;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_chain: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Bags and their expected output
  // -------------------------------------------------------------------------

  function automatic fp32_t draw_value(format_e format);
    fp32_t value;
    value = {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom())};
    case ($urandom_range(
        40
    ))
      0: value[30:0] = '0;
      1: value[30:0] = 31'h7F80_0000;
      2: value[30:0] = 31'h7FC0_0000;
      3: value[30:23] = 8'h00;
      4: value[30:23] = 8'hFE;
      default: ;
    endcase
    if (format == FMT_BF16) value[15:0] = '0;
    return value;
  endfunction

  function automatic data_t draw_row_beat(format_e format);
    data_t beat;
    fp32_t value;
    for (int element = 0; element < Bf16PerBeat; element++) begin
      value = draw_value(format);
      if (format == FMT_BF16) beat[element*Bf16W+:Bf16W] = value[31:16];
      else if (element < Fp32PerBeat) beat[element*Fp32W+:Fp32W] = value;
    end
    return beat;
  endfunction

  function automatic status_e draw_status(int poison_chance, int decerr_chance);
    int draw;
    draw = $urandom_range(999);
    if (draw < decerr_chance) return ($urandom_range(3) == 0) ? status_e'(2'd3) : ST_DECERR;
    if (draw < decerr_chance + poison_chance) return ST_POISON;
    return ST_OKAY;
  endfunction

  function automatic status_e worst(status_e left, status_e right);
    status_e left_mapped;
    status_e right_mapped;
    left_mapped  = (left > ST_DECERR) ? ST_DECERR : left;
    right_mapped = (right > ST_DECERR) ? ST_DECERR : right;
    return (left_mapped > right_mapped) ? left_mapped : right_mapped;
  endfunction

  // Work out a bag's output from the arithmetic of the specification
  task automatic expect_bag(plan_entry_t bag[$]);
    out_expect_t want;
    status_e     status;
    fp32_t       acc       [BeatsPerRow][PoolLanes];
    fp32_t       element;
    int          per_beat;
    format_e     format;
    direction_e  direction;
    format    = bag[0].entry.format;
    direction = bag[0].entry.direction;
    per_beat  = (format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat;
    status    = ST_OKAY;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      for (int lane = 0; lane < PoolLanes; lane++) acc[beat][lane] = Fp32PosZero;
    end
    foreach (bag[index]) begin
      status = worst(status, bag[index].entry.status);
      if (bag[index].entry.kind != KIND_NONE) status = worst(status, bag[index].rsp_status);
      if (bag[index].entry.kind != KIND_LOOKUP) continue;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        for (int lane = 0; lane < per_beat; lane++) begin
          element = (format == FMT_BF16) ? {bag[index].row[beat][lane*Bf16W+:Bf16W], 16'h0} :
              bag[index].row[beat][lane*Fp32W+:Fp32W];
          acc[beat][lane] = bzt_ref_fp32_add(
              acc[beat][lane], bzt_pool_ref_fp32_mul_double(element, bag[index].entry.weight));
        end
      end
    end
    want.user = '{bag_id: bag[0].entry.bag_id, direction: direction, status: status};
    for (int beat = 0; beat < ((direction == DIR_FORWARD) ? BeatsPerRow : 1); beat++) begin
      want.data = '0;
      want.last = (direction == DIR_BACKWARD) || (beat == BeatsPerRow - 1);
      if (direction == DIR_FORWARD) begin
        for (int lane = 0; lane < per_beat; lane++) begin
          if (format == FMT_BF16) begin
            want.data[lane*Bf16W+:Bf16W] = 16'(bzt_pool_ref_bf16_round_exact(acc[beat][lane]));
          end else begin
            want.data[lane*Fp32W+:Fp32W] = acc[beat][lane];
          end
        end
      end
      expected.push_back(want);
    end
    if (direction == DIR_FORWARD) fwd_want++;
    else bwd_want++;
    if (status != ST_OKAY) err_want++;
  endtask

  // Plan one bag of entries for issue, and its output
  task automatic plan_bag(int entries, direction_e direction, format_e format, bit plain = 1'b0);
    plan_entry_t bag  [$];
    plan_entry_t item;
    for (int index = 0; index < entries; index++) begin
      item.entry = '0;
      item.entry.table_id = table_t'($urandom());
      item.entry.row = row_t'($urandom());
      item.entry.weight = draw_value(FMT_FP32);
      item.entry.format = format;
      item.entry.direction = direction;
      item.entry.first = (index == 0);
      item.entry.last = (index == entries - 1);
      item.entry.bag_id = next_bag_id;
      item.entry.status = ST_OKAY;
      item.rsp_status = ST_OKAY;
      case (plain ? 19 : $urandom_range(
          19
      ))
        0: item.entry.kind = KIND_NONE;
        1: begin
          item.entry.kind   = KIND_NONE;
          item.entry.status = ST_DECERR;
        end
        default: begin
          item.entry.kind = (direction == DIR_FORWARD) ? KIND_LOOKUP : KIND_UPDATE;
          item.rsp_status = plain ? ST_OKAY : draw_status(20, 10);
        end
      endcase
      for (int beat = 0; beat < BeatsPerRow; beat++) item.row[beat] = draw_row_beat(format);
      bag.push_back(item);
    end
    expect_bag(bag);
    foreach (bag[index]) pending.push_back(bag[index]);
    next_bag_id++;
    bags_planned++;
  endtask

  task automatic plan_random_bag();
    int entries;
    entries = ($urandom_range(9) == 0) ? $urandom_range(1, 3 * bag_max) :
        $urandom_range(1, bag_max);
    plan_bag(entries, ($urandom_range(3) == 0) ? DIR_BACKWARD : DIR_FORWARD,
             format_e'($urandom_range(1)));
  endtask

  // -------------------------------------------------------------------------
  // Row server
  // -------------------------------------------------------------------------

  function automatic rsp_beat_t make_beat(int slot, opcode_e opcode, logic last, data_t data,
                                          status_e status);
    rsp_beat_t beat;
    beat.data = data;
    beat.tid = OwnTenant;
    beat.last = last;
    beat.user = '{
        tag: tag_t'(slot),
        opcode: opcode,
        status: last ? status : status_e'($urandom())
    };
    beat.error = '0;
    beat.free_tag = 1'b0;
    beat.no_gap = 1'b0;
    return beat;
  endfunction

  function automatic pool_err_evt_t rsp_error(pool_err_e code, int slot);
    pool_err_evt_t error;
    error       = '0;
    error.valid = 1'b1;
    error.code  = code;
    error.tag   = slot_id_t'(slot);
    return error;
  endfunction

  // A wrong response ahead of the right one, dropped by rob and logged
  function automatic void add_bad_response(ref rsp_job_t job, input int slot, input bit update);
    rsp_beat_t beat;
    bad_e      bad;
    bad = bad_e'($urandom_range(BAD_TAG, BAD_LONG));
    case (bad)
      BAD_TAG: begin
        // The tag is chosen when the beat is sent, ahead of the ring's tail
        beat = make_beat(0, OP_LOOKUP, 1'b0, '0, ST_OKAY);
        beat.error = rsp_error(POOL_ERR_RSP_TAG, 0);
        beat.free_tag = 1'b1;
        job.beats.push_back(beat);
        for (int index = 1; index < BeatsPerRow; index++) begin
          beat = make_beat(0, OP_LOOKUP, index == BeatsPerRow - 1, '0, ST_OKAY);
          beat.free_tag = 1'b1;
          job.beats.push_back(beat);
        end
      end
      BAD_OPCODE: begin
        beat = make_beat(slot, update ? OP_LOOKUP : OP_UPDATE, 1'b1, '0, ST_OKAY);
        beat.error = rsp_error(POOL_ERR_RSP_OPCODE, slot);
        job.beats.push_back(beat);
      end
      BAD_SHORT: begin
        if (update) return;
        for (int index = 0; index < $urandom_range(1, 3); index++) begin
          job.beats.push_back(make_beat(slot, OP_LOOKUP, 1'b0, draw_row_beat(FMT_FP32), ST_OKAY));
        end
        job.beats[$].last  = 1'b1;
        job.beats[$].error = rsp_error(POOL_ERR_RSP_LENGTH, slot);
      end
      default: begin
        if (update) begin
          beat = make_beat(slot, OP_UPDATE, 1'b0, '0, ST_OKAY);
          beat.error = rsp_error(POOL_ERR_RSP_LENGTH, slot);
          job.beats.push_back(beat);
        end else begin
          for (int index = 0; index < BeatsPerRow; index++) begin
            job.beats.push_back(make_beat(slot, OP_LOOKUP, 1'b0, draw_row_beat(FMT_FP32), ST_OKAY));
          end
          job.beats[$].error = rsp_error(POOL_ERR_RSP_LENGTH, slot);
        end
        job.beats.push_back(make_beat(slot, OP_LOOKUP, 1'b1, '0, ST_OKAY));
      end
    endcase
    bad_sent++;
  endfunction

  // Queue the response of a slot just allocated
  function automatic void plan_response(int slot);
    rsp_job_t    job;
    plan_entry_t item;
    bit          update;
    item = slot_plan[slot];
    update = (item.entry.kind == KIND_UPDATE);
    job.ready_at = cycle + 1 + $urandom_range(max_latency);
    if ($urandom_range(99) < bad_chance) add_bad_response(job, slot, update);
    if (update) begin
      job.beats.push_back(make_beat(slot, OP_UPDATE, 1'b1, '0, item.rsp_status));
    end else begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        job.beats.push_back(
            make_beat(slot, OP_LOOKUP, beat == BeatsPerRow - 1, item.row[beat], item.rsp_status));
      end
      // A second response straight after the first, before the slot can drain
      if ($urandom_range(99) < bad_chance / 2) begin
        rsp_beat_t again;
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          again =
              make_beat(slot, OP_LOOKUP, beat == BeatsPerRow - 1, draw_row_beat(FMT_FP32), ST_OKAY);
          if (beat == 0) begin
            again.error  = rsp_error(POOL_ERR_RSP_TAG, slot);
            again.no_gap = 1'b1;
          end
          job.beats.push_back(again);
        end
        bad_sent++;
        duplicates++;
      end
    end
    jobs.push_back(job);
  endfunction

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  // Run one cycle from its falling edge
  task automatic step();
    out_expect_t want;
    out_expect_t seen;
    rsp_beat_t   beat;
    int          pick;
    int          slot;

    // Ring: a slot drained frees room for issue
    if (slot_free === 1'b1) held--;
    if (fwd_count < 0) report_error("counter model broken");
    if (ctr_fwd_bag === 1'b1) fwd_count++;
    if (ctr_bwd_bag === 1'b1) bwd_count++;
    if (ctr_err_bag === 1'b1) err_count++;

    // Error events in order
    if (rsp_err.valid === 1'b1) begin
      if (rsp_err_want.size() == 0) begin
        report_error($sformatf("unexpected response error %0d tag %0d", rsp_err.code, rsp_err.tag));
      end else if (rsp_err !== rsp_err_want[0]) begin
        report_error($sformatf(
                     "response error %0d tag %0d, expected %0d tag %0d",
                     rsp_err.code,
                     rsp_err.tag,
                     rsp_err_want[0].code,
                     rsp_err_want[0].tag
                     ));
        void'(rsp_err_want.pop_front());
      end else begin
        void'(rsp_err_want.pop_front());
      end
    end
    if (row_err.valid === 1'b1) begin
      if (row_err_want.size() == 0) begin
        report_error($sformatf("unexpected row error %0d tag %0d", row_err.code, row_err.tag));
      end else begin
        if (row_err !== row_err_want[0]) begin
          report_error($sformatf("row error %p, expected %p", row_err, row_err_want[0]));
        end
        void'(row_err_want.pop_front());
      end
    end

    // Output port with random backpressure
    out_tready = ($urandom_range(99) < ready_chance);
    if (out_tvalid === 1'b1 && out_tready) begin
      seen = '{data: out_tdata, last: out_tlast, user: out_tuser};
      if (first_out_cycle == 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      if (expected.size() == 0) begin
        report_error("output beat with nothing expected");
      end else begin
        want = expected.pop_front();
        if (seen !== want) begin
          report_error($sformatf(
                       "bag %h beat: last %b user %h data %h, expected last %b user %h data %h",
                       want.user.bag_id,
                       seen.last,
                       seen.user,
                       seen.data,
                       want.last,
                       want.user,
                       want.data
                       ));
        end
        if (want.last) bags_out++;
      end
      beats_out++;
    end

    // Issue: at most one allocation a cycle
    alloc = '0;
    if (pending.size() > 0 && held < int'(NumSlots) && $urandom_range(99) < issue_chance) begin
      slot = tail;
      slot_plan[slot] = pending.pop_front();
      alloc.valid = 1'b1;
      alloc.slot = slot_id_t'(slot);
      alloc.entry = slot_plan[slot].entry;
      tail = (tail + 1) % NumSlots;
      held++;
      entries_taken++;
      if (alloc.entry.kind != KIND_NONE) begin
        plan_response(slot);
        if (worst(ST_OKAY, slot_plan[slot].rsp_status) != ST_OKAY) begin
          pool_err_evt_t error;
          error = '0;
          error.valid = 1'b1;
          error.code = (worst(ST_OKAY, slot_plan[slot].rsp_status) == ST_POISON) ?
              POOL_ERR_ROW_POISON : POOL_ERR_ROW_DECERR;
          error.tag = slot_id_t'(slot);
          error.table_id = alloc.entry.table_id;
          error.row = alloc.entry.row;
          error.bag_id = alloc.entry.bag_id;
          row_err_want.push_back(error);
        end
      end
    end

    // Row server: one beat a cycle, jobs in any order once due, beats of
    // other tenants in between
    rsp_tvalid = 1'b0;
    rsp_tdata  = {16{$urandom()}};
    rsp_tid    = tenant_t'($urandom());
    rsp_tlast  = 1'($urandom());
    rsp_tuser  = rsp_user_t'($urandom());
    if (sending.size() == 0 && jobs.size() > 0) begin
      pick = in_order ? 0 : $urandom_range(jobs.size() - 1);
      if (jobs[pick].ready_at <= cycle) begin
        sending = jobs[pick].beats;
        jobs.delete(pick);
      end
    end
    // Offer no foreign beat in the first cycle after reset, in which rob is
    // not ready
    if (rsp_tready === 1'b1 && (sending.size() == 0 || !sending[0].no_gap) &&
        $urandom_range(99) < 3) begin
      rsp_tvalid = 1'b1;
      if (rsp_tid == OwnTenant) rsp_tid = OwnTenant + 1'b1;
      foreign_beats++;
    end else if (sending.size() > 0 && (sending[0].no_gap || $urandom_range(
            99
        ) >= gap_chance)) begin
      beat = sending.pop_front();
      if (beat.free_tag) begin
        if (beat.error.valid) free_tag = (held + 12 < int'(NumSlots)) ? (tail + 10) % NumSlots : -1;
        if (free_tag < 0) begin
          beat.tid   = OwnTenant + 1'b1;
          beat.error = '0;
        end else begin
          beat.user.tag = tag_t'(free_tag);
          if (beat.error.valid) beat.error.tag = slot_id_t'(free_tag);
        end
      end
      rsp_tvalid = 1'b1;
      rsp_tdata  = beat.data;
      rsp_tid    = beat.tid;
      rsp_tlast  = beat.last;
      rsp_tuser  = beat.user;
      if (beat.error.valid) rsp_err_want.push_back(beat.error);
      last_rsp_cycle = cycle;
    end
    if (rsp_tvalid && rsp_tready !== 1'b1) report_error("response not ready");

    @(negedge clk);
    cycle++;
  endtask

  task automatic run_until_empty(int limit);
    int waited;
    waited = 0;
    while ((pending.size() > 0 || jobs.size() > 0 || sending.size() > 0 || expected.size() > 0 ||
            held > 0) && waited < limit) begin
      step();
      waited++;
    end
    repeat (4) step();
    if (expected.size() != 0 || held != 0 || rsp_err_want.size() != 0 ||
        row_err_want.size() != 0) begin
      report_error($sformatf(
                   "left over: %0d output beats, %0d slots, %0d response and %0d row errors",
                   expected.size(),
                   held,
                   rsp_err_want.size(),
                   row_err_want.size()
                   ));
    end
  endtask

  // Measure from the last response beat of a lone bag to its first output
  task automatic check_latency(format_e format);
    int saved_latency;
    int saved_gap;
    saved_latency = max_latency;
    saved_gap = gap_chance;
    max_latency = 30;
    gap_chance = 0;
    ready_chance = 100;
    run_until_empty(5000);
    first_out_cycle = 0;
    plan_bag(1, DIR_FORWARD, format, 1'b1);
    run_until_empty(5000);
    $display("tb_pool_chain: output latency %0d cycles, %s", first_out_cycle - last_rsp_cycle,
             format.name());
    if (first_out_cycle - last_rsp_cycle > LatencyLimit) begin
      report_error($sformatf(
                   "output latency %0d above %0d", first_out_cycle - last_rsp_cycle, LatencyLimit));
    end
    max_latency = saved_latency;
    gap_chance  = saved_gap;
  endtask

  // Reset everything in the middle of traffic
  task automatic reset_mid_traffic(int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    pending.delete();
    jobs.delete();
    sending.delete();
    expected.delete();
    rsp_err_want.delete();
    row_err_want.delete();
    tail    = 0;
    held    = 0;
    alloc   = '0;
    rsp_tvalid = 1'b0;
    for (int count = 0; count < cycles; count++) begin
      if (rsp_tready !== 1'b0 || drain.valid !== 1'b0 || out_tvalid !== 1'b0 ||
          slot_free !== 1'b0) begin
        report_error("outputs active in reset");
      end
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    fwd_count = 0;
    bwd_count = 0;
    err_count = 0;
    fwd_want = 0;
    bwd_want = 0;
    err_want = 0;
    resets++;
  endtask

  task automatic check_counters();
    if (fwd_count != fwd_want || bwd_count != bwd_want || err_count != err_want) begin
      report_error($sformatf(
                   "bag counters %0d %0d %0d, expected %0d %0d %0d",
                   fwd_count,
                   bwd_count,
                   err_count,
                   fwd_want,
                   bwd_want,
                   err_want
                   ));
    end
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    longint start_cycle;
    int     start_beats;

    alloc      = '0;
    rsp_tvalid = 1'b0;
    rsp_tdata  = '0;
    rsp_tid    = '0;
    rsp_tlast  = 1'b0;
    rsp_tuser  = '0;
    out_tready = 1'b1;

    $display("tb_pool_chain: %0d slots", NumSlots);

    // Allocate in the first cycle after reset
    repeat (3) @(negedge clk);
    cycle = 3;
    rst_n = 1'b1;
    plan_bag(1, DIR_FORWARD, FMT_FP32);
    run_until_empty(2000);

    check_latency(FMT_FP32);
    check_latency(FMT_BF16);

    // One-entry bags at the drain rate
    $display("tb_pool_chain: one-entry forward bags, quick server, port always ready");
    max_latency = 4;
    gap_chance  = 0;
    in_order    = 1'b1;
    for (int count = 0; count < 200; count++) begin
      plan_bag(1, (count % 2 == 0) ? DIR_FORWARD : DIR_BACKWARD, format_e'(count % 3 == 0), 1'b1);
    end
    first_out_cycle = 0;
    run_until_empty(5000);
    $display("tb_pool_chain: 200 one-entry bags (100 forward) left in %0d cycles from the first",
             last_out_cycle + 1 - first_out_cycle);
    if (last_out_cycle + 1 - first_out_cycle > 200 * 4) begin
      report_error("one-entry bags slower than one in four cycles");
    end
    in_order = 1'b0;
    run_until_empty(5000);
    check_counters();

    // Random bags with slow and quick servers, wrong responses and backpressure
    $display("tb_pool_chain: %0d random bags", RandomBags);
    max_latency  = 200;
    gap_chance   = 10;
    ready_chance = 80;
    bad_chance   = 0;
    for (int round = 0; round < 7; round++) begin
      case (round)
        1: begin
          bad_chance  = 10;
          max_latency = 20;
        end
        2: begin
          ready_chance = 30;
          bag_max = 20;
        end
        3: begin
          max_latency = 400;
          ready_chance = 95;
          bag_max = 40;
        end
        4: begin
          bad_chance = 5;
          max_latency = 60;
          bag_max = 4;
        end
        5: begin
          max_latency = 10;
          ready_chance = 10;
          bag_max = 2;
        end
        6: begin
          // Sparse entries, so that the ring often runs empty
          max_latency = 3;
          ready_chance = 100;
          bag_max = 3;
          issue_chance = 8;
        end
        default: ;
      endcase
      for (int count = 0; count < RandomBags / 7; count++) begin
        plan_random_bag();
        while (pending.size() > 40) step();
      end
      if (round == 2) begin
        repeat (300) step();
        reset_mid_traffic($urandom_range(1, 4));
        plan_bag(2, DIR_FORWARD, FMT_BF16);
      end else begin
        run_until_empty(200000);
        check_counters();
      end
      $display("tb_pool_chain: round %0d, %0d bags out, %0d entries, %0d wrong responses", round,
               bags_out, entries_taken, bad_sent);
    end
    run_until_empty(200000);

    $display("tb_pool_chain: %0d bags planned, %0d out, %0d beats, %0d entries", bags_planned,
             bags_out, beats_out, entries_taken);
    $display("tb_pool_chain: %0d wrong responses (%0d repeated), %0d foreign beats, %0d resets",
             bad_sent, duplicates, foreign_beats, resets);
    if (bad_sent < 50 || duplicates < 20 || resets < 1 || bags_out < RandomBags / 2) begin
      report_error("too little traffic of some kind");
    end
    if (errors == 0) $display("tb_pool_chain: PASS");
    else $fatal(1, "tb_pool_chain: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

// Pooling reorder buffer test

`ifndef POOL_ROB_SLOTS
`define POOL_ROB_SLOTS 128
`endif

module tb_pool_rob;
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  localparam int unsigned NumSlots = `POOL_ROB_SLOTS;
  localparam int unsigned RandomSlots = 40000;
  localparam int unsigned MaxErrorsShown = 30;
  localparam int unsigned RspErrWindow = 4;
  localparam int unsigned LateDrainLimit = 3;
  localparam int PacedSettle = 8;
  localparam longint WatchdogCycles = 2000000;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          rsp_tvalid;
  logic          rsp_tready;
  data_t         rsp_tdata;
  tenant_t       rsp_tid;
  logic          rsp_tlast;
  rsp_user_t     rsp_tuser;
  pool_alloc_t   alloc;
  logic          slot_free;
  tenant_t       tenant;
  pool_drain_t   drain;
  logic          out_free;
  pool_err_evt_t rsp_err;
  pool_err_evt_t row_err;

  bzt_pool_rob #(
      .NumSlots(NumSlots)
  ) dut (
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
      .tenant_i    (tenant),
      .drain_o     (drain),
      .out_free_i  (out_free),
      .rsp_err_o   (rsp_err),
      .row_err_o   (row_err)
  );

  always #5 clk = ~clk;

  // -------------------------------------------------------------------------
  // Model state
  // -------------------------------------------------------------------------

  typedef struct {
    bit        held;
    pool_cmd_t rec;
    longint    alloc_cycle;
    bit        scheduled;
    bit        answered;
    longint    ready_cycle;
    longint    done_cycle;
    data_t     data[BeatsPerRow];
    status_e   rsp_status;
  } slot_model_t;

  // One beat on the response port
  typedef struct {
    bit        ours;
    bit        good;
    int        slot;
    int        index;
    data_t     data;
    tenant_t   tid;
    logic      last;
    rsp_user_t user;
    pool_err_e error;
  } rsp_beat_t;

  typedef struct {
    pool_err_e code;
    slot_id_t  tag;
    longint    cycle;
  } err_expect_t;

  // Traffic modes of a phase
  typedef enum int {
    LAT_FAST,
    LAT_RANDOM,
    LAT_LONG,
    LAT_REVERSE,
    LAT_HOLD,
    LAT_ZERO,
    LAT_FIXED
  } latency_e;

  typedef enum int {
    OUT_FAST,
    OUT_RANDOM,
    OUT_SLOW,
    OUT_STALLS
  } out_mode_e;

  slot_model_t slots                    [   MaxSlots];
  rsp_beat_t   tx                       [          $];
  err_expect_t rsp_err_expect           [          $];
  longint      out_beats                [          $];
  longint      bank_write               [BeatsPerRow] [longint];

  longint      cycle = 0;
  int          tail = 0;
  int          head = 0;
  int          allocs = 0;
  int          frees_seen = 0;
  int          frees_seen_before = 0;
  int          frees_seen_before2 = 0;
  longint      reset_release = 0;

  // Bag framing of the entry stream
  bit          bag_open = 1'b0;
  int          bag_left = 0;
  direction_e  bag_direction;
  format_e     bag_format;
  bag_id_t     bag_id_next = '0;
  bag_id_t     bag_id_now;

  // Drain tracking
  bit          draining = 1'b0;
  int          drain_slot;
  int          drain_index;
  longint      drain_start;
  longint      last_drain_start = -100;
  status_e     bag_status = ST_OKAY;
  int          spent = 0;
  int          returned = 0;
  longint      credit_wait_until = -100;

  // Knobs of the running phase
  latency_e    latency_mode = LAT_FAST;
  out_mode_e   out_mode = OUT_FAST;
  int          alloc_percent = 100;
  int          alloc_budget = -1;
  bit          alloc_on = 1'b1;
  bit          eager_free = 1'b0;
  bit          rsp_quiet = 1'b0;
  bit          single_bags = 1'b0;
  int          none_percent = 10;
  int          backward_percent = 20;
  int          bad_percent = 0;
  int          foreign_percent = 5;
  int          gap_percent = 5;
  int          reverse_batch = 0;
  int          stall_left = 0;
  int          fixed_latency = 20;
  int          pace = 0;
  bit          paced = 1'b0;
  int          paced_drains = 0;

  // Counters
  int          errors = 0;
  int          drained = 0;
  int          total_allocs = 0;
  int          lookups = 0;
  int          updates = 0;
  int          nones = 0;
  int          bags = 0;
  int          wraps = 0;
  int          good_responses = 0;
  int          out_of_order = 0;
  int          foreign_beats = 0;
  int          bad_responses            [ pool_err_e];
  int          rsp_err_seen = 0;
  int          row_err_seen = 0;
  int          poison_slots = 0;
  int          decerr_slots = 0;
  int          bank_conflicts = 0;
  int          credit_stalls = 0;
  int          late_hist                [        0:4];
  int          latency_hist             [        0:8];
  int          max_late = 0;
  int          resets = 0;
  int          first_cycle_accesses = 0;
  int          tenant_changes = 0;
  int          back_to_back = 0;
  int          next_report = 4000;

  // Print every handshake from this cycle on, with +trace_from=N
  longint      trace_from = -1;

  function automatic bit tracing();
    return trace_from >= 0 && cycle >= trace_from;
  endfunction

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_rob: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic status_e worst(status_e a, status_e b);
    return (a > b) ? a : b;
  endfunction

  // Status 3 is taken as DECERR
  function automatic status_e rsp_status_of(logic [1:0] raw);
    return (raw == 2'd0) ? ST_OKAY : (raw == 2'd1) ? ST_POISON : ST_DECERR;
  endfunction

  function automatic int ring_distance(int from, int to);
    return (to - from + NumSlots) % NumSlots;
  endfunction

  function automatic int held_count();
    int count;
    count = 0;
    for (int slot = 0; slot < NumSlots; slot++) if (slots[slot].held) count++;
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Issue: entries in bag order, one slot each
  // -------------------------------------------------------------------------

  function automatic pool_cmd_t next_entry();
    pool_cmd_t   entry;
    int unsigned choice;
    if (!bag_open) begin
      bag_open = 1'b1;
      choice = $urandom_range(99);
      bag_left = (choice < 30 || single_bags) ?
          1 : (choice < 90) ? $urandom_range(2, 16) : $urandom_range(17, 3 * NumSlots);
      bag_direction = ($urandom_range(99) < backward_percent) ? DIR_BACKWARD : DIR_FORWARD;
      bag_format = format_e'($urandom_range(1));
      bag_id_now = bag_id_next;
      bag_id_next = bag_id_next + 1'b1;
      entry.first = 1'b1;
      bags++;
    end else begin
      entry.first = 1'b0;
    end
    entry.table_id  = table_t'($urandom());
    entry.row       = row_t'($urandom());
    entry.weight    = $urandom();
    entry.format    = bag_format;
    entry.direction = bag_direction;
    entry.bag_id    = bag_id_now;
    entry.status    = ST_OKAY;
    if ($urandom_range(99) < none_percent) begin
      entry.kind = KIND_NONE;
      if ($urandom_range(1) == 1) entry.status = ST_DECERR;
    end else begin
      entry.kind = (bag_direction == DIR_FORWARD) ? KIND_LOOKUP : KIND_UPDATE;
    end
    bag_left--;
    entry.last = (bag_left == 0);
    if (entry.last) bag_open = 1'b0;
    return entry;
  endfunction

  // Response latency of a new request under the phase's mode
  function automatic longint draw_ready(longint now);
    case (latency_mode)
      LAT_FAST:   return now + $urandom_range(1, 6);
      LAT_RANDOM: return now + $urandom_range(1, 60);
      LAT_LONG:   return now + $urandom_range(20, 400);
      LAT_HOLD:   return now + 1000000;
      LAT_ZERO:   return now;
      LAT_FIXED:  return now + fixed_latency;
      default:    return now + 1;
    endcase
  endfunction

  task automatic drive_alloc(bit enable);
    bit allow;
    alloc = '0;
    alloc.slot = slot_id_t'($urandom());
    alloc.entry = pool_cmd_t'({$urandom(), $urandom(), $urandom()});
    // Issue counts a freed slot from the cycle after the pulse, or, in the
    // eager mode, already in the cycle of the pulse
    allow = enable &&
        (allocs - (eager_free ? frees_seen_before : frees_seen_before2) < NumSlots);
    if (pace > 0 && cycle % pace != 0) allow = 1'b0;
    if (!allow || $urandom_range(99) >= alloc_percent || alloc_budget == 0) return;
    if (alloc_budget > 0) alloc_budget--;
    if (slots[tail].held) begin
      report_error($sformatf("issue model: slot %0d still held at allocation", tail));
      return;
    end
    alloc.valid             = 1'b1;
    alloc.slot              = slot_id_t'(tail);
    alloc.entry             = next_entry();
    slots[tail].held        = 1'b1;
    slots[tail].rec         = alloc.entry;
    slots[tail].alloc_cycle = cycle;
    slots[tail].scheduled   = 1'b0;
    slots[tail].answered    = 1'b0;
    slots[tail].ready_cycle = draw_ready(cycle);
    slots[tail].rsp_status  = ST_OKAY;
    case (alloc.entry.kind)
      KIND_LOOKUP: lookups++;
      KIND_UPDATE: updates++;
      default:     nones++;
    endcase
    if (tracing()) begin
      $display("trace %0d: alloc slot %0d kind %0d first %0d last %0d", cycle, tail,
               alloc.entry.kind, alloc.entry.first, alloc.entry.last);
    end
    allocs++;
    total_allocs++;
    tail = (tail + 1) % NumSlots;
    if (tail == 0) wraps++;
  endtask

  // -------------------------------------------------------------------------
  // Row server: responses in completion order, bad and foreign beats
  // -------------------------------------------------------------------------

  function automatic rsp_beat_t foreign_beat();
    rsp_beat_t beat;
    beat.ours = 1'b0;
    beat.good = 1'b0;
    beat.slot = -1;
    beat.index = 0;
    beat.data = random_data();
    beat.tid = tenant_t'(tenant + tenant_t'($urandom_range(1, MaxTenants - 1)));
    beat.last = 1'($urandom);
    beat.user.tag = ($urandom_range(1) == 0) ? tag_t'($urandom_range(NumSlots - 1)) :
        tag_t'($urandom());
    beat.user.opcode = opcode_e'($urandom_range(1));
    beat.user.status = status_e'($urandom_range(3));
    beat.error = POOL_ERR_NONE;
    return beat;
  endfunction

  // Queue the beats of one response, with idle or foreign beats between
  task automatic queue_response(int slot, int tag, opcode_e opcode, int beats, int last_index,
                                bit good, pool_err_e error, int error_index);
    rsp_beat_t beat;
    status_e   status;
    status = ST_OKAY;
    for (int index = 0; index < beats; index++) begin
      if (index > 0 && $urandom_range(99) < foreign_percent) tx.push_back(foreign_beat());
      beat.ours        = 1'b1;
      beat.good        = good;
      beat.slot        = slot;
      beat.index       = index;
      beat.data        = random_data();
      beat.tid         = tenant;
      beat.last        = (index == last_index);
      beat.user.tag    = tag_t'(tag);
      beat.user.opcode = opcode;
      beat.user.status = status_e'($urandom_range(3));
      beat.error       = (index == error_index) ? error : POOL_ERR_NONE;
      if (good && index == beats - 1) begin
        case ($urandom_range(
            99
        ))
          0, 1, 2, 3, 4: beat.user.status = ST_POISON;
          5, 6, 7: beat.user.status = ST_DECERR;
          8, 9: beat.user.status = status_e'(2'd3);
          default: beat.user.status = ST_OKAY;
        endcase
      end
      tx.push_back(beat);
    end
  endtask

  task automatic queue_good(int slot);
    bit lookup;
    lookup = (slots[slot].rec.kind == KIND_LOOKUP);
    queue_response(slot, slot, lookup ? OP_LOOKUP : OP_UPDATE, lookup ? BeatsPerRow : 1,
                   lookup ? BeatsPerRow - 1 : 0, 1'b1, POOL_ERR_NONE, -1);
    slots[slot].scheduled = 1'b1;
  endtask

  // A tag whose slot waits for no response and will not in the next cycles
  function automatic int idle_tag();
    int slot;
    if (NumSlots < MaxSlots && $urandom_range(3) == 0)
      return $urandom_range(NumSlots, MaxSlots - 1);
    for (int attempt = 0; attempt < 8; attempt++) begin
      slot = $urandom_range(NumSlots - 1);
      if (!slots[slot].held) begin
        if (ring_distance(tail, slot) >= 4) return slot;
      end else if (slots[slot].rec.kind == KIND_NONE || slots[slot].answered) begin
        if (ring_distance(head, slot) >= 3) return slot;
      end
    end
    return -1;
  endfunction

  // A slot that waits for its response and has none queued
  function automatic int waiting_slot();
    int slot;
    for (int attempt = 0; attempt < 8; attempt++) begin
      slot = $urandom_range(NumSlots - 1);
      if (slots[slot].held && slots[slot].rec.kind != KIND_NONE && !slots[slot].scheduled) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Inject one response that must be dropped and logged
  task automatic queue_bad();
    int slot;
    int tag;
    int kind;
    kind = $urandom_range(5);
    if (kind <= 1) begin
      tag = idle_tag();
      if (tag < 0) return;
      queue_response(tag, tag, opcode_e'($urandom_range(1)), (kind == 0) ? 1 : BeatsPerRow,
                     (kind == 0) ? 0 : BeatsPerRow - 1, 1'b0, POOL_ERR_RSP_TAG, 0);
      bad_responses[POOL_ERR_RSP_TAG]++;
      return;
    end
    slot = waiting_slot();
    if (slot < 0) return;
    if (kind == 2) begin
      // Opcode of the other kind, with the other kind's length
      if (slots[slot].rec.kind == KIND_LOOKUP) begin
        queue_response(slot, slot, OP_UPDATE, 1, 0, 1'b0, POOL_ERR_RSP_OPCODE, 0);
      end else begin
        queue_response(slot, slot, OP_LOOKUP, BeatsPerRow, BeatsPerRow - 1, 1'b0,
                       POOL_ERR_RSP_OPCODE, 0);
      end
      bad_responses[POOL_ERR_RSP_OPCODE]++;
    end else if (slots[slot].rec.kind == KIND_UPDATE) begin
      // An update response that does not end on its only beat
      queue_response(slot, slot, OP_UPDATE, $urandom_range(2, 5), -1, 1'b0, POOL_ERR_RSP_LENGTH, 0);
      tx[$].last = 1'b1;
      bad_responses[POOL_ERR_RSP_LENGTH]++;
    end else if (kind == 3) begin
      // A lookup response that ends early
      int cut;
      cut = $urandom_range(BeatsPerRow - 2);
      queue_response(slot, slot, OP_LOOKUP, cut + 1, cut, 1'b0, POOL_ERR_RSP_LENGTH, cut);
      bad_responses[POOL_ERR_RSP_LENGTH]++;
    end else begin
      // A lookup response that runs past its fourth beat
      queue_response(slot, slot, OP_LOOKUP, BeatsPerRow + $urandom_range(1, 3), -1, 1'b0,
                     POOL_ERR_RSP_LENGTH, BeatsPerRow - 1);
      tx[$].last = 1'b1;
      bad_responses[POOL_ERR_RSP_LENGTH]++;
    end
    // The right response follows later
    if ($urandom_range(1) == 0) queue_good(slot);
  endtask

  // Pick the next response when the port has nothing queued
  task automatic plan_responses();
    int ready[$];
    int pick;
    if (tx.size() > 0 || rsp_quiet) return;
    if ($urandom_range(99) < gap_percent) return;
    if ($urandom_range(99) < foreign_percent) begin
      tx.push_back(foreign_beat());
      return;
    end
    if ($urandom_range(99) < bad_percent) begin
      queue_bad();
      if (tx.size() > 0) return;
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (slots[slot].held && slots[slot].rec.kind != KIND_NONE && !slots[slot].scheduled &&
          slots[slot].ready_cycle <= cycle) begin
        ready.push_back(slot);
      end
    end
    if (ready.size() == 0) return;
    if (latency_mode == LAT_REVERSE) begin
      // Hold responses back until a batch has gathered, then answer newest first
      if (ready.size() < reverse_batch && held_count() < NumSlots && alloc_on) return;
      pick = ready[0];
      foreach (ready[index]) begin
        if (ring_distance(head, ready[index]) > ring_distance(head, pick)) pick = ready[index];
      end
    end else begin
      pick = ready[$urandom_range(ready.size()-1)];
    end
    if (ring_distance(head, pick) != 0) out_of_order++;
    queue_good(pick);
  endtask

  task automatic drive_response();
    plan_responses();
    if (tx.size() == 0) begin
      rsp_tvalid = 1'b0;
      rsp_tdata  = random_data();
      rsp_tid    = tenant_t'($urandom());
      rsp_tlast  = 1'($urandom);
      rsp_tuser  = rsp_user_t'($urandom());
      return;
    end
    rsp_tvalid = 1'b1;
    rsp_tdata  = tx[0].data;
    rsp_tid    = tx[0].tid;
    rsp_tlast  = tx[0].last;
    rsp_tuser  = tx[0].user;
  endtask

  // Take the beat accepted in this cycle into the model
  task automatic take_response();
    rsp_beat_t beat;
    if (!(rsp_tvalid && rsp_tready === 1'b1)) return;
    beat = tx.pop_front();
    if (tracing()) begin
      $display(
          "trace %0d: response beat tid %0d tag %0d opcode %0d status %0d last %0d ours %0d good %0d index %0d error %0d",
          cycle, beat.tid, beat.user.tag, beat.user.opcode, beat.user.status, beat.last, beat.ours,
          beat.good, beat.index, beat.error);
    end
    if (!beat.ours) begin
      foreign_beats++;
      return;
    end
    if (beat.error != POOL_ERR_NONE) begin
      rsp_err_expect.push_back('{beat.error, slot_id_t'(beat.user.tag), cycle});
    end
    if (!beat.good) return;
    slots[beat.slot].data[beat.index] = beat.data;
    bank_write[beat.index][cycle+1]   = 1;
    if (beat.last) begin
      slots[beat.slot].answered   = 1'b1;
      slots[beat.slot].done_cycle = cycle;
      slots[beat.slot].rsp_status = rsp_status_of(beat.user.status);
      good_responses++;
      // A duplicate right behind the response must be refused
      if (bad_percent > 0 && $urandom_range(49) == 0 && tx.size() == 0) begin
        queue_response(beat.slot, beat.slot, beat.user.opcode,
                       (beat.user.opcode == OP_LOOKUP) ? BeatsPerRow : 1,
                       (beat.user.opcode == OP_LOOKUP) ? BeatsPerRow - 1 : 0, 1'b0,
                       POOL_ERR_RSP_TAG, 0);
        bad_responses[POOL_ERR_RSP_TAG]++;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Out: beats leave the output port and return their credits
  // -------------------------------------------------------------------------

  task automatic drive_out_free();
    bit ready;
    case (out_mode)
      OUT_FAST:   ready = 1'b1;
      OUT_RANDOM: ready = $urandom_range(1);
      OUT_SLOW:   ready = ($urandom_range(7) == 0);
      default: begin
        if (stall_left == 0 && $urandom_range(199) == 0) stall_left = $urandom_range(20, 400);
        ready = (stall_left == 0) && ($urandom_range(3) != 0);
        if (stall_left > 0) stall_left--;
      end
    endcase
    out_free = 1'b0;
    if (out_beats.size() > 0 && out_beats[0] <= cycle && ready) begin
      void'(out_beats.pop_front());
      out_free = 1'b1;
      returned++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Checks of the outputs of one cycle
  // -------------------------------------------------------------------------

  task automatic check_rsp_err();
    err_expect_t want;
    if (tracing() && rsp_err.valid === 1'b1) begin
      $display("trace %0d: rsp_err code %0d tag %0d", cycle, rsp_err.code, rsp_err.tag);
    end
    if (rsp_err.valid === 1'b1) begin
      rsp_err_seen++;
      if (rsp_err_expect.size() == 0) begin
        report_error($sformatf("unexpected rsp_err code %0d tag %0d", rsp_err.code, rsp_err.tag));
      end else begin
        want = rsp_err_expect.pop_front();
        if (rsp_err.code !== want.code || rsp_err.tag !== want.tag) begin
          report_error($sformatf(
                       "rsp_err code %0d tag %0d, expected %0d tag %0d for the beat of cycle %0d",
                       rsp_err.code,
                       rsp_err.tag,
                       want.code,
                       want.tag,
                       want.cycle
                       ));
        end
        if (cycle <= want.cycle || cycle > want.cycle + RspErrWindow) begin
          report_error($sformatf("rsp_err %0d cycles after its beat", cycle - want.cycle));
        end
        if (rsp_err.table_id !== '0 || rsp_err.row !== '0 || rsp_err.bag_id !== '0) begin
          report_error("rsp_err fields not named by its code are not zero");
        end
      end
    end else if (rsp_err.valid !== 1'b0) begin
      report_error("rsp_err valid unknown");
    end
    if (rsp_err_expect.size() > 0 && cycle > rsp_err_expect[0].cycle + RspErrWindow) begin
      want = rsp_err_expect.pop_front();
      report_error($sformatf(
                   "rsp_err %0d for tag %0d, response beat in cycle %0d, missing",
                   want.code,
                   want.tag,
                   want.cycle
                   ));
    end
  endtask

  // First beat of a slot's drain
  task automatic start_drain();
    slot_model_t model;
    status_e     slot_status;
    int          need;
    longint      earliest;
    int          late;
    model = slots[head];
    if (tracing()) $display("trace %0d: drain slot %0d", cycle, head);
    if (!model.held) begin
      report_error($sformatf("drain of slot %0d, which is not held", head));
    end else if (model.rec.kind != KIND_NONE && !model.answered) begin
      report_error($sformatf("drain of slot %0d before its response", head));
    end
    draining    = 1'b1;
    drain_slot  = head;
    drain_index = 0;
    drain_start = cycle;
    if (cycle == last_drain_start + 4) back_to_back++;

    // Bag status so far, worst of the slots in drain order
    slot_status = model.rec.status;
    if (model.rec.kind != KIND_NONE) slot_status = worst(slot_status, model.rsp_status);
    bag_status = model.rec.first ? slot_status : worst(bag_status, slot_status);

    // Row error in the cycle of beat 0
    if (model.rec.kind != KIND_NONE && model.rsp_status != ST_OKAY) begin
      if (model.rsp_status == ST_POISON) poison_slots++;
      else decerr_slots++;
      if (row_err.valid !== 1'b1) begin
        report_error($sformatf("row_err missing for slot %0d status %0d", head, model.rsp_status));
      end else if (row_err.code !== ((model.rsp_status == ST_POISON) ? POOL_ERR_ROW_POISON :
                                                                      POOL_ERR_ROW_DECERR) ||
                   row_err.tag !== slot_id_t'(head) || row_err.table_id !== model.rec.table_id ||
                   row_err.row !== model.rec.row || row_err.bag_id !== model.rec.bag_id) begin
        report_error($sformatf(
                     "row_err code %0d tag %0d table %0d row %h bag %h for slot %0d",
                     row_err.code,
                     row_err.tag,
                     row_err.table_id,
                     row_err.row,
                     row_err.bag_id,
                     head
                     ));
      end else begin
        row_err_seen++;
      end
    end else if (row_err.valid !== 1'b0) begin
      report_error($sformatf("row_err code %0d without a row error", row_err.code));
    end

    // Output credits, as rob can see them in the cycle it starts the slot
    if (model.rec.last) begin
      need = (model.rec.direction == DIR_FORWARD) ? BeatsPerRow : 1;
      if (spent - returned + need > OutQueueBeats) begin
        report_error($sformatf(
                     "bag started with %0d beats out and %0d needed, limit %0d",
                     spent - returned,
                     need,
                     OutQueueBeats
                     ));
      end
      spent += need;
      for (int index = 0; index < need; index++) out_beats.push_back(cycle + 9 + index);
    end

    // Lateness against the earliest start the schedule allows
    earliest = last_drain_start + 4;
    if (model.rec.kind == KIND_NONE) begin
      if (model.alloc_cycle + 4 > earliest) earliest = model.alloc_cycle + 4;
    end else begin
      if (model.done_cycle + 3 > earliest) earliest = model.done_cycle + 3;
      // Unloaded: record read long ago, previous drain over, no credit wait
      if (last_drain_start + 4 < model.done_cycle + 3 && model.alloc_cycle + 8 < model.done_cycle &&
          credit_wait_until + 2 <= model.done_cycle + 3 && model.done_cycle > reset_release + 8) begin
        latency_hist[(cycle-model.done_cycle>8)?8 : int'(cycle-model.done_cycle)]++;
      end
    end
    if (credit_wait_until + 2 > earliest) earliest = credit_wait_until + 2;
    if (reset_release + 2 > earliest) earliest = reset_release + 2;
    late = int'(cycle - earliest);
    if (late > max_late) max_late = late;
    late_hist[(late<0)?0 : (late>4)?4 : late]++;
    if (late > int'(LateDrainLimit)) begin
      report_error($sformatf("slot %0d drained %0d cycles after it could start", head, late));
    end
    if (paced) begin
      if (paced_drains >= PacedSettle && cycle != last_drain_start + 4) begin
        report_error($sformatf("paced slot %0d drained %0d cycles after the slot before it", head,
                               cycle - last_drain_start));
      end
      paced_drains++;
    end
    last_drain_start  = cycle;
    credit_wait_until = -100;
  endtask

  task automatic check_drain();
    slot_model_t model;
    if ($isunknown(drain.valid) || $isunknown(slot_free)) begin
      report_error("drain or slot_free unknown");
      return;
    end
    if (drain.valid && !draining) start_drain();
    else if (!drain.valid && !draining && row_err.valid !== 1'b0) begin
      report_error("row_err without a drain");
    end

    if (draining) begin
      model = slots[drain_slot];
      if (!drain.valid) begin
        report_error($sformatf("slot %0d drain beat %0d missing", drain_slot, drain_index));
      end else begin
        if (drain.beat !== beat_t'(drain_index) || drain.has_data !== (model.rec.kind == KIND_LOOKUP) ||
            drain.weight !== model.rec.weight || drain.format !== model.rec.format ||
            drain.direction !== model.rec.direction || drain.first !== model.rec.first ||
            drain.last !== model.rec.last || drain.bag_id !== model.rec.bag_id) begin
          report_error($sformatf(
                       "slot %0d drain beat %0d: beat %0d has_data %0d first %0d last %0d bag %h",
                       drain_slot,
                       drain_index,
                       drain.beat,
                       drain.has_data,
                       drain.first,
                       drain.last,
                       drain.bag_id
                       ));
        end
        if (model.rec.kind == KIND_LOOKUP && drain.data !== model.data[drain_index]) begin
          report_error($sformatf(
                       "slot %0d beat %0d data differs from its response", drain_slot, drain_index
                       ));
        end
        if (model.rec.last && drain.status !== bag_status) begin
          report_error($sformatf(
                       "slot %0d, last of bag %h: status %0d, expected %0d",
                       drain_slot,
                       model.rec.bag_id,
                       drain.status,
                       bag_status
                       ));
        end
        if (bank_write[drain_index].exists(cycle - 1)) bank_conflicts++;
      end
      if (slot_free !== (drain_index == BeatsPerRow - 1)) begin
        report_error($sformatf("slot_free %b at drain beat %0d", slot_free, drain_index));
      end
      if (drain_index == BeatsPerRow - 1) begin
        slots[drain_slot].held = 1'b0;
        head = (head + 1) % NumSlots;
        draining = 1'b0;
        drained++;
      end else begin
        drain_index++;
      end
    end else if (slot_free !== 1'b0) begin
      report_error("slot_free without a drain");
    end
  endtask

  // Note when the head waits for output credits
  task automatic note_credit_wait();
    int need;
    if (draining || !slots[head].held || !slots[head].rec.last) return;
    need = (slots[head].rec.direction == DIR_FORWARD) ? BeatsPerRow : 1;
    if (spent - returned + need > OutQueueBeats) begin
      credit_wait_until = cycle;
      credit_stalls++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  // Run one cycle from its falling edge: check, drive, predict
  task automatic step(bit may_alloc = 1'b1);
    if ($isunknown(rsp_tready)) report_error("rsp_tready unknown");
    if (rsp_tready !== ((cycle > reset_release) ? 1'b1 : 1'b0)) begin
      report_error($sformatf(
                   "rsp_tready %b, %0d cycles after reset", rsp_tready, cycle - reset_release));
    end
    check_rsp_err();
    check_drain();
    if (slot_free === 1'b1) frees_seen++;
    note_credit_wait();

    alloc_on = may_alloc;
    drive_alloc(may_alloc);
    drive_response();
    drive_out_free();
    take_response();
    frees_seen_before2 = frees_seen_before;
    frees_seen_before  = frees_seen;

    @(negedge clk);
    cycle++;
  endtask

  function automatic bit quiet();
    return (held_count() == 0) && (tx.size() == 0) && (rsp_err_expect.size() == 0) && !draining;
  endfunction

  task automatic wait_quiet(int limit = 20000);
    int count;
    count = 0;
    while (!(quiet() && out_beats.size() == 0) && count < limit) begin
      step(1'b0);
      count++;
    end
    if (count >= limit) report_error("ring did not drain");
  endtask

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------

  task automatic clear_model();
    foreach (slots[slot]) begin
      slots[slot].held = 1'b0;
      slots[slot].scheduled = 1'b0;
      slots[slot].answered = 1'b0;
    end
    tx.delete();
    rsp_err_expect.delete();
    out_beats.delete();
    for (int bank = 0; bank < BeatsPerRow; bank++) bank_write[bank].delete();
    tail = 0;
    head = 0;
    allocs = 0;
    frees_seen = 0;
    frees_seen_before = 0;
    frees_seen_before2 = 0;
    bag_open = 1'b0;
    draining = 1'b0;
    spent = 0;
    returned = 0;
    last_drain_start = -100;
    credit_wait_until = -100;
  endtask

  function automatic void check_reset_outputs();
    if (drain.valid !== 1'b0 || slot_free !== 1'b0 || rsp_err.valid !== 1'b0 ||
        row_err.valid !== 1'b0 || rsp_tready !== 1'b0) begin
      report_error("an output is active in reset");
    end
  endfunction

  // Assert reset in the middle of a cycle, drop everything, and access the
  // unit in the first cycle after it
  task automatic reset_mid_traffic(int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    check_reset_outputs();
    clear_model();
    for (int count = 0; count < cycles; count++) begin
      alloc.valid = 1'($urandom);
      rsp_tvalid  = 1'($urandom);
      out_free    = 1'($urandom);
      @(negedge clk);
      cycle++;
      check_reset_outputs();
    end
    rst_n = 1'b1;
    reset_release = cycle;
    resets++;
    first_cycle_access();
  endtask

  // A lookup allocated in the first cycle, its response offered at once
  task automatic first_cycle_access();
    latency_e latency;
    int       gaps;
    int       foreign;
    int       rate;
    latency         = latency_mode;
    gaps            = gap_percent;
    foreign         = foreign_percent;
    rate            = alloc_percent;
    latency_mode    = LAT_ZERO;
    gap_percent     = 0;
    foreign_percent = 0;
    alloc_percent   = 100;
    step();
    if (allocs == 0) report_error("no allocation in the first cycle after reset");
    else first_cycle_accesses++;
    if (slots[0].rec.kind != KIND_NONE && tx.size() == 0) begin
      report_error("no response offered in the first cycle after reset");
    end
    latency_mode    = latency;
    gap_percent     = gaps;
    foreign_percent = foreign;
    alloc_percent   = rate;
  endtask

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  task automatic run_phase(string name, int count, latency_e latency, out_mode_e out,
                           int alloc_rate, int bad, int foreign);
    int start;
    latency_mode    = latency;
    out_mode        = out;
    alloc_percent   = alloc_rate;
    bad_percent     = bad;
    foreign_percent = foreign;
    start           = drained;
    $display("tb_pool_rob: phase %s, %0d slots", name, count);
    while (drained - start < count) begin
      step();
      if (drained >= next_report) begin
        next_report += 4000;
        $display("tb_pool_rob: %0d slots drained, %0d wraps, %0d responses out of order", drained,
                 wraps, out_of_order);
      end
    end
  endtask

  // Return to the mixed traffic of the random phases after a directed run
  task automatic restore_mixed_traffic();
    alloc_budget     = -1;
    single_bags      = 1'b0;
    none_percent     = 10;
    backward_percent = 20;
    gap_percent      = 5;
  endtask

  // One lookup at a time with the ring otherwise empty: drain beat 0 must be
  // on drain_o three cycles after the last response beat
  task automatic run_latency();
    out_mode         = OUT_FAST;
    bad_percent      = 0;
    foreign_percent  = 0;
    gap_percent      = 0;
    none_percent     = 0;
    backward_percent = 0;
    alloc_percent    = 100;
    single_bags      = 1'b1;
    for (int round = 0; round < 16; round++) begin
      wait_quiet();
      latency_mode = LAT_HOLD;
      alloc_budget = 1;
      for (int count = 0; count < 40; count++) step();
      foreach (slots[slot]) if (slots[slot].held) slots[slot].ready_cycle = cycle + round % 4;
      backward_percent = (round % 2) * 100;
      wait_quiet();
    end
    restore_mixed_traffic();
  endtask

  // One-entry bags allocated one every four cycles, with every response a
  // fixed time after its allocation. Allocations fall in every cycle of the
  // record fetch as the latency changes. Where the ring holds every slot from
  // its allocation to its drain, and once the first slots have settled the
  // phase of responses against drain reads in the banks, each slot must drain
  // four cycles after the one before it.
  task automatic run_paced();
    int latencies[5] = '{20, 21, 22, 23, 40};
    int start;
    out_mode        = OUT_FAST;
    bad_percent     = 0;
    foreign_percent = 0;
    gap_percent     = 0;
    none_percent    = 0;
    alloc_percent   = 100;
    single_bags     = 1'b1;
    foreach (latencies[index]) begin
      for (int backward = 0; backward < 2; backward++) begin
        wait_quiet();
        backward_percent = backward * 100;
        fixed_latency    = latencies[index];
        latency_mode     = LAT_FIXED;
        pace             = 4;
        paced            = (4 * NumSlots >= fixed_latency + 16);
        paced_drains     = 0;
        alloc_budget     = 100;
        start            = drained;
        for (int count = 0; count < 2000 && drained < start + 100; count++) step();
        $display("tb_pool_rob: paced one-entry %s bags, latency %0d: %0d drained",
                 backward ? "backward" : "forward", fixed_latency, drained - start);
        if (drained < start + 100) report_error("paced bags did not all drain");
        paced = 1'b0;
        pace  = 0;
      end
    end
    restore_mixed_traffic();
  endtask

  // A stray response of the old tenant whose last beat is still in the input
  // register when the tenant changes. The first response of the new tenant
  // must be taken as a response of its own.
  task automatic run_tenant_cut();
    int tag;
    int start;
    out_mode         = OUT_FAST;
    latency_mode     = LAT_FAST;
    bad_percent      = 0;
    foreign_percent  = 0;
    gap_percent      = 0;
    none_percent     = 0;
    backward_percent = 0;
    single_bags      = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_quiet();
      rsp_quiet = 1'b1;
      tag = (tail + NumSlots / 2) % NumSlots;
      queue_response(tag, tag, OP_LOOKUP, BeatsPerRow, BeatsPerRow - 1, 1'b0, POOL_ERR_RSP_TAG, 0);
      while (tx.size() > 0) step(1'b0);
      tenant = tenant + tenant_t'($urandom_range(1, MaxTenants - 1));
      tenant_changes++;
      rsp_quiet = 1'b0;
      start = drained;
      alloc_budget = 4;
      for (int count = 0; count < 2000 && drained < start + 4; count++) step();
      alloc_budget = -1;
      if (drained < start + 4) begin
        report_error($sformatf(
                     "round %0d: the first response after the tenant change was not taken", round));
        break;
      end
    end
    single_bags = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    alloc = '0;
    tenant = tenant_t'($urandom());
    rsp_tvalid = 1'b0;
    out_free = 1'b0;
    foreach (late_hist[index]) late_hist[index] = 0;
    foreach (latency_hist[index]) latency_hist[index] = 0;
    clear_model();

    // Reset with junk on every input
    for (int count = 0; count < 3; count++) begin
      alloc.valid = 1'($urandom);
      rsp_tvalid  = 1'($urandom);
      @(negedge clk);
      cycle++;
      check_reset_outputs();
    end
    rst_n = 1'b1;
    reset_release = cycle;
    first_cycle_access();
    resets = 0;

    $display("tb_pool_rob: %0d slots", NumSlots);
    if ($test$plusargs("tenant_cut")) begin
      $display("tb_pool_rob: stray response of the old tenant cut by a tenant change");
      run_tenant_cut();
      if (errors == 0) $display("tb_pool_rob: PASS");
      else $fatal(1, "tb_pool_rob: FAIL with %0d errors", errors);
      $finish;
    end
    run_latency();
    run_paced();
    run_phase("full rate", 2000, LAT_FAST, OUT_FAST, 100, 0, 0);
    wait_quiet();
    reverse_batch = NumSlots;
    run_phase("whole ring answered newest first", 3 * NumSlots, LAT_REVERSE, OUT_FAST, 100, 0, 0);
    wait_quiet();
    reverse_batch = 8;
    run_phase("batches answered newest first", 2000, LAT_REVERSE, OUT_RANDOM, 80, 0, 5);
    run_phase("long latency", 3000, LAT_LONG, OUT_FAST, 100, 0, 5);
    run_phase("output stalls", 2000, LAT_RANDOM, OUT_STALLS, 100, 0, 5);
    run_phase("slow output", 1000, LAT_FAST, OUT_SLOW, 100, 0, 5);
    run_phase("bad responses", 3000, LAT_RANDOM, OUT_RANDOM, 70, 10, 10);

    // Random traffic with resets and tenant changes between phases
    for (int phase = 0; drained < RandomSlots; phase++) begin
      eager_free = phase[0];
      run_phase("random", 1500, latency_e'($urandom_range(2)), out_mode_e'($urandom_range(3)),
                $urandom_range(30, 100), $urandom_range(1) * 5, $urandom_range(10));
      if (phase % 3 == 0 && resets < 3) begin
        reset_mid_traffic($urandom_range(1, 4));
      end else if (phase % 3 == 1) begin
        wait_quiet();
        // The tenant changes only when idle, so no beat of the old tenant is
        // left in the input register when it does
        rsp_quiet = 1'b1;
        repeat (3) step(1'b0);
        rsp_quiet = 1'b0;
        tenant = tenant + tenant_t'($urandom_range(1, MaxTenants - 1));
        tenant_changes++;
        if (tracing()) $display("trace %0d: tenant_i %0d", cycle, tenant);
      end
    end
    wait_quiet();

    $display("tb_pool_rob: %0d slots drained (%0d lookups, %0d updates, %0d none) in %0d bags",
             drained, lookups, updates, nones, bags);
    $display("tb_pool_rob: %0d ring wraps, %0d responses, %0d out of order, %0d foreign beats",
             wraps, good_responses, out_of_order, foreign_beats);
    $display("tb_pool_rob: bad responses %p, %0d rsp_err events", bad_responses, rsp_err_seen);
    $display("tb_pool_rob: %0d POISON and %0d DECERR slots, %0d row_err events", poison_slots,
             decerr_slots, row_err_seen);
    $display("tb_pool_rob: %0d bank write and drain read meetings, %0d credit wait cycles",
             bank_conflicts, credit_stalls);
    $display("tb_pool_rob: %0d back-to-back drains, lateness 0..4+ %p, worst %0d", back_to_back,
             late_hist, max_late);
    $display("tb_pool_rob: unloaded response to drain beat 0, cycles 0..8 %p", latency_hist);
    $display("tb_pool_rob: %0d resets, %0d tenant changes", resets, tenant_changes);

    for (int index = 5; index <= 8; index++) begin
      if (latency_hist[index] > 0) begin
        report_error("unloaded drain beat 0 later than four cycles after the response");
      end
    end
    if (wraps < 20 || out_of_order < 1000 || foreign_beats < 500 || poison_slots < 50 ||
        decerr_slots < 50 || rsp_err_seen < 100 || bank_conflicts < 50 || credit_stalls < 100 ||
        back_to_back < 1000 || resets < 1 || tenant_changes < 1) begin
      report_error("too little traffic of some kind");
    end
    if (errors == 0) $display("tb_pool_rob: PASS");
    else $fatal(1, "tb_pool_rob: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

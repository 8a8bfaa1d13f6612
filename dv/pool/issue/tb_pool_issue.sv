// Pooling issue test

module tb_pool_issue #(
    parameter bit          Training   = 1'b1,
    parameter int unsigned NumSlots   = bzt_pool_pkg::MaxSlots,
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned ReqCredits = bzt_pool_pkg::DefaultReqCredits,
    parameter int unsigned PayCredits = bzt_pool_pkg::DefaultPayCredits,
    parameter string       Name       = "tb_pool_issue"
);
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  localparam int unsigned PhaseCycles = 6000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 400000;
  localparam data_t Bf16Mask = {(DataW / 32) {32'h5A5A_A5A5}};

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  logic                           cmd_valid;
  pool_cmd_t                      cmd;
  logic                           cmd_ready;
  tenant_t                        tenant;
  logic                           tenant_hold;
  pool_status_t                   status;
  logic                           ctr_row;
  logic                           ctr_update;
  logic                           ctr_stall;
  pool_err_evt_t                  credit_err;
  pool_alloc_t                    alloc;
  logic                           slot_free;
  logic                           grad_present;
  pool_grad_rd_t                  grad_rd;
  logic                           grad_release;
  pool_scale_t                    scale;
  pool_beat_t                     scale_beat;
  logic                           req_valid;
  logic                           req_ready;
  tenant_t                        req_tenant;
  table_t                         req_table;
  row_t                           req_row;
  tag_t                           req_tag;
  logic                           req_opcode;
  logic          [NumTenants-1:0] req_credit;
  logic                           pay_tvalid;
  logic                           pay_tready;
  data_t                          pay_tdata;
  tenant_t                        pay_tid;
  logic                           pay_tlast;
  logic          [NumTenants-1:0] pay_credit;
  logic          [NumTenants-1:0] rsp_credit;

  bzt_pool_issue #(
      .Training  (Training),
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .tenant_i      (tenant),
      .tenant_hold_i (tenant_hold),
      .status_o      (status),
      .ctr_row_o     (ctr_row),
      .ctr_update_o  (ctr_update),
      .ctr_stall_o   (ctr_stall),
      .credit_err_o  (credit_err),
      .alloc_o       (alloc),
      .slot_free_i   (slot_free),
      .grad_present_i(grad_present),
      .grad_rd_o     (grad_rd),
      .grad_release_o(grad_release),
      .scale_o       (scale),
      .scale_beat_i  (scale_beat),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_tenant_o  (req_tenant),
      .req_table_o   (req_table),
      .req_row_o     (req_row),
      .req_tag_o     (req_tag),
      .req_opcode_o  (req_opcode),
      .req_credit_i  (req_credit),
      .pay_tvalid_o  (pay_tvalid),
      .pay_tready_i  (pay_tready),
      .pay_tdata_o   (pay_tdata),
      .pay_tid_o     (pay_tid),
      .pay_tlast_o   (pay_tlast),
      .pay_credit_i  (pay_credit),
      .rsp_credit_o  (rsp_credit)
  );

  always #5 clk = ~clk;

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "%s: watchdog expired after %0d cycles", Name, WatchdogCycles);
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct {
    pool_cmd_t entry;
    int        grad_row;
  } entry_plan_t;

  typedef struct {
    tenant_t tenant;
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    logic    opcode;
  } req_expect_t;

  typedef struct {
    data_t   data;
    logic    last;
    tenant_t tid;
  } pay_expect_t;

  typedef struct {
    beat_t   beat;
    fp32_t   weight;
    format_e format;
  } scale_job_t;

  // Knobs of the running phase, in percent or cycles
  int          entry_rate;
  int          hold_rate;
  int          free_rate;
  int          req_ready_rate;
  int          pay_ready_rate;
  int          req_return_max;
  int          pay_return_max;
  int          grad_gap_max;
  int          none_rate;
  int          bag_len_max;
  int          backward_rate;
  bit          offer_entries;
  bit          plan_more;
  bit          quiet_credits;
  int          surplus_rate;
  bit          surplus_at_release;

  // Stimulus and expectations
  entry_plan_t entries                     [$];
  bit          cmd_held;
  entry_plan_t cmd_plan;
  req_expect_t req_expected                [$];
  pay_expect_t pay_expected                [$];
  longint      update_accepted_at          [$];
  longint      req_returns                 [$];
  longint      pay_returns                 [$];
  int          next_tail;
  int          slots_held;
  int          model_req_credits;
  int          model_pay_credits;
  bit          req_return_q;
  bit          pay_return_q;
  bit          surplus_expected_q;
  bit          take_prev;
  entry_plan_t take_prev_plan;
  bit          req_first_expected;
  bit          ctr_row_expected;
  bit          ctr_update_expected;
  bit          stall_required;
  bit          stall_allowed;

  // Gradient buffer model: rows of the backward bags in order. Cmd shows
  // the row of the next backward entry, reads use the row of the last update
  // taken, and a release waits while beats of the head row are still to be
  // read. Each row is a packed array of beats, because Verilator 5.052 stops
  // with an internal error on a beat read from an associative array of
  // unpacked rows.
  data_t       [BeatsPerRow-1:0] grad_data [int];
  longint      grad_complete_at            [int];
  int          grad_head;
  int          grad_next;
  int          grad_written;
  int          backward_bags;
  bit          present_q;
  data_t       grad_data_next;
  int          read_row;
  int          reads_left;
  bit          read_open;
  int          releases_held;
  longint      release_due                 [$];
  longint      grad_next_start;

  // Scale model
  scale_job_t  scale_jobs                  [longint];
  data_t       scale_grad                  [longint];

  // Counters
  longint      cycle = 0;
  int          errors = 0;
  int          takes = 0;
  int          lookups = 0;
  int          updates = 0;
  int          nones = 0;
  int          payload_beats = 0;
  int          releases = 0;
  int          releases_since_reset = 0;
  int          stalls = 0;
  int          tenant_changes = 0;
  int          ring_full_cycles = 0;
  int          req_credit_empty_cycles = 0;
  int          pay_credit_empty_cycles = 0;
  int          grad_waits = 0;
  int          req_surplus_events = 0;
  int          pay_surplus_events = 0;
  int          both_surplus_events = 0;
  int          surplus_with_take = 0;
  int          resets = 0;

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("%s cycle %0d: %s", Name, cycle, text);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // What the scale model makes of a gradient beat
  function automatic data_t scaled(data_t grad, fp32_t weight, format_e format);
    return grad ^ {(DataW / 32) {weight}} ^ ((format == FMT_BF16) ? Bf16Mask : '0);
  endfunction

  function automatic logic [NumTenants-1:0] tenant_bit(tenant_t value);
    logic [NumTenants-1:0] bits;
    bits = '0;
    bits[value] = 1'b1;
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry stream
  // ---------------------------------------------------------------------------

  task automatic plan_bag();
    bit          backward;
    format_e     format;
    bag_id_t     bag_id;
    int          length;
    entry_plan_t plan;
    backward = Training && ($urandom_range(99) < backward_rate);
    format = format_e'($urandom_range(1));
    bag_id = bag_id_t'($urandom());
    length = ($urandom_range(9) == 0) ? $urandom_range(1, 3 * bag_len_max) :
        $urandom_range(1, bag_len_max);
    for (int index = 0; index < length; index++) begin
      plan.entry           = '0;
      plan.entry.table_id  = table_t'($urandom());
      plan.entry.row       = row_t'($urandom());
      plan.entry.weight    = $urandom();
      plan.entry.format    = format;
      plan.entry.direction = backward ? DIR_BACKWARD : DIR_FORWARD;
      plan.entry.first     = (index == 0);
      plan.entry.last      = (index == length - 1);
      plan.entry.bag_id    = bag_id;
      plan.entry.status    = ST_OKAY;
      if ($urandom_range(99) < none_rate) begin
        plan.entry.kind   = KIND_NONE;
        plan.entry.status = ($urandom_range(1) == 1) ? ST_DECERR : ST_OKAY;
      end else begin
        plan.entry.kind = backward ? KIND_UPDATE : KIND_LOOKUP;
      end
      plan.grad_row = backward ? backward_bags : -1;
      entries.push_back(plan);
    end
    if (backward) backward_bags++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  // Check the registered outputs of this cycle
  task automatic check_outputs();
    req_expect_t want_req;
    pay_expect_t want_pay;
    int          expected_slots;
    int          releases_due;

    if (!rst_n) return;

    // One credit surplus event after a cycle that counted an unspent credit
    if (credit_err.valid !== surplus_expected_q) begin
      report_error($sformatf("credit surplus event %b, expected %b", credit_err.valid,
                             surplus_expected_q));
    end else if (surplus_expected_q && (credit_err.code !== POOL_ERR_CREDIT_SURPLUS ||
                                        credit_err.tag !== '0 || credit_err.table_id !== '0 ||
                                        credit_err.row !== '0 || credit_err.bag_id !== '0)) begin
      report_error($sformatf("credit surplus event with code %0d or fields set", credit_err.code));
    end

    // Slot record of the entry taken in the cycle before
    if (alloc.valid !== take_prev) begin
      report_error($sformatf("alloc valid %b, expected %b", alloc.valid, take_prev));
    end else if (take_prev) begin
      if (alloc.slot !== slot_id_t'(next_tail)) begin
        report_error($sformatf("alloc slot %0d, expected %0d", alloc.slot, next_tail));
      end
      if (alloc.entry !== take_prev_plan.entry) begin
        report_error("alloc record differs from the entry taken");
      end
      next_tail = (next_tail + 1) % NumSlots;
    end

    // Presented request, stable until accepted
    if (req_valid === 1'b1) begin
      if (req_expected.size() == 0) begin
        report_error("request without an entry");
      end else begin
        want_req = req_expected[0];
        if (req_tenant !== want_req.tenant || req_table !== want_req.table_id ||
            req_row !== want_req.row || req_tag !== want_req.tag ||
            req_opcode !== want_req.opcode) begin
          report_error($sformatf(
                       "request tenant %0d table %0d row %0h tag %0d op %b, expected %0d %0d %0h %0d %b",
                       req_tenant,
                       req_table,
                       req_row,
                       req_tag,
                       req_opcode,
                       want_req.tenant,
                       want_req.table_id,
                       want_req.row,
                       want_req.tag,
                       want_req.opcode
                       ));
        end
      end
    end else if (req_valid !== 1'b0) begin
      report_error("request valid unknown");
    end

    // One response credit in the first presented cycle of each request
    if (rsp_credit !== ((req_valid && req_first_expected) ? tenant_bit(tenant) : '0)) begin
      report_error($sformatf(
                   "response credit %b, request presented first %b",
                   rsp_credit,
                   req_valid && req_first_expected
                   ));
    end

    // Payload beat, stable until taken
    if (pay_tvalid === 1'b1) begin
      if (!Training) report_error("payload in inference");
      if (pay_expected.size() == 0) begin
        report_error("payload beat without an update");
      end else begin
        want_pay = pay_expected[0];
        if (pay_tdata !== want_pay.data || pay_tlast !== want_pay.last ||
            pay_tid !== want_pay.tid) begin
          report_error($sformatf(
                       "payload beat %0d of %0d differs: last %b tid %0d",
                       BeatsPerRow - (pay_expected.size() % BeatsPerRow),
                       pay_expected.size(),
                       pay_tlast,
                       pay_tid
                       ));
        end
      end
    end else if (pay_tvalid !== 1'b0) begin
      report_error("payload valid unknown");
    end

    // Accepted-request counters
    if (ctr_row !== ctr_row_expected || ctr_update !== ctr_update_expected) begin
      report_error($sformatf(
                   "counters row %b update %b, expected %b %b",
                   ctr_row,
                   ctr_update,
                   ctr_row_expected,
                   ctr_update_expected
                   ));
    end
    if (ctr_stall === 1'b1) stalls++;
    if (stall_required && ctr_stall !== 1'b1) report_error("stall not counted");
    if (!stall_allowed && ctr_stall !== 1'b0) report_error("stall counted without a wait");

    // Engine state
    expected_slots = slots_held;
    if (32'(status.slots) != expected_slots) begin
      report_error($sformatf("status slots %0d, expected %0d", status.slots, expected_slots));
    end
    if (32'(status.req_credits) != model_req_credits) begin
      report_error($sformatf(
                   "status request credits %0d, expected %0d", status.req_credits, model_req_credits
                   ));
    end
    if (32'(status.pay_credits) != (Training ? model_pay_credits : 0)) begin
      report_error($sformatf(
                   "status payload credits %0d, expected %0d", status.pay_credits, model_pay_credits
                   ));
    end
    if (status.idle !== ((slots_held == 0) && (model_req_credits == ReqCredits) &&
                         (!Training || model_pay_credits == PayCredits))) begin
      report_error($sformatf("status idle %b", status.idle));
    end

    // Gradient reads go with their scale command, run in cycles I + 1 to
    // I + 4 of their update and find their row
    if (scale.valid !== grad_rd.valid || (grad_rd.valid && scale.beat !== grad_rd.beat)) begin
      report_error("scale command not in step with the gradient read");
    end
    if (grad_rd.valid !== (reads_left > 0)) begin
      report_error($sformatf("gradient read valid %b, expected %b", grad_rd.valid, reads_left > 0));
    end
    if (grad_rd.valid === 1'b1) begin
      if (!Training) report_error("gradient read in inference");
      if (!grad_complete_at.exists(read_row) || grad_complete_at[read_row] > cycle) begin
        report_error($sformatf(
                     "gradient read of row %0d, which is not complete or released", read_row));
      end else begin
        scale_grad[cycle+1] = grad_data[read_row][grad_rd.beat];
      end
      if (grad_rd.beat !== beat_t'(BeatsPerRow - reads_left)) begin
        report_error($sformatf(
                     "gradient read beat %0d, expected %0d", grad_rd.beat, BeatsPerRow - reads_left
                     ));
      end
    end
    if (reads_left > 0) reads_left--;
    read_open = (reads_left > 0);

    // One release for every backward bag: in the cycle after its last entry
    // is taken if that entry is empty or refused, in the cycle after the
    // read of beat 3 if it is an update, and one cycle later when two fall
    // in the same cycle
    release_due.sort();
    releases_due = 0;
    foreach (release_due[index]) if (release_due[index] <= cycle) releases_due++;
    if (grad_release !== (releases_due > 0)) begin
      report_error($sformatf("row release %b with %0d releases due", grad_release, releases_due));
    end
    if (grad_release === 1'b1) begin
      releases++;
      releases_since_reset++;
      if (release_due.size() > 0) void'(release_due.pop_front());
      else report_error("row released without a backward bag closed");
    end
  endtask

  // Drive the inputs of this cycle, see what is taken, and move the models
  task automatic step();
    bit                    take;
    bit                    req_accept;
    bit                    pay_accept;
    bit                    free_now;
    bit                    grad_take_ok;
    bit                    req_surplus;
    bit                    pay_surplus;
    logic [NumTenants-1:0] noise;
    logic [          95:0] junk;
    int                    delay;

    check_outputs();

    // Entry from cmd, held until taken
    if (!cmd_held && offer_entries && ($urandom_range(99) < entry_rate)) begin
      if (entries.size() == 0 && plan_more) plan_bag();
      if (entries.size() != 0) begin
        cmd_plan = entries.pop_front();
        cmd_held = 1'b1;
      end
    end
    junk        = {$urandom(), $urandom(), $urandom()};
    cmd_valid   = cmd_held;
    cmd         = cmd_held ? cmd_plan.entry : junk[$bits(pool_cmd_t)-1:0];

    tenant_hold = ($urandom_range(99) < hold_rate);
    free_now    = (slots_held > 0) && ($urandom_range(99) < free_rate);
    slot_free   = free_now;
    req_ready   = ($urandom_range(99) < req_ready_rate);
    pay_tready  = ($urandom_range(99) < pay_ready_rate);

    // Credit returns due now, one a cycle, with pulses of other tenants
    noise       = quiet_credits ? '0 : (NumTenants'($urandom()) & ~tenant_bit(tenant));
    req_credit  = noise;
    if (req_returns.size() > 0 && req_returns[0] <= cycle) begin
      void'(req_returns.pop_front());
      req_credit = req_credit | tenant_bit(tenant);
    end
    noise      = quiet_credits ? '0 : (NumTenants'($urandom()) & ~tenant_bit(tenant));
    pay_credit = Training ? noise : '0;
    if (pay_returns.size() > 0 && pay_returns[0] <= cycle) begin
      void'(pay_returns.pop_front());
      pay_credit = pay_credit | tenant_bit(tenant);
    end

    // Credits never spent: pulses while a count is at its start value, and
    // both pulses in the first cycle after a reset
    if (surplus_rate != 0 && model_req_credits == ReqCredits &&
        $urandom_range(99) < surplus_rate) begin
      req_credit = req_credit | tenant_bit(tenant);
    end
    if (Training && surplus_rate != 0 && model_pay_credits == PayCredits &&
        $urandom_range(99) < surplus_rate) begin
      pay_credit = pay_credit | tenant_bit(tenant);
    end
    if (surplus_at_release && rst_n) begin
      req_credit = req_credit | tenant_bit(tenant);
      pay_credit = pay_credit | (Training ? tenant_bit(tenant) : '0);
      surplus_at_release = 1'b0;
    end

    // Scaled beat of a read made ScaleLatency cycles ago
    scale_beat      = '0;
    scale_beat.beat = beat_t'($urandom());
    scale_beat.data = random_data();
    if (scale_jobs.exists(cycle - longint'(ScaleLatency))) begin
      scale_beat.valid = 1'b1;
      scale_beat.beat = scale_jobs[cycle-longint'(ScaleLatency)].beat;
      scale_beat.data = scaled(
          scale_grad[cycle-longint'(ScaleLatency)+1],
          scale_jobs[cycle-longint'(ScaleLatency)].weight,
          scale_jobs[cycle-longint'(ScaleLatency)].format
      );
      scale_jobs.delete(cycle - longint'(ScaleLatency));
      scale_grad.delete(cycle - longint'(ScaleLatency) + 1);
    end

    grad_present = present_q;

    #1;
    take = rst_n && cmd_valid && cmd_ready;
    req_accept = rst_n && req_valid && req_ready;
    pay_accept = rst_n && pay_tvalid && pay_tready;

    // The rules of the take
    stall_required = 1'b0;
    stall_allowed = 1'b0;
    if (rst_n && cmd_valid && !take) begin
      stall_allowed = 1'b1;
      if (slots_held == NumSlots) ring_full_cycles++;
      if (cmd_plan.entry.kind != KIND_NONE && model_req_credits == 0) req_credit_empty_cycles++;
      if (cmd_plan.entry.kind == KIND_UPDATE && model_pay_credits == 0) pay_credit_empty_cycles++;
      stall_required = (slots_held == NumSlots) ||
                       (cmd_plan.entry.kind != KIND_NONE && model_req_credits == 0) ||
                       (cmd_plan.entry.kind == KIND_UPDATE && model_pay_credits == 0);
    end
    if (take) begin
      if (tenant_hold) report_error("entry taken while the tenant is written");
      if (slots_held >= NumSlots) report_error("entry taken with the ring full");
      if (cmd_plan.entry.kind != KIND_NONE && model_req_credits == 0) begin
        report_error("request taken without a request credit");
      end
      if (cmd_plan.entry.kind == KIND_UPDATE && model_pay_credits == 0) begin
        report_error("update taken without a payload credit");
      end
      if (cmd_plan.entry.direction == DIR_BACKWARD) begin
        grad_take_ok = (grad_next == cmd_plan.grad_row) && grad_complete_at.exists(grad_next) &&
            (grad_complete_at[grad_next] < cycle) && (grad_next - grad_head < GradRows);
        if (!grad_take_ok) begin
          report_error($sformatf(
                       "backward entry of row %0d taken with row %0d not shown present",
                       cmd_plan.grad_row,
                       grad_next
                       ));
        end
      end
    end
    if (rst_n && cmd_valid && !take && cmd_plan.entry.direction == DIR_BACKWARD && !present_q) begin
      grad_waits++;
    end

    // Payload beat 0 only after its update was accepted
    if (pay_accept) begin
      if (pay_expected.size() > 0 && (pay_expected.size() % BeatsPerRow) == 0) begin
        if (update_accepted_at.size() == 0) begin
          report_error("payload started before its update was accepted");
        end else begin
          if (update_accepted_at[0] >= cycle) report_error("payload started with its update");
          void'(update_accepted_at.pop_front());
        end
      end
      if (pay_expected.size() > 0) begin
        if (pay_expected[0].last) begin
          delay = $urandom_range(1, pay_return_max);
          pay_returns.push_back(cycle + longint'(delay));
        end
        void'(pay_expected.pop_front());
      end
      payload_beats++;
    end

    // Request accepted: credit back later, counters in the next cycle
    ctr_row_expected    = 1'b0;
    ctr_update_expected = 1'b0;
    if (req_accept && req_expected.size() > 0) begin
      delay = $urandom_range(1, req_return_max);
      req_returns.push_back(cycle + longint'(delay));
      if (req_expected[0].opcode) begin
        update_accepted_at.push_back(cycle);
        ctr_update_expected = 1'b1;
      end else begin
        ctr_row_expected = 1'b1;
      end
      void'(req_expected.pop_front());
    end
    req_first_expected = req_accept || !req_valid;

    // Entry taken: its request, payload, and reads
    take_prev = take;
    if (take) begin
      take_prev_plan = cmd_plan;
      cmd_held       = 1'b0;
      takes++;
      case (cmd_plan.entry.kind)
        KIND_LOOKUP: lookups++;
        KIND_UPDATE: updates++;
        default:     nones++;
      endcase
      if (cmd_plan.entry.kind != KIND_NONE) begin
        req_expected.push_back('{tenant: tenant, table_id: cmd_plan.entry.table_id,
                               row: cmd_plan.entry.row, tag: tag_t'(next_tail),
                               opcode: (cmd_plan.entry.kind == KIND_UPDATE)});
      end
      if (cmd_plan.entry.kind == KIND_UPDATE) begin
        read_row   = cmd_plan.grad_row;
        reads_left = BeatsPerRow;
        for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
          pay_expected.push_back('{
                                 data:
                                 scaled
                                 (
                                     grad_data[cmd_plan.grad_row][beat_index],
                                     cmd_plan.entry.weight,
                                     cmd_plan.entry.format
                                 ),
                                 last: (beat_index == BeatsPerRow - 1), tid: tenant});
        end
      end
      if (cmd_plan.entry.direction == DIR_BACKWARD && cmd_plan.entry.last) begin
        release_due.push_back(cycle + ((cmd_plan.entry.kind == KIND_UPDATE) ? BeatsPerRow + 1 : 1));
        grad_next++;
      end
    end

    // Scale commands of this cycle, data in the next
    if (rst_n && scale.valid === 1'b1) begin
      scale_jobs[cycle] = '{beat: scale.beat, weight: scale.weight, format: scale.format};
    end

    // Credit counts as the engine keeps them, from its input registers. A
    // return that finds its count at the start value is a surplus, also in a
    // cycle with a take: it is not counted and one event follows.
    req_surplus = req_return_q && (model_req_credits == ReqCredits);
    pay_surplus = pay_return_q && (model_pay_credits == PayCredits);
    if (req_surplus) req_surplus_events++;
    if (pay_surplus) pay_surplus_events++;
    if (req_surplus && pay_surplus) both_surplus_events++;
    if (req_surplus && take && cmd_plan.entry.kind != KIND_NONE) begin
      surplus_with_take++;
    end
    surplus_expected_q = req_surplus || pay_surplus;
    if (take && cmd_plan.entry.kind != KIND_NONE) model_req_credits--;
    if (take && cmd_plan.entry.kind == KIND_UPDATE) model_pay_credits--;
    if (req_return_q && !req_surplus) model_req_credits++;
    if (pay_return_q && !pay_surplus) model_pay_credits++;
    req_return_q = rst_n && req_credit[tenant];
    pay_return_q = rst_n && Training && pay_credit[tenant];
    slots_held   = slots_held + int'(take) - int'(free_now && rst_n);

    // Gradient buffer: releases, rows arriving, next row state registered
    if (rst_n && grad_release === 1'b1) releases_held++;
    if (releases_held > 0 && !(read_open && read_row == grad_head)) begin
      grad_data.delete(grad_head);
      grad_complete_at.delete(grad_head);
      grad_head++;
      releases_held--;
    end
    if (Training && (grad_written - grad_head) < GradRows && cycle >= grad_next_start) begin
      for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
        grad_data[grad_written][beat_index] = random_data();
      end
      grad_complete_at[grad_written] = cycle + longint'($urandom_range(4, 8));
      grad_written++;
      grad_next_start = cycle + longint'($urandom_range(4, 4 + grad_gap_max));
    end
    present_q = grad_complete_at.exists(grad_next) && (grad_complete_at[grad_next] <= cycle) &&
        (grad_next - grad_head < GradRows);

    @(negedge clk);
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic set_defaults();
    entry_rate     = 80;
    hold_rate      = 3;
    free_rate      = 40;
    req_ready_rate = 70;
    pay_ready_rate = 75;
    req_return_max = 30;
    pay_return_max = 30;
    grad_gap_max   = 20;
    none_rate      = 15;
    bag_len_max    = 8;
    backward_rate  = 50;
    offer_entries  = 1'b1;
    plan_more      = 1'b1;
    quiet_credits  = 1'b0;
    surplus_rate   = 0;
  endtask

  task automatic run_phase(string label, int cycles);
    int takes_before;
    takes_before = takes;
    for (int index = 0; index < cycles; index++) step();
    $display("%s: phase %s, %0d entries taken, %0d stall cycles so far", Name, label,
             takes - takes_before, stalls);
  endtask

  // Send the entries planned, then let every slot, credit and payload
  // come back
  task automatic drain();
    plan_more      = 1'b0;
    free_rate      = 60;
    req_ready_rate = 80;
    pay_ready_rate = 80;
    for (int index = 0; index < DrainCycles; index++) begin
      step();
      if (!cmd_held && entries.size() == 0 && status.idle === 1'b1 &&
          req_expected.size() == 0 && pay_expected.size() == 0 && req_returns.size() == 0 &&
          pay_returns.size() == 0) begin
        break;
      end
    end
    if (cmd_held || entries.size() != 0 || status.idle !== 1'b1 || req_expected.size() != 0 ||
        pay_expected.size() != 0) begin
      report_error($sformatf(
                   "not drained: entry held %b, %0d planned, idle %b, %0d requests, %0d beats",
                   cmd_held,
                   entries.size(),
                   status.idle,
                   req_expected.size(),
                   pay_expected.size()
                   ));
    end
    set_defaults();
  endtask

  // Change the tenant while idle, in the wait cycle of the write
  task automatic change_tenant();
    tenant_t next_tenant;
    drain();
    offer_entries = 1'b0;
    next_tenant   = tenant_t'((int'(tenant) + 1 + $urandom_range(NumTenants - 2)) % NumTenants);
    if (status.idle !== 1'b1) report_error("not idle for the tenant write");
    hold_rate     = 100;
    quiet_credits = 1'b1;
    step();
    tenant = next_tenant;
    tenant_changes++;
    set_defaults();
    $display("%s: tenant now %0d", Name, tenant);
  endtask

  task automatic reset_models();
    entries.delete();
    cmd_held = 1'b0;
    req_expected.delete();
    pay_expected.delete();
    update_accepted_at.delete();
    req_returns.delete();
    pay_returns.delete();
    scale_jobs.delete();
    scale_grad.delete();
    grad_data.delete();
    grad_complete_at.delete();
    next_tail           = 0;
    slots_held          = 0;
    model_req_credits   = ReqCredits;
    model_pay_credits   = Training ? PayCredits : 0;
    req_return_q        = 1'b0;
    pay_return_q        = 1'b0;
    surplus_expected_q  = 1'b0;
    surplus_at_release  = 1'b0;
    take_prev           = 1'b0;
    req_first_expected  = 1'b1;
    ctr_row_expected    = 1'b0;
    ctr_update_expected = 1'b0;
    stall_required      = 1'b0;
    stall_allowed       = 1'b0;
    grad_head           = 0;
    grad_next           = 0;
    grad_written        = 0;
    backward_bags       = 0;
    present_q           = 1'b0;
    read_row            = 0;
    reads_left          = 0;
    read_open           = 1'b0;
    releases_held       = 0;
    release_due.delete();
    grad_next_start      = 0;
    releases_since_reset = 0;
  endtask

  initial begin
    set_defaults();
    reset_models();
    tenant = tenant_t'($urandom_range(NumTenants - 1));
    cmd_valid = 1'b0;
    cmd = '0;
    tenant_hold = 1'b0;
    slot_free = 1'b0;
    grad_present = 1'b0;
    scale_beat = '0;
    req_ready = 1'b0;
    req_credit = '0;
    pay_tready = 1'b0;
    pay_credit = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("%s: %0d slots, %0d tenants, %0d request and %0d payload credits", Name, NumSlots,
             NumTenants, ReqCredits, Training ? PayCredits : 0);

    run_phase("random", PhaseCycles);

    // Request credits come back slowly and run out
    req_return_max = 400;
    run_phase("request credits held", PhaseCycles);
    set_defaults();

    if (Training) begin
      pay_return_max = 400;
      backward_rate  = 90;
      run_phase("payload credits held", PhaseCycles);
      set_defaults();

      // Payload port stopped in long stretches fills the payload queue
      pay_ready_rate = 10;
      backward_rate  = 90;
      run_phase("payload port slow", PhaseCycles);
      set_defaults();

      // Gradient rows late
      grad_gap_max  = 300;
      backward_rate = 80;
      run_phase("gradient rows late", PhaseCycles);
      set_defaults();

      // One-entry backward bags back to back, everything else open
      backward_rate  = 100;
      bag_len_max    = 1;
      none_rate      = 20;
      entry_rate     = 100;
      hold_rate      = 0;
      req_ready_rate = 100;
      pay_ready_rate = 100;
      grad_gap_max   = 0;
      free_rate      = 100;
      run_phase("one-entry backward bags", PhaseCycles / 2);
      set_defaults();
    end

    // Ring full while slots are not freed
    free_rate = 1;
    req_return_max = 5;
    run_phase("ring full", PhaseCycles);
    set_defaults();

    // Request ready low in long stretches
    req_ready_rate = 5;
    run_phase("request ready rare", PhaseCycles);
    set_defaults();

    // Long bags of both directions
    bag_len_max = 60;
    run_phase("long bags", PhaseCycles);
    set_defaults();

    // Tenant writes while idle
    for (int index = 0; index < 3; index++) begin
      change_tenant();
      run_phase("after tenant write", PhaseCycles / 3);
    end

    // Credits never spent, returned while idle and under traffic
    drain();
    offer_entries = 1'b0;
    surplus_rate  = 30;
    run_phase("surplus credits while idle", PhaseCycles / 20);
    offer_entries  = 1'b1;
    entry_rate     = 100;
    hold_rate      = 0;
    req_ready_rate = 100;
    req_return_max = 2;
    pay_return_max = 2;
    surplus_rate   = 10;
    run_phase("surplus credits under traffic", PhaseCycles / 3);
    set_defaults();

    // Reset in mid-traffic, then traffic from the first cycle after it,
    // with both credits returned unspent in that cycle
    $display("%s: reset in mid-traffic", Name);
    rst_n = 1'b0;
    #1;
    reset_models();
    repeat (2) step();
    rst_n = 1'b1;
    surplus_at_release = 1'b1;
    resets++;
    run_phase("after reset", PhaseCycles);

    drain();

    if (ring_full_cycles == 0) report_error("the ring never filled");
    if (req_credit_empty_cycles == 0) report_error("request credits never ran out");
    if (Training && pay_credit_empty_cycles == 0) report_error("payload credits never ran out");
    if (Training && grad_waits == 0) report_error("no entry waited for its gradient row");
    if (Training && releases_since_reset != backward_bags) begin
      report_error(
          $sformatf(
          "%0d rows released for %0d backward bags since reset", releases_since_reset, backward_bags
          ));
    end
    if (tenant_changes != 3) report_error("tenant writes missing");
    if (req_surplus_events == 0) report_error("no request credit surplus");
    if (Training && pay_surplus_events == 0) report_error("no payload credit surplus");
    if (Training && both_surplus_events == 0) report_error("no cycle with both surpluses");
    if (surplus_with_take == 0) report_error("no surplus return in a cycle with a take");

    $display("%s: %0d entries taken: %0d lookups, %0d updates, %0d without a request", Name, takes,
             lookups, updates, nones);
    $display("%s: %0d payload beats, %0d rows released, %0d stall cycles", Name, payload_beats,
             releases, stalls);
    $display("%s: waits: ring full %0d, request credits %0d, payload credits %0d, gradient %0d",
             Name, ring_full_cycles, req_credit_empty_cycles, pay_credit_empty_cycles, grad_waits);
    $display("%s: credit surplus cycles: request %0d, payload %0d, both %0d, spent at once %0d",
             Name, req_surplus_events, pay_surplus_events, both_surplus_events,
             surplus_with_take);
    if (errors != 0) begin
      $error("%s: FAIL with %0d errors", Name, errors);
      $finish(1);
    end
    $display("%s: PASS", Name);
    $finish;
  end

endmodule

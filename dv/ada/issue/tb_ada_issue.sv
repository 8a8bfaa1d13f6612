// Adagrad issue and response test

module tb_ada_issue;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  localparam string Name = "tb_ada_issue";
  localparam int unsigned NumTenants = MaxTenants;
  localparam int unsigned ReqCredits = AdaDefaultReqCredits;
  localparam int unsigned PayCredits = AdaDefaultPayCredits;
  localparam int unsigned NumTags = 2 ** TagW;
  localparam int unsigned PhaseCycles = 6_000;
  localparam int unsigned DrainLimit = 20_000;
  localparam int unsigned MaxErrorsShown = 40;
  localparam longint WatchdogCycles = 400_000;
  localparam int unsigned LastBeat = BeatsPerRow - 1;
  localparam int unsigned StrayTimeout = 2_000;

  typedef data_t [BeatsPerRow-1:0] row_data_t;

  // One admitted request as intake hands it over, with what scale will do
  // with it: forward its payload or answer it with an own entry
  typedef struct packed {
    int unsigned serial;
    ada_kind_e   kind;
    tag_t        tag;
    table_t      table_id;
    row_t        row;
    logic        answered;
    status_e     own_status;
    row_data_t   payload;
  } entry_t;

  // A forwarded request on its way to the row port. barrier is the number
  // of forwarded requests whose responses must have come back before it
  // may be presented, because an own response was made behind them.
  typedef struct packed {
    entry_t      entry;
    int unsigned barrier;
  } forward_t;

  typedef struct packed {
    entry_t entry;
    longint ready_at;
  } scale_job_t;

  // Request held by the row server until it answers
  typedef struct packed {
    entry_t      entry;
    int unsigned update_index;
    longint      ready_at;
    logic        early;
  } pending_t;

  typedef struct packed {
    tenant_t   tid;
    logic      last;
    rsp_user_t user;
    data_t     data;
  } rsp_beat_t;

  // Beat taken on the row response port on its way to the host
  typedef struct packed {
    rsp_beat_t   beat;
    logic        stray;
    int unsigned index;
  } host_beat_t;

  typedef struct packed {
    tag_t        tag;
    status_e     status;
    int unsigned barrier;
  } own_expect_t;

  typedef struct packed {
    ada_err_e    code;
    tag_t        tag;
    int unsigned index;
    longint      earliest;
  } event_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;

  ada_flight_t                        flight;
  logic                               flight_pop;
  ada_pay_t                           pay;
  logic                               pay_free;
  ada_fwd_t                           fwd;
  ada_own_rsp_t                       own;
  logic                               own_ready;
  logic                               drained;
  tenant_t                            tenant;
  ada_issue_status_t                  issue_status;
  logic                               ctr_lookup;
  logic                               ctr_update;
  logic                               ctr_raw;
  logic                               ctr_own;
  logic                               row_req_valid;
  logic                               row_req_ready;
  tenant_t                            row_req_tenant;
  table_t                             row_req_table;
  row_t                               row_req_row;
  tag_t                               row_req_tag;
  logic                               row_req_opcode;
  logic              [NumTenants-1:0] row_req_credit;
  logic                               row_pay_tvalid;
  logic                               row_pay_tready;
  data_t                              row_pay_tdata;
  tenant_t                            row_pay_tid;
  logic                               row_pay_tlast;
  logic              [NumTenants-1:0] row_pay_credit;
  logic              [NumTenants-1:0] host_rsp_credit;
  logic              [NumTenants-1:0] row_rsp_credit;
  ada_err_evt_t                       rsp_err;
  ada_err_evt_t                       issue_err;
  logic                               ctr_row_error;
  logic                               rsp_idle;
  logic                               row_rsp_tvalid;
  logic                               row_rsp_tready;
  data_t                              row_rsp_tdata;
  tenant_t                            row_rsp_tid;
  logic                               row_rsp_tlast;
  rsp_user_t                          row_rsp_tuser;
  logic                               host_rsp_tvalid;
  logic                               host_rsp_tready;
  data_t                              host_rsp_tdata;
  tenant_t                            host_rsp_tid;
  logic                               host_rsp_tlast;
  rsp_user_t                          host_rsp_tuser;

  bzt_ada_issue #(
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) dut_issue (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flight_i         (flight),
      .flight_pop_o     (flight_pop),
      .pay_i            (pay),
      .pay_free_o       (pay_free),
      .fwd_o            (fwd),
      .own_o            (own),
      .own_ready_i      (own_ready),
      .drained_i        (drained),
      .tenant_i         (tenant),
      .issue_status_o   (issue_status),
      .ctr_lookup_o     (ctr_lookup),
      .ctr_update_o     (ctr_update),
      .ctr_raw_o        (ctr_raw),
      .ctr_own_o        (ctr_own),
      .err_o            (issue_err),
      .row_req_valid_o  (row_req_valid),
      .row_req_ready_i  (row_req_ready),
      .row_req_tenant_o (row_req_tenant),
      .row_req_table_o  (row_req_table),
      .row_req_row_o    (row_req_row),
      .row_req_tag_o    (row_req_tag),
      .row_req_opcode_o (row_req_opcode),
      .row_req_credit_i (row_req_credit),
      .row_pay_tvalid_o (row_pay_tvalid),
      .row_pay_tready_i (row_pay_tready),
      .row_pay_tdata_o  (row_pay_tdata),
      .row_pay_tid_o    (row_pay_tid),
      .row_pay_tlast_o  (row_pay_tlast),
      .row_pay_credit_i (row_pay_credit),
      .host_rsp_credit_i(host_rsp_credit),
      .row_rsp_credit_o (row_rsp_credit)
  );

  bzt_ada_rsp dut_rsp (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fwd_i            (fwd),
      .own_i            (own),
      .own_ready_o      (own_ready),
      .drained_o        (drained),
      .tenant_i         (tenant),
      .err_o            (rsp_err),
      .ctr_row_error_o  (ctr_row_error),
      .rsp_idle_o       (rsp_idle),
      .row_rsp_tvalid_i (row_rsp_tvalid),
      .row_rsp_tready_o (row_rsp_tready),
      .row_rsp_tdata_i  (row_rsp_tdata),
      .row_rsp_tid_i    (row_rsp_tid),
      .row_rsp_tlast_i  (row_rsp_tlast),
      .row_rsp_tuser_i  (row_rsp_tuser),
      .host_rsp_tvalid_o(host_rsp_tvalid),
      .host_rsp_tready_i(host_rsp_tready),
      .host_rsp_tdata_o (host_rsp_tdata),
      .host_rsp_tid_o   (host_rsp_tid),
      .host_rsp_tlast_o (host_rsp_tlast),
      .host_rsp_tuser_o (host_rsp_tuser)
  );

  always #5 clk = ~clk;

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "%s: watchdog expired after %0d cycles", Name, WatchdogCycles);
  end

  // ---------------------------------------------------------------------------
  // Knobs of the running phase, in percent or cycles
  // ---------------------------------------------------------------------------

  int          flight_rate;
  int          update_rate;
  int          answer_rate;
  int          raw_rate;
  int          scale_delay_max;
  int          scale_gap_rate;
  int          req_ready_rate;
  int          pay_ready_rate;
  int          req_return_max;
  int          pay_return_max;
  int          rsp_delay_max;
  int          rsp_error_rate;
  int          rsp_gap_rate;
  int          other_rate;
  int          stray_rate;
  int          early_rate;
  int          host_ready_rate;
  int          host_grant_rate;
  int          host_buffer;
  bit          offer_flights;
  bit          noise_credits;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  longint      cycle = 0;
  int          errors = 0;

  // Intake and scale stand-ins
  int          flight_free;
  int          scale_places;
  entry_t      decisions               [      $];
  scale_job_t  scale_jobs              [      $];
  bit          scale_busy;
  entry_t      scale_entry;
  int          scale_beat;
  bit          tag_used                [NumTags];
  int unsigned next_serial;

  // Forwarded requests, payloads and own responses
  forward_t    row_expected            [      $];
  entry_t      pay_expected            [      $];
  int          pay_beat;
  own_expect_t owns_expected           [      $];
  int unsigned forwarded;
  int unsigned own_barrier;
  bit          tag_stepped             [NumTags];

  // Row server stand-in
  int          server_req_held;
  int          server_pay_held;
  int          server_rsp_credits;
  longint      req_returns             [      $];
  longint      pay_returns             [      $];
  pending_t    pending                 [      $];
  bit          payload_done            [int unsigned];
  int unsigned updates_accepted;
  int unsigned updates_accepted_before;
  int unsigned payloads_started;
  rsp_beat_t   server_beats            [      $];
  bit          server_ours;
  bit          server_stray;
  bit          server_showing;
  int unsigned row_settled;
  int unsigned row_responses;
  bit          row_inside;
  bit          stray_wanted;
  bit          stray_with_own;
  bit          first_cycle;

  // Host stand-in and the response stream it expects
  host_beat_t  host_expected           [      $];
  bit          host_inside;
  int unsigned host_settled;
  longint      host_granted;
  longint      host_received;
  bit          host_shown_q;
  rsp_beat_t   host_shown_beat;

  // Error events due from rsp
  event_t      events_expected         [      $];

  // Credit counts as issue keeps them, and the pulses seen by its input
  // registers in the last two cycles
  int          model_req;
  int          model_pay;
  int          model_rsp;
  int          model_rsp_held          [NumTenants];
  logic        [NumTenants-1:0] grant_bits [2];
  bit          req_pulse               [      2];
  bit          pay_pulse               [      2];
  bit          grant_pulse             [      2];
  tenant_t     tenant_before           [      2];

  // Events of the cycle before
  bit          req_accept_q;
  ada_kind_e   req_accept_kind_q;
  bit          pay_accept_q;
  bit          row_req_held_q;
  bit          row_pay_held_q;
  forward_t    row_req_shown_q;
  data_t       row_pay_shown_q;

  // Statistics and the cases a run must reach
  int          lookups;
  int          updates;
  int          raws;
  int          owns;
  int          row_errors;
  int          strays;
  int          others_dropped;
  rsp_beat_t   slice_beats             [      $];
  bit          model_inside;
  bit          model_stray;
  int          strays_dropped;
  int          long_strays;
  int          strays_across_forward;
  int          forward_cycle_settles;
  int          forward_cycle_errors;
  int          payload_beats;
  int          host_beats;
  int          resets;
  int          tenant_changes;
  bit          surplus_due;
  int          surplus_events;
  int          surplus_with_send;
  int          surplus_rate;
  int          tenant_changes_with_credits;
  int          tenant_returns_with_credits;
  int          flight_full_cycles;
  int          places_full_cycles;
  int          req_credit_out_cycles;
  int          pay_credit_out_cycles;
  int          rsp_credit_out_cycles;
  int          own_waits;
  int          owns_back_to_back;
  int          own_beside_stray;
  int          row_rsp_held_cycles;
  int          req_port_held_cycles;
  int          pay_port_held_cycles;
  int          host_port_held_cycles;
  int          early_responses;
  int          saturated_cycles;
  int          full_rate_rows;
  longint      last_own_at;

  // A lone request timed from its flight entry, or an update from its beat 0
  int unsigned lone_serial;
  bit          lone_open;
  longint      lone_start;
  longint      lone_latency;

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("%s cycle %0d: %s", Name, cycle, text);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [NumTenants-1:0] tenant_bit(tenant_t value);
    logic [NumTenants-1:0] bits;
    bits = '0;
    bits[value] = 1'b1;
    return bits;
  endfunction

  function automatic logic [NumTenants-1:0] noise();
    if (!noise_credits) return '0;
    return NumTenants'($urandom()) & ~tenant_bit(tenant);
  endfunction

  function automatic string kind_name(ada_kind_e kind);
    case (kind)
      ADA_KIND_LOOKUP: return "lookup";
      ADA_KIND_STEP: return "stepped update";
      ADA_KIND_RAW: return "raw update";
      default: return "range update";
    endcase
  endfunction

  function automatic bit is_update(ada_kind_e kind);
    return kind != ADA_KIND_LOOKUP;
  endfunction

  function automatic rsp_beat_t own_beat(own_expect_t own_want);
    rsp_beat_t beat;
    beat             = '0;
    beat.tid         = tenant;
    beat.last        = 1'b1;
    beat.user.tag    = own_want.tag;
    beat.user.opcode = OP_UPDATE;
    beat.user.status = own_want.status;
    return beat;
  endfunction

  function automatic string beat_text(rsp_beat_t beat);
    return $sformatf(
        "tid %0d last %0d tag %0d opcode %0d status %0d data %h",
        beat.tid,
        beat.last,
        beat.user.tag,
        beat.user.opcode,
        beat.user.status,
        beat.data[63:0]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the outputs of this cycle
  // ---------------------------------------------------------------------------

  // Issue's decisions, seen on fwd_o and own_o in the cycle after they are
  // made, against the admission order and the units of scale
  task automatic check_decisions();
    entry_t      entry;
    own_expect_t own_want;

    if (fwd.valid === 1'b1 && own.valid === 1'b1)
      report_error("request forwarded and answered at once");
    if (flight_pop !== (fwd.valid || own.valid)) begin
      report_error($sformatf(
                   "flight pop %b with forward %b own %b", flight_pop, fwd.valid, own.valid));
    end
    if (ctr_own !== own.valid) report_error("own response counter differs from own_o");

    if (fwd.valid === 1'b1) begin
      if (decisions.size() == 0) begin
        report_error("request forwarded with no flight entry");
      end else begin
        entry = decisions.pop_front();
        if (entry.answered) begin
          report_error(
              $sformatf(
              "%s tag %0d forwarded, but scale answered it", kind_name(entry.kind), entry.tag));
        end
        if (fwd.tag !== entry.tag || fwd.stepped !== (entry.kind == ADA_KIND_STEP)) begin
          report_error($sformatf(
                       "forward tag %0d stepped %b, expected %s tag %0d",
                       fwd.tag,
                       fwd.stepped,
                       kind_name(
                           entry.kind
                       ),
                       entry.tag
                       ));
        end
        row_expected.push_back('{entry: entry, barrier: own_barrier});
        if (is_update(entry.kind)) pay_expected.push_back(entry);
        tag_stepped[entry.tag] = (entry.kind == ADA_KIND_STEP);
        forwarded++;
      end
    end

    if (own.valid === 1'b1) begin
      if (decisions.size() == 0) begin
        report_error("own response with no flight entry");
      end else begin
        entry = decisions.pop_front();
        if (!entry.answered) begin
          report_error(
              $sformatf(
              "own response for %s tag %0d, which scale forwarded", kind_name(entry.kind), entry.tag
              ));
        end
        if (own.tag !== entry.tag || own.status !== entry.own_status) begin
          report_error($sformatf(
                       "own response tag %0d status %0d, expected tag %0d status %0d",
                       own.tag,
                       own.status,
                       entry.tag,
                       entry.own_status
                       ));
        end
        // The fence: every request forwarded before has had its response
        if (row_settled != forwarded) begin
          report_error(
              $sformatf(
              "own response with %0d of %0d forwarded requests answered", row_settled, forwarded));
        end
        own_want = '{tag: entry.tag, status: entry.own_status, barrier: forwarded};
        owns_expected.push_back(own_want);
        own_barrier = forwarded;
        owns++;
        if (cycle - last_own_at <= 3) owns_back_to_back++;
        last_own_at = cycle;
      end
    end
  endtask

  // Credit counts and status, from the pulses and the decisions
  task automatic check_status();
    bit send;
    bit send_update;
    bit spend;
    bit idle_expected;

    send = (fwd.valid === 1'b1);
    send_update = send && (row_expected.size() > 0) &&
        is_update(row_expected[row_expected.size()-1].entry.kind);
    spend = send || (own.valid === 1'b1);

    // A return that finds the count at its start value is a surplus,
    // logged in the cycle in which the count would have shown it, and not
    // counted
    surplus_due = (req_pulse[1] && model_req == int'(ReqCredits)) ||
                  (pay_pulse[1] && model_pay == int'(PayCredits));
    if (issue_err.valid !== surplus_due) begin
      report_error($sformatf("credit surplus event %b, expected %b", issue_err.valid, surplus_due));
    end
    if (issue_err.valid === 1'b1 && (issue_err.code !== ADA_ERR_CREDIT_SURPLUS || issue_err.tag !== '0 ||
                                     issue_err.table_id !== '0 || issue_err.row !== '0)) begin
      report_error($sformatf("credit surplus event with code %0d", issue_err.code));
    end
    if (surplus_due) surplus_events++;
    if (surplus_due && send) surplus_with_send++;
    if (req_pulse[1] && model_req != int'(ReqCredits)) model_req++;
    if (send) model_req--;
    if (pay_pulse[1] && model_pay != int'(PayCredits)) model_pay++;
    if (send_update) model_pay--;
    // Every tenant counts its own grants, and only the tenant served spends
    for (int other = 0; other < NumTenants; other++) begin
      if (spend && tenant_t'(other) == tenant) model_rsp_held[other]--;
      else if (grant_bits[1][other] && model_rsp_held[other] != int'(AdaRspCreditMax))
        model_rsp_held[other]++;
      if (spend && tenant_t'(other) == tenant && grant_bits[1][other]) model_rsp_held[other]++;
      if (model_rsp_held[other] < 0) report_error($sformatf("tenant %0d response credits below zero", other));
    end
    model_rsp = model_rsp_held[tenant_before[0]];

    if (int'(issue_status.req_credits) != model_req || int'(issue_status.pay_credits) != model_pay ||
        int'(issue_status.rsp_credits) != model_rsp) begin
      report_error($sformatf(
                   "status credits %0d %0d %0d, expected %0d %0d %0d",
                   issue_status.req_credits,
                   issue_status.pay_credits,
                   issue_status.rsp_credits,
                   model_req,
                   model_pay,
                   model_rsp,
                   host_granted,
                   host_received,
                   host_buffer
                   ));
    end
    if (model_req < 0 || model_pay < 0 || model_rsp < 0)
      report_error("a credit count went below zero");

    // Idle may only be shown when nothing is held
    idle_expected = (decisions.size() == 0) &&
                    (flight_free + int'(flight_pop === 1'b1) == int'(AdaFlightDepth)) &&
                    (scale_places + int'(pay_free === 1'b1) == int'(AdaPayQueueBeats)) && !scale_busy &&
                    (model_req == int'(ReqCredits)) && (model_pay == int'(PayCredits)) &&
                    (row_expected.size() == 0) && (pay_expected.size() == 0);
    if (issue_status.idle === 1'b1 && !idle_expected)
      report_error("issue idle while it holds work");
    if (rsp_idle === 1'b1 && row_settled + int'(fwd.valid === 1'b1) != forwarded) begin
      report_error("rsp idle while a response is owed");
    end

    if (model_req == 0) req_credit_out_cycles++;
    if (model_pay == 0) pay_credit_out_cycles++;
    if (model_rsp == 0 && decisions.size() > 0) rsp_credit_out_cycles++;
    if (model_rsp == int'(AdaRspCreditMax)) saturated_cycles++;
  endtask

  // Row request and payload ports, the response credits and the counters
  task automatic check_row_side();
    forward_t want;
    entry_t   update;
    data_t    want_data;

    if (row_req_valid === 1'b1) begin
      if (row_expected.size() == 0) begin
        report_error("row request with none forwarded");
      end else begin
        want = row_expected[0];
        if (row_req_tenant !== tenant || row_req_table !== want.entry.table_id ||
            row_req_row !== want.entry.row || row_req_tag !== want.entry.tag ||
            row_req_opcode !== is_update(
                want.entry.kind
            )) begin
          report_error($sformatf(
                       "row request tenant %0d table %0d row %0h tag %0d opcode %b, expected %s tag %0d",
                       row_req_tenant,
                       row_req_table,
                       row_req_row,
                       row_req_tag,
                       row_req_opcode,
                       kind_name(
                           want.entry.kind
                       ),
                       want.entry.tag
                       ));
        end
        if (row_settled < want.barrier) begin
          report_error($sformatf(
                       "row request tag %0d sent with %0d of %0d responses ahead of an own response back",
                       want.entry.tag,
                       row_settled,
                       want.barrier
                       ));
        end
        if (lone_open && !row_req_held_q && want.entry.serial == lone_serial) begin
          lone_latency = cycle - lone_start;
          lone_open = 1'b0;
        end
        if (row_req_held_q && row_req_shown_q != want)
          report_error("row request changed while held");
      end
    end else if (row_req_valid !== 1'b0) begin
      report_error("row request valid unknown");
    end else if (row_req_held_q) begin
      report_error("row request withdrawn while held");
    end

    if (row_rsp_credit !== (req_accept_q ? tenant_bit(tenant) : '0)) begin
      report_error($sformatf("row response credit %b after accept %b", row_rsp_credit, req_accept_q
                   ));
    end
    if (row_rsp_credit === tenant_bit(tenant)) server_rsp_credits++;

    if (ctr_lookup !== (req_accept_q && req_accept_kind_q == ADA_KIND_LOOKUP) ||
        ctr_update !== (req_accept_q && req_accept_kind_q == ADA_KIND_STEP) ||
        ctr_raw !== (req_accept_q && req_accept_kind_q == ADA_KIND_RAW)) begin
      report_error($sformatf(
                   "counters lookup %b update %b raw %b after accept %b of a %s",
                   ctr_lookup,
                   ctr_update,
                   ctr_raw,
                   req_accept_q,
                   kind_name(
                       req_accept_kind_q
                   )
                   ));
    end

    if (row_pay_tvalid === 1'b1) begin
      if (pay_expected.size() == 0) begin
        report_error("payload beat with no update forwarded");
      end else begin
        update    = pay_expected[0];
        want_data = update.payload[pay_beat];
        if (row_pay_tdata !== want_data || row_pay_tid !== tenant ||
            row_pay_tlast !== (pay_beat == LastBeat)) begin
          report_error($sformatf(
                       "payload beat %0d of tag %0d: tid %0d last %b, data %s",
                       pay_beat,
                       update.tag,
                       row_pay_tid,
                       row_pay_tlast,
                       (row_pay_tdata === want_data) ? "right" : "wrong"
                       ));
        end
        if (row_pay_held_q && row_pay_shown_q !== row_pay_tdata) begin
          report_error("payload beat changed while held");
        end
      end
    end else if (row_pay_tvalid !== 1'b0) begin
      report_error("payload valid unknown");
    end else if (row_pay_held_q) begin
      report_error("payload beat withdrawn while held");
    end

    if (pay_free !== (pay_accept_q || own.valid)) begin
      report_error($sformatf(
                   "payload place free %b after a beat %b or own response %b",
                   pay_free,
                   pay_accept_q,
                   own.valid
                   ));
    end
  endtask

  // Error events of rsp: in order, no earlier than two cycles after the last
  // beat on the row port, and out by the time that beat reaches the host port
  task automatic check_events();
    event_t want;
    bit     row_code;

    row_code = (rsp_err.code == ADA_ERR_ROW_POISON) || (rsp_err.code == ADA_ERR_ROW_DECERR);
    if (ctr_row_error !== (rsp_err.valid && row_code)) begin
      report_error(
          $sformatf(
          "row error count %b with event %b code %0d", ctr_row_error, rsp_err.valid, rsp_err.code));
    end
    if (rsp_err.valid === 1'b1) begin
      if (events_expected.size() == 0) begin
        report_error($sformatf("error event %0d tag %0d not expected", rsp_err.code, rsp_err.tag));
      end else begin
        want = events_expected.pop_front();
        if (rsp_err.code !== want.code || rsp_err.tag !== want.tag || rsp_err.table_id !== '0 ||
            rsp_err.row !== '0) begin
          report_error($sformatf(
                       "error event %0d tag %0d, expected %0d tag %0d",
                       rsp_err.code,
                       rsp_err.tag,
                       want.code,
                       want.tag
                       ));
        end
        if (cycle < want.earliest) report_error("error event before its response reached rsp");
        if (rsp_err.code == ADA_ERR_RSP_STRAY) strays++;
        else row_errors++;
      end
    end else if (rsp_err.valid !== 1'b0) begin
      report_error("error event valid unknown");
    end
  endtask

  // Host response port: the row server's beats in their order, and each own
  // response after the responses to every request forwarded before it and
  // ahead of any later one. A stray may pass an own response.
  task automatic check_host_beat();
    rsp_beat_t   seen;
    rsp_beat_t   want;
    own_expect_t own_want;
    host_beat_t  front;
    bit          own_due;
    bit          take_own;

    if (host_rsp_tvalid !== 1'b1) begin
      if (host_rsp_tvalid !== 1'b0) report_error("host response valid unknown");
      if (host_shown_q) report_error("host response withdrawn while held");
      return;
    end
    seen = '{
        tid: host_rsp_tid,
        last: host_rsp_tlast,
        user: host_rsp_tuser,
        data: host_rsp_tdata
    };
    if (host_shown_q && seen !== host_shown_beat) report_error("host response changed while held");

    own_due = (owns_expected.size() > 0) && !host_inside &&
              (host_settled >= owns_expected[0].barrier);
    take_own = own_due;
    if (own_due && host_expected.size() > 0 && host_expected[0].stray &&
        seen === host_expected[0].beat) begin
      take_own = 1'b0;
    end

    if (take_own) begin
      want = own_beat(owns_expected[0]);
      if (seen !== want)
        report_error($sformatf("host beat %s, expected own %s", beat_text(seen), beat_text(want)));
    end else if (host_expected.size() == 0) begin
      report_error($sformatf("host beat %s with none expected", beat_text(seen)));
    end else begin
      front = host_expected[0];
      if (seen !== front.beat) begin
        report_error($sformatf(
                     "host beat %s, expected %s%s",
                     beat_text(
                         seen
                     ),
                     beat_text(
                         front.beat
                     ),
                     own_due ? " or an own response" : ""
                     ));
      end
      // Its event, if any, is out by now
      if (seen.last && events_expected.size() > 0 && events_expected[0].index <= front.index) begin
        report_error($sformatf("error event of response %0d late", front.index));
      end
    end
  endtask

  task automatic take_host_beat();
    own_expect_t own_want;
    host_beat_t  front;
    bit          own_due;

    own_due = (owns_expected.size() > 0) && !host_inside &&
              (host_settled >= owns_expected[0].barrier);
    host_beats++;
    if (own_due && !(host_expected.size() > 0 && host_expected[0].stray &&
                     host_shown_beat === host_expected[0].beat)) begin
      own_want = owns_expected.pop_front();
      tag_used[own_want.tag] = 1'b0;
      host_received++;
    end else if (host_expected.size() > 0) begin
      front = host_expected.pop_front();
      host_inside = !front.beat.last;
      if (front.beat.last && !front.stray) begin
        host_settled++;
        host_received++;
        tag_used[front.beat.user.tag] = 1'b0;
      end
    end
    if (host_received > host_granted) report_error("more responses than response credits granted");
  endtask

  // ---------------------------------------------------------------------------
  // Stand-ins driven each cycle
  // ---------------------------------------------------------------------------

  // Intake: admitted requests in order, within the free flight entries.
  // Tags of requests not yet answered to the host are kept distinct.
  task automatic drive_flight();
    entry_t entry;
    int     tag_pick;
    int     pick;

    flight = '0;
    flight.kind = ada_kind_e'($urandom_range(3));
    flight.tag = tag_t'($urandom());
    flight.table_id = table_t'($urandom());
    flight.row = row_t'($urandom());
    if (!rst_n || !offer_flights || flight_free == 0 || $urandom_range(99) >= flight_rate) return;

    tag_pick = -1;
    for (int attempt = 0; attempt < 8 && tag_pick < 0; attempt++) begin
      pick = $urandom_range(NumTags - 1);
      if (!tag_used[pick]) tag_pick = pick;
    end
    if (tag_pick < 0) return;

    entry = '0;
    entry.serial = next_serial++;
    entry.tag = tag_t'(tag_pick);
    entry.table_id = table_t'($urandom());
    entry.row = row_t'($urandom());
    entry.own_status = ST_OKAY;
    if ($urandom_range(99) < update_rate) begin
      if ($urandom_range(99) < answer_rate) begin
        entry.answered = 1'b1;
        if ($urandom_range(1) == 0) begin
          entry.kind = ADA_KIND_RANGE;
          entry.own_status = ST_DECERR;
        end else begin
          entry.kind = ADA_KIND_STEP;
          entry.own_status = ST_POISON;
        end
      end else begin
        entry.kind = ($urandom_range(99) < raw_rate) ? ADA_KIND_RAW : ADA_KIND_STEP;
        for (int beat = 0; beat < BeatsPerRow; beat++) entry.payload[beat] = random_data();
      end
      scale_jobs.push_back('{entry: entry, ready_at: cycle + 1 + $urandom_range(scale_delay_max)
                           });
      if (entry.kind == ADA_KIND_RAW) raws++;
      else updates++;
    end else begin
      entry.kind = ADA_KIND_LOOKUP;
      lookups++;
    end
    tag_used[entry.tag] = 1'b1;
    decisions.push_back(entry);
    flight_free--;

    flight.valid = 1'b1;
    flight.kind = entry.kind;
    flight.tag = entry.tag;
    flight.table_id = entry.table_id;
    flight.row = entry.row;
  endtask

  // Scale: the oldest update once it is ready and its places are free,
  // four beats for a forwarded row and one own entry for an answered one
  task automatic drive_scale();
    int need;

    pay = '0;
    pay.data = random_data();
    pay.beat = beat_t'($urandom());
    pay.status = status_e'($urandom_range(2));
    if (!rst_n) return;

    if (!scale_busy && scale_jobs.size() > 0 && scale_jobs[0].ready_at <= cycle) begin
      need = scale_jobs[0].entry.answered ? 1 : int'(BeatsPerRow);
      if (scale_places >= need) begin
        scale_entry = scale_jobs.pop_front().entry;
        scale_places -= need;
        scale_busy = 1'b1;
        scale_beat = 0;
      end else begin
        places_full_cycles++;
      end
    end
    if (!scale_busy) return;
    if (scale_beat != 0 && $urandom_range(99) < scale_gap_rate) return;

    pay.valid = 1'b1;
    if (scale_entry.answered) begin
      pay.own    = 1'b1;
      pay.status = scale_entry.own_status;
      pay.beat   = '0;
      scale_busy = 1'b0;
    end else begin
      pay.own    = 1'b0;
      pay.status = ST_OKAY;
      if (scale_beat == 0 && lone_open && scale_entry.serial == lone_serial) lone_start = cycle;
      pay.beat = beat_t'(scale_beat);
      pay.data = scale_entry.payload[scale_beat];
      scale_beat++;
      if (scale_beat == BeatsPerRow) scale_busy = 1'b0;
    end
  endtask

  // Row server: credit returns, readies and responses. Responses come in
  // any order, each paid with a response credit that issue granted, and
  // beats of another tenant and strays come between them.
  task automatic drive_row_server();
    int        eligible[$];
    int        choice;
    pending_t  job;
    rsp_beat_t beat;
    int        length;
    status_e   status;

    row_req_ready  = ($urandom_range(99) < req_ready_rate);
    row_pay_tready = ($urandom_range(99) < pay_ready_rate);

    row_req_credit = noise();
    if (req_returns.size() > 0 && req_returns[0] <= cycle) begin
      void'(req_returns.pop_front());
      row_req_credit |= tenant_bit(tenant);
      server_req_held--;
    end
    row_pay_credit = noise();
    if (pay_returns.size() > 0 && pay_returns[0] <= cycle) begin
      void'(pay_returns.pop_front());
      row_pay_credit |= tenant_bit(tenant);
      server_pay_held--;
    end
    // A row server returning credits it never took, only while it holds
    // none, so that the engine's counts are at their start values
    if (server_req_held == 0 && req_returns.size() == 0 && $urandom_range(99) < surplus_rate) begin
      row_req_credit |= tenant_bit(tenant);
    end
    if (server_pay_held == 0 && pay_returns.size() == 0 && $urandom_range(99) < surplus_rate) begin
      row_pay_credit |= tenant_bit(tenant);
    end
    if (!rst_n) begin
      row_req_credit = '0;
      row_pay_credit = '0;
    end

    // Start a response when none is being shown
    if (rst_n && server_beats.size() == 0) begin
      eligible.delete();
      foreach (pending[index]) begin
        if (pending[index].ready_at <= cycle && (!is_update(
                pending[index].entry.kind
            ) || pending[index].early || payload_done.exists(
                pending[index].update_index
            ))) begin
          eligible.push_back(index);
        end
      end
      if ((stray_wanted && pending.size() == 0 && row_expected.size() == 0 &&
           row_settled == forwarded && slice_beats.size() == 0 && !row_inside &&
           (stray_with_own || owns_expected.size() == 0) && !decisions_forward_left()) ||
          (row_settled == forwarded && slice_beats.size() == 0 && !row_inside &&
           $urandom_range(99) < stray_rate)) begin
        // A stray may still meet a forward on its way, so it takes a tag that
        // no request holds
        stray_wanted = 1'b0;
        server_ours = 1'b1;
        server_stray = 1'b1;
        length = ($urandom_range(1) == 0) ? 1 : int'(BeatsPerRow);
        status = status_e'($urandom_range(3));
        for (int index = 0; index < length; index++) begin
          beat = '0;
          beat.tid = tenant;
          beat.last = (index == length - 1);
          beat.user.tag = tag_t'($urandom());
          beat.user.opcode = opcode_e'($urandom_range(1));
          beat.user.status = status;
          beat.data = random_data();
          server_beats.push_back(beat);
        end
        for (int tag = 0; tag < NumTags; tag++) begin
          if (!tag_used[(int'(server_beats[0].user.tag) + tag) % NumTags]) begin
            server_beats[0].user.tag = tag_t'((int'(server_beats[0].user.tag) + tag) % NumTags);
            break;
          end
        end
        for (int index = 0; index < length; index++)
        server_beats[index].user.tag = server_beats[0].user.tag;
      end else if ($urandom_range(99) < other_rate) begin
        server_ours = 1'b0;
        server_stray = 1'b0;
        length = $urandom_range(1, BeatsPerRow);
        for (int index = 0; index < length; index++) begin
          beat = '0;
          beat.tid = tenant_t'((int'(tenant) + 1 + $urandom_range(NumTenants - 2)) % NumTenants);
          beat.last = (index == length - 1);
          beat.user = rsp_user_t'($urandom());
          beat.data = random_data();
          server_beats.push_back(beat);
        end
        others_dropped++;
      end else if (eligible.size() > 0 && server_rsp_credits > 0) begin
        choice = eligible[$urandom_range(eligible.size()-1)];
        job = pending[choice];
        pending.delete(choice);
        server_rsp_credits--;
        server_ours  = 1'b1;
        server_stray = 1'b0;
        if (job.early && is_update(job.entry.kind) && !payload_done.exists(job.update_index)) begin
          early_responses++;
        end
        status = ST_OKAY;
        if ($urandom_range(99) < rsp_error_rate) status = status_e'($urandom_range(1, 3));
        length = is_update(job.entry.kind) ? 1 : int'(BeatsPerRow);
        for (int index = 0; index < length; index++) begin
          beat = '0;
          beat.tid = tenant;
          beat.last = (index == length - 1);
          beat.user.tag = job.entry.tag;
          beat.user.opcode = is_update(job.entry.kind) ? OP_UPDATE : OP_LOOKUP;
          beat.user.status = status;
          beat.data = is_update(job.entry.kind) ? '0 : random_data();
          server_beats.push_back(beat);
        end
      end
    end

    // Show the head beat, with gaps between beats while nothing is shown
    if (!server_showing && server_beats.size() > 0 && $urandom_range(99) >= rsp_gap_rate) begin
      server_showing = 1'b1;
    end
    row_rsp_tvalid = rst_n && server_showing;
    beat = '0;
    beat.tid = tenant_t'($urandom());
    beat.user = rsp_user_t'($urandom());
    beat.data = random_data();
    if (server_beats.size() > 0) beat = server_beats[0];
    row_rsp_tdata = beat.data;
    row_rsp_tid   = beat.tid;
    row_rsp_tlast = beat.last;
    row_rsp_tuser = beat.user;

    // A beat in the first cycle after reset, which must not be taken
    if (first_cycle) begin
      row_rsp_tvalid = 1'b1;
      row_rsp_tid    = tenant;
      row_rsp_tlast  = 1'b1;
    end
  endtask

  function automatic bit stray_in_flight();
    if (server_stray && server_beats.size() > 0) return 1'b1;
    if (slice_beats.size() > 0 || model_stray) return 1'b1;
    foreach (host_expected[index]) if (host_expected[index].stray) return 1'b1;
    return 1'b0;
  endfunction

  // Whether a request left in the decisions will still be forwarded
  function automatic bit decisions_forward_left();
    foreach (decisions[index]) if (!decisions[index].answered) return 1'b1;
    return 1'b0;
  endfunction

  // Host: response credits up to its buffer, and its ready
  task automatic drive_host();
    host_rsp_tready = ($urandom_range(99) < host_ready_rate);
    host_rsp_credit = noise();
    if (rst_n && (host_granted - host_received) < longint'(host_buffer) && $urandom_range(
            99
        ) < host_grant_rate) begin
      host_rsp_credit |= tenant_bit(tenant);
      host_granted++;
    end
    if (!rst_n) host_rsp_credit = '0;
    // A grant in the first cycle after reset, which is counted
    if (first_cycle) begin
      host_rsp_credit = tenant_bit(tenant);
      host_granted++;
    end
  endtask

  // A beat leaves the input slice, and beats of another tenant are dropped. A response whose first beat
  // leaves while nothing is owed is a stray, dropped whole and logged at its
  // last beat. Forwards of this cycle count as owed and as the last forward
  // of their tag, and check_decisions has counted them already.
  task automatic classify_beat();
    rsp_beat_t beat;
    bit        first;
    bit        stepped;

    if (slice_beats.size() == 0) begin
      report_error("a beat left the response input slice with none taken");
      return;
    end
    beat  = slice_beats.pop_front();
    if (beat.tid != tenant) return;
    first = !model_inside && !model_stray;
    if (model_stray || (first && row_settled == forwarded)) begin
      model_stray = !beat.last;
      if (fwd.valid === 1'b1) strays_across_forward++;
      if (owns_expected.size() > 0) own_beside_stray++;
      if (beat.last) begin
        events_expected.push_back('{code: ADA_ERR_RSP_STRAY, tag: beat.user.tag,
                                  index: row_responses, earliest: cycle + 1});
        strays_dropped++;
        if (!first) long_strays++;
        row_responses++;
      end
      return;
    end
    host_expected.push_back('{beat: beat, stray: 1'b0, index: row_responses});
    model_inside = !beat.last;
    if (beat.last) begin
      // A response settling the forward of its own cycle takes the forwarded
      // request's stepped bit
      stepped = tag_stepped[beat.user.tag];
      if (row_settled + 1 == forwarded && fwd.valid === 1'b1) begin
        forward_cycle_settles++;
        stepped = tag_stepped[fwd.tag];
        if (beat.user.status != ST_OKAY && stepped) forward_cycle_errors++;
      end
      row_settled++;
      if (beat.user.status != ST_OKAY && stepped) begin
        events_expected.push_back(
            '{
            code: (beat.user.status == ST_POISON) ? ADA_ERR_ROW_POISON : ADA_ERR_ROW_DECERR,
            tag: beat.user.tag, index: row_responses, earliest: cycle + 1});
      end
      row_responses++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  task automatic step();
    bit        req_accept;
    bit        pay_accept;
    bit        row_rsp_accept;
    bit        slice_exit;
    bit        host_accept;
    bit        pop_seen;
    bit        free_seen;
    pending_t  job;
    rsp_beat_t beat;
    forward_t  front;

    // Outputs of this cycle
    pop_seen  = 1'b0;
    free_seen = 1'b0;
    if (rst_n) begin
      check_decisions();
      check_status();
      check_row_side();
      check_events();
      check_host_beat();
      pop_seen  = (flight_pop === 1'b1);
      free_seen = (pay_free === 1'b1);
      if (first_cycle && row_rsp_tready !== 1'b0)
        report_error("row response ready in the first cycle after reset");
    end

    // Inputs of this cycle
    drive_flight();
    drive_scale();
    drive_row_server();
    drive_host();

    // Entries and places freed now are used from the next cycle
    if (pop_seen) flight_free++;
    if (free_seen) scale_places++;
    if (flight_free > int'(AdaFlightDepth)) report_error("more flight entries popped than pushed");
    if (scale_places > int'(AdaPayQueueBeats)) report_error("more payload places freed than used");
    if (flight_free == 0) flight_full_cycles++;

    #1;
    req_accept     = rst_n && (row_req_valid === 1'b1) && row_req_ready;
    pay_accept     = rst_n && (row_pay_tvalid === 1'b1) && row_pay_tready;
    row_rsp_accept = rst_n && row_rsp_tvalid && (row_rsp_tready === 1'b1);
    // The unit decides what a response is when its beats leave the input
    // slice, so time the model by that slice's handshake
    slice_exit     = rst_n && (dut_rsp.in_valid === 1'b1) && (dut_rsp.in_take === 1'b1);
    host_accept    = rst_n && (host_rsp_tvalid === 1'b1) && host_rsp_tready;

    if (rst_n && row_req_valid === 1'b1 && !row_req_ready) req_port_held_cycles++;
    if (rst_n && row_pay_tvalid === 1'b1 && !row_pay_tready) pay_port_held_cycles++;
    if (rst_n && host_rsp_tvalid === 1'b1 && !host_rsp_tready) host_port_held_cycles++;
    if (rst_n && row_rsp_tvalid && row_rsp_tready !== 1'b1 && !first_cycle) row_rsp_held_cycles++;

    // Row request taken: the server holds its credits and will answer it
    updates_accepted_before = updates_accepted;
    req_accept_q = req_accept;
    if (req_accept && row_expected.size() > 0) begin
      front = row_expected.pop_front();
      req_accept_kind_q = front.entry.kind;
      if (server_req_held >= int'(ReqCredits))
        report_error("row request beyond the request credits");
      server_req_held++;
      req_returns.push_back(cycle + 1 + $urandom_range(req_return_max));
      job = '0;
      job.entry = front.entry;
      job.ready_at = cycle + 1 + $urandom_range(rsp_delay_max);
      if (is_update(front.entry.kind)) begin
        if (server_pay_held >= int'(PayCredits)) report_error("update beyond the payload credits");
        server_pay_held++;
        job.update_index = updates_accepted++;
        job.early = ($urandom_range(99) < early_rate);
      end
      pending.push_back(job);
    end

    // Payload beat taken: beat 0 only after its request, credit after beat 3
    pay_accept_q = pay_accept;
    if (pay_accept && pay_expected.size() > 0) begin
      if (pay_beat == 0) begin
        if (payloads_started >= updates_accepted_before) begin
          report_error("payload started before its update was accepted");
        end
        payloads_started++;
      end
      payload_beats++;
      pay_beat++;
      if (pay_beat == BeatsPerRow) begin
        pay_beat = 0;
        void'(pay_expected.pop_front());
        payload_done[payloads_started-1] = 1'b1;
        pay_returns.push_back(cycle + 1 + $urandom_range(pay_return_max));
      end
    end

    // Row response beat taken: ours go to the host, and each response
    // settles at its last beat
    if (row_rsp_accept) begin
      beat = server_beats.pop_front();
      server_showing = 1'b0;
      slice_beats.push_back(beat);
      if (server_ours) row_inside = !beat.last;
    end

    if (slice_exit) classify_beat();

    host_shown_beat = '{
        tid: host_rsp_tid,
        last: host_rsp_tlast,
        user: host_rsp_tuser,
        data: host_rsp_tdata
    };
    if (host_accept) take_host_beat();
    host_shown_q   = rst_n && (host_rsp_tvalid === 1'b1) && !host_rsp_tready;
    row_req_held_q = rst_n && (row_req_valid === 1'b1) && !row_req_ready;
    if (row_req_held_q && row_expected.size() > 0) row_req_shown_q = row_expected[0];
    row_pay_held_q   = rst_n && (row_pay_tvalid === 1'b1) && !row_pay_tready;
    row_pay_shown_q  = row_pay_tdata;

    // Pulses reach the counts two cycles later
    req_pulse[1]     = req_pulse[0];
    req_pulse[0]     = rst_n && row_req_credit[tenant];
    pay_pulse[1]     = pay_pulse[0];
    pay_pulse[0]     = rst_n && row_pay_credit[tenant];
    grant_pulse[1]   = grant_pulse[0];
    grant_pulse[0]   = rst_n && host_rsp_credit[tenant];
    grant_bits[1]    = grant_bits[0];
    grant_bits[0]    = rst_n ? host_rsp_credit : '0;
    tenant_before[1] = tenant_before[0];
    tenant_before[0] = tenant;

    first_cycle      = 1'b0;
    @(negedge clk);
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic set_defaults();
    flight_rate     = 25;
    update_rate     = 55;
    answer_rate     = 8;
    raw_rate        = 30;
    scale_delay_max = 40;
    scale_gap_rate  = 20;
    req_ready_rate  = 80;
    pay_ready_rate  = 80;
    req_return_max  = 30;
    pay_return_max  = 30;
    rsp_delay_max   = 40;
    rsp_error_rate  = 15;
    rsp_gap_rate    = 20;
    other_rate      = 5;
    stray_rate      = 3;
    early_rate      = 5;
    host_ready_rate = 80;
    host_grant_rate = 60;
    host_buffer     = 40;
    offer_flights   = 1'b1;
    noise_credits   = 1'b1;
  endtask

  task automatic run_phase(string label, int cycles);
    int unsigned forwarded_before;
    int          owns_before;
    forwarded_before = forwarded;
    owns_before = owns;
    for (int index = 0; index < cycles; index++) step();
    $display("%s: phase %s, %0d forwarded, %0d own responses, %0d errors so far", Name, label,
             forwarded - forwarded_before, owns - owns_before, errors);
  endtask

  // Stop intake, let every request, payload, response and credit come back
  task automatic drain();
    offer_flights   = 1'b0;
    req_ready_rate  = 90;
    pay_ready_rate  = 90;
    host_ready_rate = 90;
    host_grant_rate = 80;
    other_rate      = 0;
    stray_rate      = 0;
    for (int index = 0; index < DrainLimit; index++) begin
      step();
      if (decisions.size() == 0 && scale_jobs.size() == 0 && !scale_busy && pending.size() == 0 &&
          server_beats.size() == 0 && host_expected.size() == 0 && owns_expected.size() == 0 &&
          req_returns.size() == 0 && pay_returns.size() == 0 && events_expected.size() == 0 &&
          issue_status.idle === 1'b1 && rsp_idle === 1'b1 && model_pay == int'(PayCredits) &&
          model_req == int'(ReqCredits) && scale_places == int'(AdaPayQueueBeats) &&
          flight_free == int'(AdaFlightDepth)) begin
        break;
      end
    end
    if (decisions.size() != 0 || pending.size() != 0 || host_expected.size() != 0 ||
        owns_expected.size() != 0 || events_expected.size() != 0 || issue_status.idle !== 1'b1 ||
        rsp_idle !== 1'b1 || scale_places != int'(AdaPayQueueBeats) ||
        flight_free != int'(AdaFlightDepth)) begin
      report_error($sformatf(
                   {
                     "not drained: %0d decisions, %0d at the server, %0d host beats, ",
                     "%0d own responses, %0d events, idle %b %b, places %0d, flight %0d, ",
                     "credits %0d %0d %0d, host %0d %0d %0d"
                   },
                   decisions.size(),
                   pending.size(),
                   host_expected.size(),
                   owns_expected.size(),
                   events_expected.size(),
                   issue_status.idle,
                   rsp_idle,
                   scale_places,
                   flight_free,
                   model_req,
                   model_pay,
                   model_rsp,
                   host_granted,
                   host_received,
                   host_buffer
                   ));
    end
    set_defaults();
  endtask

  // Send a stray response while nothing is owed, optionally beside an own
  // response
  task automatic stray_window(bit with_own);
    offer_flights  = 1'b0;
    stray_wanted   = 1'b1;
    stray_with_own = with_own;
    for (int index = 0; index < StrayTimeout && stray_wanted; index++) step();
    if (stray_wanted) report_error("no window for a stray response");
    stray_wanted = 1'b0;
    // Keep requests back until the stray has reached the host
    for (int index = 0; index < StrayTimeout && stray_in_flight(); index++) step();
    offer_flights = 1'b1;
  endtask

  // Change the tenant while the units are idle, as csr allows it
  task automatic change_tenant(bit back);
    tenant_t previous;
    drain();
    offer_flights   = 1'b0;
    noise_credits   = 1'b0;
    host_grant_rate = 0;
    other_rate      = 0;
    // Let a response of another tenant leave, which may carry the new tenant
    for (int index = 0; index < DrainLimit && server_beats.size() > 0; index++) step();
    repeat (4) step();
    previous = tenant;
    tenant = tenant_t'((int'(tenant) + 1 + $urandom_range(NumTenants - 2)) % NumTenants);
    tenant_changes++;
    if (model_rsp_held[tenant] > 0) tenant_changes_with_credits++;
    repeat (3) step();
    // Switch back now and then, to a tenant that still holds its credits
    if (back) begin
      if (model_rsp_held[previous] > 0) tenant_returns_with_credits++;
      tenant = previous;
      tenant_changes++;
      repeat (3) step();
    end
    // The host holds as granted what the tenant's count holds, which
    // includes grants made before the tenant was served
    host_granted = host_received + longint'(model_rsp_held[tenant]);
    set_defaults();
    $display("%s: tenant now %0d with %0d response credits", Name, tenant, model_rsp_held[tenant]);
  endtask

  task automatic reset_models();
    decisions.delete();
    scale_jobs.delete();
    row_expected.delete();
    pay_expected.delete();
    owns_expected.delete();
    req_returns.delete();
    pay_returns.delete();
    pending.delete();
    payload_done.delete();
    server_beats.delete();
    host_expected.delete();
    events_expected.delete();
    foreach (tag_used[index]) tag_used[index] = 1'b0;
    foreach (tag_stepped[index]) tag_stepped[index] = 1'b0;
    flight_free             = AdaFlightDepth;
    scale_places            = AdaPayQueueBeats;
    scale_busy              = 1'b0;
    scale_beat              = 0;
    pay_beat                = 0;
    forwarded               = 0;
    own_barrier             = 0;
    server_req_held         = 0;
    server_pay_held         = 0;
    server_rsp_credits      = 0;
    updates_accepted        = 0;
    updates_accepted_before = 0;
    payloads_started        = 0;
    server_ours             = 1'b0;
    server_stray            = 1'b0;
    server_showing          = 1'b0;
    row_settled             = 0;
    row_responses           = 0;
    row_inside              = 1'b0;
    slice_beats.delete();
    model_inside            = 1'b0;
    model_stray             = 1'b0;
    stray_wanted            = 1'b0;
    host_inside             = 1'b0;
    host_settled            = 0;
    host_granted            = 0;
    host_received           = 0;
    host_shown_q            = 1'b0;
    model_req               = ReqCredits;
    model_pay               = PayCredits;
    model_rsp               = 0;
    model_rsp_held          = '{default: 0};
    surplus_due             = 1'b0;
    grant_bits              = '{'0, '0};
    req_pulse               = '{1'b0, 1'b0};
    pay_pulse               = '{1'b0, 1'b0};
    grant_pulse             = '{1'b0, 1'b0};
    tenant_before           = '{tenant, tenant};
    req_accept_q            = 1'b0;
    req_accept_kind_q       = ADA_KIND_LOOKUP;
    pay_accept_q            = 1'b0;
    row_req_held_q          = 1'b0;
    row_pay_held_q          = 1'b0;
    last_own_at             = -10;
    lone_open               = 1'b0;
  endtask

  // Reset in mid-traffic, with an access on the ports in the first cycle
  // after it
  task automatic reset_in_traffic(int after);
    repeat (after) step();
    $display("%s: reset in mid-traffic at cycle %0d", Name, cycle);
    rst_n = 1'b0;
    #1;
    reset_models();
    repeat (3) step();
    rst_n = 1'b1;
    first_cycle = 1'b1;
    resets++;
  endtask

  // A lone lookup from its flight entry, or a lone update from beat 0 of its
  // payload, reaches the row request port two cycles later, which gives the
  // interface's five cycles from the host port with intake's three
  task automatic lone_request(bit update);
    drain();
    offer_flights = 1'b0;
    for (int index = 0; index < 100 && model_rsp == 0; index++) step();
    flight_rate     = 100;
    update_rate     = update ? 100 : 0;
    answer_rate     = 0;
    raw_rate        = 100;
    scale_delay_max = 0;
    scale_gap_rate  = 0;
    req_ready_rate  = 100;
    lone_serial     = next_serial;
    lone_open       = 1'b1;
    lone_start      = cycle;
    lone_latency    = -1;
    offer_flights   = 1'b1;
    step();
    offer_flights = 1'b0;
    if (next_serial != lone_serial + 1) report_error("lone request not offered");
    for (int index = 0; index < 100 && lone_open; index++) step();
    $display("%s: lone %s on the row request port %0d cycles after its %s", Name,
             update ? "update" : "lookup", lone_latency, update ? "beat 0" : "flight entry");
    if (lone_latency != 2) report_error($sformatf("lone request after %0d cycles", lone_latency));
    set_defaults();
  endtask

  // A case that the random traffic never reached fails the test
  task automatic check_reached(string label, int count);
    if (count == 0) report_error($sformatf("case never reached: %s", label));
  endtask

  initial begin
    int beats_before;
    set_defaults();
    tenant = tenant_t'($urandom_range(NumTenants - 1));
    reset_models();
    first_cycle = 1'b0;
    next_serial = 0;
    flight = '0;
    pay = '0;
    row_req_ready = 1'b0;
    row_pay_tready = 1'b0;
    row_req_credit = '0;
    row_pay_credit = '0;
    host_rsp_credit = '0;
    row_rsp_tvalid = 1'b0;
    row_rsp_tdata = '0;
    row_rsp_tid = '0;
    row_rsp_tlast = 1'b0;
    row_rsp_tuser = '0;
    host_rsp_tready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_cycle = 1'b1;
    $display("%s: tenant %0d, %0d request and %0d payload credits downstream", Name, tenant,
             ReqCredits, PayCredits);

    run_phase("random", PhaseCycles);
    lone_request(1'b0);
    lone_request(1'b1);

    // Host response port stalled in long stretches fills both slices
    host_ready_rate = 8;
    run_phase("host backpressure", PhaseCycles);
    set_defaults();

    // Row ports slow, then downstream credits slow to come back
    req_ready_rate = 15;
    pay_ready_rate = 15;
    run_phase("row ports slow", PhaseCycles);
    set_defaults();
    req_return_max = 300;
    pay_return_max = 300;
    update_rate = 80;
    run_phase("downstream credits slow", PhaseCycles);
    set_defaults();

    // Few response credits from the host
    host_buffer = 3;
    host_grant_rate = 10;
    run_phase("response credits scarce", PhaseCycles);
    set_defaults();

    // Many updates answered by the engine, with responses late and out of
    // order, behind forwarded requests
    answer_rate   = 45;
    update_rate   = 80;
    rsp_delay_max = 120;
    run_phase("own responses", PhaseCycles);
    set_defaults();

    // Answered updates back to back at full speed
    answer_rate = 100;
    update_rate = 100;
    flight_rate = 100;
    scale_delay_max = 0;
    scale_gap_rate = 0;
    host_ready_rate = 100;
    host_grant_rate = 100;
    run_phase("own responses back to back", PhaseCycles / 3);
    set_defaults();

    // Full rate: everything ready, scale without gaps
    flight_rate = 100;
    update_rate = 70;
    answer_rate = 0;
    scale_delay_max = 2;
    scale_gap_rate = 0;
    req_ready_rate = 100;
    pay_ready_rate = 100;
    req_return_max = 3;
    pay_return_max = 3;
    host_ready_rate = 100;
    host_grant_rate = 100;
    host_buffer = 200;
    rsp_gap_rate = 0;
    other_rate = 0;
    stray_rate = 0;
    run_phase("full rate warm-up", 200);
    beats_before = payload_beats;
    run_phase("full rate", PhaseCycles);
    $display("%s: full rate, %0d payload beats in %0d cycles", Name, payload_beats - beats_before,
             PhaseCycles);
    if ((payload_beats - beats_before) * 100 < PhaseCycles * 95) begin
      report_error("payload port below 95 percent of cycles at full rate");
    end
    set_defaults();

    // Flight queue full while the row request port is stopped
    flight_rate = 100;
    req_ready_rate = 1;
    run_phase("flight queue full", PhaseCycles / 2);
    set_defaults();

    // Strays at random among sparse requests, so that some leave the input
    // slice in the cycle of a forward and settle it
    flight_rate = 15;
    stray_rate = 40;
    rsp_delay_max = 4;
    run_phase("strays among forwards", PhaseCycles);
    set_defaults();

    // Strays while nothing is owed, alone and beside own responses
    // Before a stray beside own responses, only answered updates are
    // admitted and the host is slow, so that own responses wait with it
    for (int index = 0; index < 6; index++) begin
      if (index % 2 == 1) begin
        update_rate = 100;
        answer_rate = 100;
        host_ready_rate = 30;
      end
      run_phase("before a stray", 300);
      stray_window(index % 2 == 1);
      set_defaults();
    end
    set_defaults();

    // Response credits saturate at the count's limit
    drain();
    offer_flights = 1'b0;
    host_buffer = 400;
    host_grant_rate = 100;
    run_phase("response credits saturated", 400);
    set_defaults();
    host_buffer = 400;
    run_phase("after saturation", PhaseCycles / 2);
    set_defaults();

    // Tenant writes while idle
    for (int index = 0; index < 2; index++) begin
      change_tenant(index == 1);
      run_phase("after a tenant change", PhaseCycles / 2);
    end

    // Credits returned beyond those spent, while nothing is sent, each a
    // logged surplus that leaves the counts at their start values
    drain();
    $display("%s: credit surplus", Name);
    offer_flights = 1'b0;
    flight_rate = 0;
    surplus_rate = 20;
    repeat (400) step();
    surplus_rate = 0;
    repeat (4) step();
    if (issue_status.req_credits !== 8'(ReqCredits) || issue_status.pay_credits !== 8'(PayCredits))
      report_error($sformatf("credit counts %0d and %0d after a surplus, expected %0d and %0d",
                             issue_status.req_credits, issue_status.pay_credits, ReqCredits,
                             PayCredits));
    set_defaults();
    run_phase("after a credit surplus", PhaseCycles / 4);

    // Resets in mid-traffic, with traffic from the first cycle after each
    reset_in_traffic($urandom_range(200, 2000));
    answer_rate = 30;
    run_phase("after reset", PhaseCycles / 2);
    set_defaults();
    host_ready_rate = 10;
    reset_in_traffic($urandom_range(200, 2000));
    run_phase("after the second reset", PhaseCycles / 2);
    set_defaults();

    drain();

    check_reached("flight queue full", flight_full_cycles);
    check_reached("scale waiting for payload places", places_full_cycles);
    check_reached("no downstream request credit", req_credit_out_cycles);
    check_reached("no downstream payload credit", pay_credit_out_cycles);
    check_reached("no upstream response credit", rsp_credit_out_cycles);
    check_reached("upstream response credits saturated", saturated_cycles);
    check_reached("own responses three cycles apart", owns_back_to_back);
    check_reached("own response beside a stray", own_beside_stray);
    check_reached("stray response", strays);
    check_reached("four-beat stray dropped", long_strays);
    check_reached("stray dropped across a forward", strays_across_forward);
    check_reached("response settling the forward of its cycle", forward_cycle_settles);
    check_reached("row error settling a stepped forward of its cycle", forward_cycle_errors);
    check_reached("error response of a stepped update", row_errors);
    check_reached("beats of another tenant", others_dropped);
    check_reached("update answered before its payload", early_responses);
    check_reached("row request held", req_port_held_cycles);
    check_reached("row payload held", pay_port_held_cycles);
    check_reached("host response held", host_port_held_cycles);
    check_reached("row response refused", row_rsp_held_cycles);
    check_reached("tenant change", tenant_changes);
    check_reached("credit surplus", surplus_events);
    check_reached("tenant change to a tenant holding credits", tenant_changes_with_credits);
    check_reached("return to a tenant holding credits", tenant_returns_with_credits);
    check_reached("reset in mid-traffic", resets);

    $display("%s: %0d lookups, %0d stepped and %0d raw updates admitted, %0d own responses", Name,
             lookups, updates, raws, owns);
    $display("%s: %0d payload beats, %0d host beats, %0d row errors, %0d strays, %0d resets", Name,
             payload_beats, host_beats, row_errors, strays, resets);
    $display("%s: %0d strays dropped, %0d of four beats, %0d across a forward, %0d responses settling the forward of their cycle, %0d of them row errors",
             Name, strays_dropped, long_strays, strays_across_forward, forward_cycle_settles,
             forward_cycle_errors);
    $display("%s: %0d cycles", Name, cycle);
    $display(
        "%s: flight full %0d cycles, places full %0d, credits out: request %0d payload %0d response %0d",
        Name, flight_full_cycles, places_full_cycles, req_credit_out_cycles, pay_credit_out_cycles,
        rsp_credit_out_cycles);
    if (errors != 0) begin
      $error("%s: FAIL with %0d errors", Name, errors);
      $finish(1);
    end
    $display("%s: PASS", Name);
    $finish;
  end

endmodule

// Ingress unit test

module tb_ingress;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumRespRows = 16;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned SureDelay = 3;

  typedef data_t payload_t[BeatsPerRow];

  typedef struct {
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
    logic    epoch;
    int      cycle;
  } req_rec_t;

  typedef struct {
    int    cycle;
    rid_t  rid;
    beat_t beat;
    data_t data;
  } move_rec_t;

  // DUT ports
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           req_valid;
  tenant_t                        req_tenant;
  table_t                         req_table;
  row_t                           req_row;
  tag_t                           req_tag;
  opcode_e                        req_opcode;
  logic          [NumTenants-1:0] req_credit;
  err_evt_t                       err;
  logic                           pay_tvalid;
  logic                           pay_tready;
  data_t                          pay_tdata;
  tenant_t                        pay_tid;
  logic                           pay_tlast;
  logic          [NumTenants-1:0] pay_credit;
  err_evt_t                       pay_err;
  tenant_cfg_t   [NumTenants-1:0] tenant_cfg;
  logic          [NumTenants-1:0] epoch;
  logic          [NumTenants-1:0] accept;
  logic                           maint_req;
  logic                           retire_pending;
  logic          [NumTenants-1:0] rsp_can_take;
  rid_t                           rsp_free_rid;
  rsp_take_t                      rsp_take;
  logic          [NumTenants-1:0] mshr_can_take;
  mshr_reserve_t                  mshr_reserve;
  logic                           bank_room;
  slot_t                          slot;
  beat_wr_t                       pay_wr;
  logic          [NumTenants-1:0] stall;

  bzt_ingress #(
      .NumTenants (NumTenants),
      .NumRespRows(NumRespRows),
      .Training   (1'b1)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid),
      .req_tenant_i    (req_tenant),
      .req_table_i     (req_table),
      .req_row_i       (req_row),
      .req_tag_i       (req_tag),
      .req_opcode_i    (req_opcode),
      .req_credit_o    (req_credit),
      .err_o           (err),
      .pay_tvalid_i    (pay_tvalid),
      .pay_tready_o    (pay_tready),
      .pay_tdata_i     (pay_tdata),
      .pay_tid_i       (pay_tid),
      .pay_tlast_i     (pay_tlast),
      .pay_credit_o    (pay_credit),
      .pay_err_o       (pay_err),
      .tenant_cfg_i    (tenant_cfg),
      .epoch_i         (epoch),
      .accept_o        (accept),
      .maint_req_i     (maint_req),
      .retire_pending_i(retire_pending),
      .rsp_can_take_i  (rsp_can_take),
      .rsp_free_rid_i  (rsp_free_rid),
      .rsp_take_o      (rsp_take),
      .mshr_can_take_i (mshr_can_take),
      .mshr_reserve_o  (mshr_reserve),
      .bank_room_i     (bank_room),
      .slot_o          (slot),
      .pay_wr_o        (pay_wr),
      .stall_o         (stall)
  );

  always #5 clk = ~clk;

  // Payload buffer at eight tenants, run beside the unit
  logic full_done;
  int   full_errors;

  tb_ingress_payload_full full_size (
      .clk_i   (clk),
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  // Model of the unit, from the port-level rules
  int                         cycle = 0;
  int                         errors = 0;
  int                         checks = 0;
  req_rec_t                   model_queue          [NumTenants] [$];
  // Queue rows packed, because Verilator fails on queues of unpacked wide arrays
  data_t [BeatsPerRow-1:0]    pay_expect           [NumTenants] [$];
  int                         pay_done             [NumTenants] [$];
  payload_t                   pay_assembly         [NumTenants];
  int                         model_pay_beat       [NumTenants];
  int                         model_pay_held       [NumTenants];
  bit                         model_pay_drop       [NumTenants];
  move_rec_t                  move_expect          [         $];
  int                         last_slot;
  bit                         maint_turn;
  bit                         exp_slot_valid;
  bit                         exp_slot_req;
  bit                         exp_slot_maint;
  issue_t                     exp_issue;
  logic      [NumTenants-1:0] exp_req_credit;
  logic      [NumTenants-1:0] exp_pay_credit;
  bit                         exp_err_valid;
  err_evt_t                   exp_err;
  bit                         exp_pay_err_valid;
  tenant_t                    exp_pay_err_tenant;
  bit                         exp_stall_known      [NumTenants];
  bit                         exp_stall_value      [NumTenants];

  // Statistics
  int                         issues               [NumTenants];
  int                         update_issues = 0;
  int                         slots = 0;
  int                         maint_slots = 0;
  int                         contested_slots = 0;
  int                         retire_slots = 0;
  int                         beats_moved = 0;
  int                         refused_requests = 0;
  int                         refused_payloads = 0;
  int                         stall_cycles = 0;
  int                         bank_meetings = 0;

  // Host: request and payload credits, a short plan of requests, and the
  // payload being sent
  int                         host_req_credit      [NumTenants];
  int                         host_pay_credit      [NumTenants];
  opcode_e                    plan                 [NumTenants] [$];
  int                         updates_requested    [NumTenants];
  int                         payloads_started     [NumTenants];
  bit                         pay_active           [NumTenants];
  int                         pay_beat             [NumTenants];
  payload_t                   pay_current          [NumTenants];
  bit                         pay_hold;
  int                         pay_hold_tenant;
  int                         tag_counter          [NumTenants];

  // Random traffic knobs
  bit                         random_mode = 1'b0;
  bit                         draining = 1'b0;
  int                         req_pct = 50;
  int                         update_pct = 40;
  int                         pay_pct = 60;
  int                         resource_mode = 0;
  int                         maint_pct = 0;
  int                         retire_pct = 0;

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic fail(input string message);
    $error("tb_ingress: cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Eligibility. A payload counts from the cycle after its last beat, and
  // surely from SureDelay cycles after it, since a beat that meets the
  // payload move waits for its bank.
  function automatic int payload_state(int tenant);
    if (pay_done[tenant].size() == 0) return 0;
    if (pay_done[tenant][0] >= cycle) return 0;
    if (pay_done[tenant][0] <= cycle - int'(SureDelay)) return 2;
    return 1;
  endfunction

  function automatic bit resources_ok(int tenant);
    return rsp_can_take[tenant] && mshr_can_take[tenant] && bank_room;
  endfunction

  function automatic int eligibility(int tenant);
    if (model_queue[tenant].size() == 0 || !resources_ok(tenant)) return 0;
    if (model_queue[tenant][0].opcode == OP_LOOKUP) return 2;
    return payload_state(tenant);
  endfunction

  // Reset the model and the host together with the DUT
  task automatic reset_model();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      model_queue[tenant].delete();
      pay_expect[tenant].delete();
      pay_done[tenant].delete();
      plan[tenant].delete();
      model_pay_beat[tenant]    = 0;
      model_pay_held[tenant]    = 0;
      model_pay_drop[tenant]    = 1'b0;
      host_req_credit[tenant]   = ReqQueueDepth;
      host_pay_credit[tenant]   = PayloadRows;
      updates_requested[tenant] = 0;
      payloads_started[tenant]  = 0;
      pay_active[tenant]        = 1'b0;
      pay_beat[tenant]          = 0;
      exp_stall_known[tenant]   = 1'b1;
      exp_stall_value[tenant]   = 1'b0;
    end
    move_expect.delete();
    last_slot         = -100;
    maint_turn        = 1'b0;
    exp_slot_valid    = 1'b0;
    exp_req_credit    = '0;
    exp_pay_credit    = '0;
    exp_err_valid     = 1'b0;
    exp_pay_err_valid = 1'b0;
    pay_hold          = 1'b0;
  endtask

  task automatic idle_inputs();
    req_valid  = 1'b0;
    req_tenant = '0;
    req_table  = '0;
    req_row    = '0;
    req_tag    = '0;
    req_opcode = OP_LOOKUP;
    pay_tvalid = 1'b0;
    pay_tid    = '0;
    pay_tdata  = '0;
    pay_tlast  = 1'b0;
  endtask

  // Check the outputs of this cycle and advance the model
  task automatic monitor();
    bit       take;
    int       tenant;
    req_rec_t head_rec;
    bit       accepted;
    bit       any_sure;
    bit       slot_open;
    bit       in_range;
    payload_t data;

    // Registered outputs decided last cycle
    check(slot.valid == exp_slot_valid, $sformatf(
          "slot valid %0b expected %0b", slot.valid, exp_slot_valid));
    if (slot.valid && exp_slot_valid) begin
      check(slot.req_valid == exp_slot_req, "slot req_valid");
      check(slot.maint_valid == exp_slot_maint, "slot maint_valid");
      if (slot.req_valid && exp_slot_req) begin
        check(slot.issue == exp_issue, $sformatf("slot issue %p expected %p", slot.issue, exp_issue
              ));
      end
    end
    check(req_credit == exp_req_credit, $sformatf(
          "request credit %b expected %b", req_credit, exp_req_credit));
    check(pay_credit == exp_pay_credit, $sformatf(
          "payload credit %b expected %b", pay_credit, exp_pay_credit));
    for (int t = 0; t < NumTenants; t++) begin
      if (req_credit[t]) host_req_credit[t]++;
      if (pay_credit[t]) host_pay_credit[t]++;
      check(host_req_credit[t] <= int'(ReqQueueDepth), "request credit returned twice");
      check(host_pay_credit[t] <= int'(PayloadRows), "payload credit returned twice");
      if (exp_stall_known[t]) begin
        check(stall[t] == exp_stall_value[t], $sformatf("stall of tenant %0d is %0b", t, stall[t]));
      end
      if (stall[t]) stall_cycles++;
    end
    check(err.valid == exp_err_valid, "request error valid");
    if (err.valid && exp_err_valid) check(err == exp_err, $sformatf("request error %p", err));
    check(pay_err.valid == exp_pay_err_valid, "payload error valid");
    if (pay_err.valid && exp_pay_err_valid) begin
      check(pay_err.code == ERR_NO_PAY_CREDIT && pay_err.tenant == exp_pay_err_tenant,
            "payload error contents");
    end

    // Payload beats moved to the response row
    if (move_expect.size() > 0 && move_expect[0].cycle == cycle) begin
      check(pay_wr.valid, "payload move beat missing");
      if (pay_wr.valid) begin
        check(pay_wr.rid == move_expect[0].rid && pay_wr.beat == move_expect[0].beat, $sformatf(
              "payload move to rid %0d beat %0d expected rid %0d beat %0d",
              pay_wr.rid,
              pay_wr.beat,
              move_expect[0].rid,
              move_expect[0].beat
              ));
        check(pay_wr.data == move_expect[0].data, "payload move data");
        beats_moved++;
      end
      void'(move_expect.pop_front());
    end else begin
      check(!pay_wr.valid, "unexpected payload move beat");
    end

    // Request acceptance against the queue depth
    accepted = 1'b0;
    in_range = (int'(req_tenant) < NumTenants);
    if (req_valid) begin
      accepted = in_range && (model_queue[req_tenant].size() < int'(ReqQueueDepth));
      if (!accepted) refused_requests++;
    end
    for (int t = 0; t < NumTenants; t++) begin
      check(accept[t] == (accepted && (int'(req_tenant) == t)), "accept pulse");
    end
    exp_err_valid = req_valid && !accepted;
    exp_err = '{
        valid: 1'b1,
        code: ERR_NO_CREDIT,
        tenant: req_tenant,
        key: '{table_id: req_table, row: req_row}
    };

    // Stall events of this cycle, where the model is certain
    for (int t = 0; t < NumTenants; t++) begin
      exp_stall_known[t] = 1'b1;
      exp_stall_value[t] = 1'b0;
      if (model_queue[t].size() > 0) begin
        if (!resources_ok(t)) begin
          exp_stall_value[t] = 1'b1;
        end else if (model_queue[t][0].opcode == OP_UPDATE) begin
          if (payload_state(t) == 0) exp_stall_value[t] = 1'b1;
          else if (payload_state(t) == 1) exp_stall_known[t] = 1'b0;
        end
      end
    end

    // Issue decision of this cycle
    slot_open = (cycle - last_slot) >= int'(SlotCycles);
    any_sure  = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      if (eligibility(t) == 2) any_sure = 1'b1;
    end
    take           = rsp_take.valid;
    exp_slot_valid = 1'b0;
    exp_slot_req   = 1'b0;
    exp_slot_maint = 1'b0;
    exp_req_credit = '0;
    exp_pay_credit = '0;
    check(mshr_reserve.valid == take, "MSHR reservation valid");
    if (take) begin
      tenant = int'(rsp_take.tenant);
      check(tenant < NumTenants, "issue tenant out of range");
      check(slot_open, "issue before the slot timer expired");
      check(eligibility(tenant) >= 1, $sformatf("tenant %0d issued while not eligible", tenant));
      check(mshr_reserve.tenant == rsp_take.tenant, "MSHR reservation tenant");
      if (maint_req) begin
        check(!maint_turn, "request issued in maint's turn");
        contested_slots++;
      end
      if (tenant < NumTenants && model_queue[tenant].size() > 0) begin
        head_rec = model_queue[tenant].pop_front();
        check(rsp_take.tag == head_rec.tag && rsp_take.opcode == head_rec.opcode,
              "response take tag or opcode");
        exp_issue = '{
            tenant: tenant_t'(tenant),
            key: '{table_id: head_rec.table_id, row: head_rec.row},
            tag: head_rec.tag,
            opcode: head_rec.opcode,
            rid: rsp_free_rid,
            epoch: head_rec.epoch
        };
        exp_req_credit[tenant] = 1'b1;
        if (head_rec.opcode == OP_UPDATE && pay_expect[tenant].size() > 0) begin
          foreach (data[beat]) data[beat] = pay_expect[tenant][0][beat];
          pay_expect[tenant].delete(0);
          void'(pay_done[tenant].pop_front());
          model_pay_held[tenant]--;
          exp_pay_credit[tenant] = 1'b1;
          for (int beat = 0; beat < BeatsPerRow; beat++) begin
            move_expect.push_back('{cycle: cycle + 2 + beat, rid: rsp_free_rid,
                                  beat: beat_t'(beat), data: data[beat]});
          end
          update_issues++;
        end
        issues[tenant]++;
      end
      exp_slot_valid = 1'b1;
      exp_slot_req   = 1'b1;
      if (maint_req) maint_turn = 1'b1;
      last_slot = cycle;
      slots++;
    end else if (slot_open && bank_room && (maint_req || retire_pending)) begin
      if (maint_req && any_sure) begin
        check(maint_turn, "maint took a slot out of turn");
        contested_slots++;
      end
      check(maint_req || !any_sure, "eligible request not issued in a retirement slot");
      exp_slot_valid = 1'b1;
      exp_slot_maint = maint_req;
      if (maint_req) begin
        maint_turn = 1'b0;
        maint_slots++;
      end else begin
        retire_slots++;
      end
      last_slot = cycle;
      slots++;
    end else begin
      check(!(slot_open && any_sure), "eligible request not issued");
    end

    // Record the request after the issue, so it cannot issue this cycle
    if (accepted) begin
      model_queue[req_tenant].push_back('{table_id: req_table, row: req_row, tag: req_tag,
                                        opcode: req_opcode, epoch: epoch[req_tenant],
                                        cycle: cycle});
    end

    // Payload beat of this cycle: a row starts only below eight held rows
    exp_pay_err_valid = 1'b0;
    if (pay_tvalid && pay_tready) begin
      tenant = int'(pay_tid);
      if (tenant >= NumTenants) begin
        exp_pay_err_valid  = 1'b1;
        exp_pay_err_tenant = pay_tid;
      end else begin
        check(pay_tlast == (model_pay_beat[tenant] == BeatsPerRow - 1), "host TLAST");
        if (model_pay_beat[tenant] == 0) begin
          model_pay_drop[tenant] = (model_pay_held[tenant] == int'(PayloadRows));
          if (model_pay_drop[tenant]) begin
            exp_pay_err_valid  = 1'b1;
            exp_pay_err_tenant = pay_tid;
            refused_payloads++;
          end else begin
            model_pay_held[tenant]++;
          end
        end
        if (!model_pay_drop[tenant]) begin
          foreach (move_expect[entry]) begin
            if (move_expect[entry].cycle == cycle + 1 &&
                int'(move_expect[entry].beat) == model_pay_beat[tenant]) begin
              bank_meetings++;
            end
          end
          pay_assembly[tenant][model_pay_beat[tenant]] = pay_tdata;
          if (model_pay_beat[tenant] == BeatsPerRow - 1) begin
            data_t [BeatsPerRow-1:0] packed_row;
            foreach (packed_row[beat]) packed_row[beat] = pay_assembly[tenant][beat];
            pay_expect[tenant].push_back(packed_row);
            pay_done[tenant].push_back(cycle);
          end
        end
        model_pay_beat[tenant] = (model_pay_beat[tenant] + 1) % BeatsPerRow;
      end
      if (pay_hold) begin
        pay_hold = 1'b0;
        pay_beat[pay_hold_tenant]++;
        if (pay_beat[pay_hold_tenant] == BeatsPerRow) begin
          pay_active[pay_hold_tenant] = 1'b0;
          pay_beat[pay_hold_tenant]   = 0;
        end
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      check(model_pay_held[t] >= 0 && model_pay_held[t] <= int'(PayloadRows),
            "payload rows held out of range");
    end
  endtask

  // Draw this cycle's inputs for random traffic
  task automatic drive_random();
    int first;
    int tenant;
    bit may_start;
    idle_inputs();

    // Keep a short plan of requests per tenant
    for (int t = 0; t < NumTenants; t++) begin
      while (!draining && plan[t].size() < 2) begin
        plan[t].push_back(($urandom_range(99) < update_pct) ? OP_UPDATE : OP_LOOKUP);
      end
    end

    // Send a request with a credit. While draining, send only updates whose
    // payload has already started.
    if (draining || $urandom_range(99) < req_pct) begin
      first = $urandom_range(NumTenants - 1);
      for (int step = 0; step < NumTenants; step++) begin
        tenant = (first + step) % NumTenants;
        if (host_req_credit[tenant] > 0 && plan[tenant].size() > 0 &&
            (!draining || payloads_started[tenant] > updates_requested[tenant])) begin
          host_req_credit[tenant]--;
          req_valid  = 1'b1;
          req_tenant = tenant_t'(tenant);
          req_table  = table_t'($urandom);
          req_row    = row_t'($urandom);
          req_tag    = tag_t'(tag_counter[tenant]++);
          req_opcode = plan[tenant].pop_front();
          if (req_opcode == OP_UPDATE) updates_requested[tenant]++;
          break;
        end
      end
    end

    // Send one payload beat, holding a beat that was not taken. A payload
    // may run one update ahead of its request.
    if (pay_hold) begin
      tenant     = pay_hold_tenant;
      pay_tvalid = 1'b1;
      pay_tid    = tenant_t'(tenant);
      pay_tdata  = pay_current[tenant][pay_beat[tenant]];
      pay_tlast  = (pay_beat[tenant] == BeatsPerRow - 1);
    end else if (draining || $urandom_range(99) < pay_pct) begin
      first = $urandom_range(NumTenants - 1);
      for (int step = 0; step < NumTenants; step++) begin
        tenant = (first + step) % NumTenants;
        may_start = (payloads_started[tenant] < updates_requested[tenant]) ||
                    (!draining && payloads_started[tenant] == updates_requested[tenant] &&
                     plan[tenant].size() > 0 && plan[tenant][0] == OP_UPDATE);
        if (!pay_active[tenant] && may_start && host_pay_credit[tenant] > 0) begin
          host_pay_credit[tenant]--;
          pay_active[tenant] = 1'b1;
          pay_beat[tenant]   = 0;
          for (int beat = 0; beat < BeatsPerRow; beat++) begin
            pay_current[tenant][beat] = random_data();
          end
          payloads_started[tenant]++;
        end
        if (pay_active[tenant]) begin
          pay_tvalid      = 1'b1;
          pay_tid         = tenant_t'(tenant);
          pay_tdata       = pay_current[tenant][pay_beat[tenant]];
          pay_tlast       = (pay_beat[tenant] == BeatsPerRow - 1);
          pay_hold        = 1'b1;
          pay_hold_tenant = tenant;
          break;
        end
      end
    end

    // Move the resource inputs
    for (int t = 0; t < NumTenants; t++) begin
      if (resource_mode == 0) begin
        rsp_can_take[t]  = 1'b1;
        mshr_can_take[t] = 1'b1;
      end else begin
        if ($urandom_range(99) < 10) rsp_can_take[t] = ($urandom_range(99) < 75);
        if ($urandom_range(99) < 10) mshr_can_take[t] = ($urandom_range(99) < 75);
      end
      if ($urandom_range(999) < 5) epoch[t] = ~epoch[t];
    end
    bank_room    = (resource_mode == 0) ? 1'b1 : ($urandom_range(99) < 90);
    rsp_free_rid = rid_t'($urandom_range(NumRespRows - 1));
    if ($urandom_range(99) < 5) maint_req = ($urandom_range(99) < maint_pct);
    retire_pending = ($urandom_range(99) < retire_pct);
  endtask

  // One clock cycle: checks before the edge, inputs after it
  task automatic step();
    @(negedge clk);
    if (rst_n) monitor();
    @(posedge clk);
    cycle++;
    if (cycle > int'(MaxCycles)) $fatal(1, "tb_ingress: watchdog expired at cycle %0d", cycle);
    #1;
    if (random_mode) drive_random();
  endtask

  task automatic run_random(input int cycles);
    random_mode = 1'b1;
    repeat (cycles) step();
    random_mode = 1'b0;
    step();
    idle_inputs();
  endtask

  // Stop new traffic and wait until every queue and payload has gone
  task automatic drain(input int limit);
    int waited;
    bit busy;
    draining    = 1'b1;
    random_mode = 1'b1;
    waited      = 0;
    do begin
      step();
      waited++;
      busy = (move_expect.size() > 0) || pay_hold;
      for (int t = 0; t < NumTenants; t++) begin
        if (model_queue[t].size() > 0 || host_req_credit[t] != int'(ReqQueueDepth) ||
            host_pay_credit[t] != int'(PayloadRows) || pay_active[t]) begin
          busy = 1'b1;
        end
      end
      if (waited > limit) begin
        for (int t = 0; t < NumTenants; t++) begin
          $display("tb_ingress: tenant %0d queue %0d credits %0d/%0d payload active %0b", t,
                   model_queue[t].size(), host_req_credit[t], host_pay_credit[t], pay_active[t]);
        end
        $fatal(1, "tb_ingress: queues did not drain within %0d cycles", limit);
      end
    end while (busy);
    random_mode = 1'b0;
    step();
    draining = 1'b0;
    idle_inputs();
    for (int t = 0; t < NumTenants; t++) begin
      plan[t].delete();
      check(payloads_started[t] == updates_requested[t], "payloads and updates differ");
      check(model_pay_held[t] == 0 && pay_expect[t].size() == 0, "payload rows left over");
    end
  endtask

  task automatic set_weights(input int w0, input int w1, input int w2, input int w3);
    tenant_cfg[0].weight = weight_t'(w0);
    tenant_cfg[1].weight = weight_t'(w1);
    tenant_cfg[2].weight = weight_t'(w2);
    tenant_cfg[3].weight = weight_t'(w3);
  endtask

  // Saturate every tenant with lookups and compare issue shares
  task automatic check_shares(input int w0, input int w1, input int w2, input int w3,
                              input int cycles);
    int weights[NumTenants];
    int total;
    int start[NumTenants];
    int sum;
    real share;
    real expected;
    weights[0] = (w0 == 0) ? 1 : w0;
    weights[1] = (w1 == 0) ? 1 : w1;
    weights[2] = (w2 == 0) ? 1 : w2;
    weights[3] = (w3 == 0) ? 1 : w3;
    set_weights(w0, w1, w2, w3);
    resource_mode = 0;
    req_pct       = 100;
    update_pct    = 0;
    maint_pct     = 0;
    maint_req     = 1'b0;
    retire_pct    = 0;
    run_random(200);
    for (int t = 0; t < NumTenants; t++) start[t] = issues[t];
    run_random(cycles);
    total = 0;
    sum   = 0;
    for (int t = 0; t < NumTenants; t++) begin
      sum += weights[t];
      total += issues[t] - start[t];
    end
    check(total >= cycles / int'(SlotCycles) - 2, $sformatf(
          "saturated issue rate %0d in %0d", total, cycles));
    for (int t = 0; t < NumTenants; t++) begin
      share    = real'(issues[t] - start[t]) / real'(total);
      expected = real'(weights[t]) / real'(sum);
      $display("tb_ingress: weights %0d:%0d:%0d:%0d tenant %0d share %.4f expected %.4f", w0, w1,
               w2, w3, t, share, expected);
      check((share > expected * 0.95) && (share < expected * 1.05), $sformatf(
            "tenant %0d share %.4f outside 5%% of %.4f", t, share, expected));
    end
    drain(2000);
  endtask

  // Fill one tenant's queue while it cannot issue, then overflow it
  task automatic overflow_requests();
    int refused_before;
    $display("tb_ingress: request queue overflow");
    rsp_can_take    = '1;
    mshr_can_take   = '1;
    rsp_can_take[0] = 1'b0;
    bank_room       = 1'b1;
    maint_req       = 1'b0;
    retire_pending  = 1'b0;
    refused_before  = refused_requests;
    for (int count = 0; count < int'(ReqQueueDepth) + 2; count++) begin
      idle_inputs();
      req_valid  = 1'b1;
      req_tenant = '0;
      req_table  = table_t'(count);
      req_row    = row_t'(count * 3);
      req_tag    = tag_t'(count);
      req_opcode = OP_LOOKUP;
      // The last two are sent without a credit on purpose
      if (count < int'(ReqQueueDepth)) host_req_credit[0]--;
      step();
    end

    // Send a tenant number beyond NumTenants
    idle_inputs();
    req_valid  = 1'b1;
    req_tenant = tenant_t'(NumTenants + 1);
    req_table  = 6'h2A;
    req_row    = 28'h0BEEF;
    req_tag    = 7'h55;
    step();
    idle_inputs();
    step();
    check(refused_requests - refused_before == 3, $sformatf(
          "refused %0d requests, expected 3", refused_requests - refused_before));
    check(model_queue[0].size() == int'(ReqQueueDepth), "queue of tenant 0 not full");
    repeat (10) step();
    rsp_can_take[0] = 1'b1;
    repeat (int'(ReqQueueDepth) * int'(SlotCycles) + 8) step();
    check(model_queue[0].size() == 0, "tenant 0 did not drain");
  endtask

  // Send more payloads than credits while the updates cannot issue
  task automatic overflow_payloads();
    int refused_before;
    $display("tb_ingress: payload buffer overflow");
    mshr_can_take[1] = 1'b0;
    refused_before   = refused_payloads;
    for (int row = 0; row < int'(PayloadRows) + 1; row++) begin
      payload_t data;
      for (int beat = 0; beat < BeatsPerRow; beat++) data[beat] = random_data();
      // The ninth payload is sent without a credit on purpose
      if (row < int'(PayloadRows)) host_pay_credit[1]--;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        idle_inputs();
        if (beat == 0 && row < int'(PayloadRows)) begin
          req_valid  = 1'b1;
          req_tenant = 1;
          req_table  = table_t'(row);
          req_row    = row_t'(row);
          req_tag    = tag_t'(row + 32);
          req_opcode = OP_UPDATE;
          host_req_credit[1]--;
        end
        pay_tvalid = 1'b1;
        pay_tid    = 1;
        pay_tdata  = data[beat];
        pay_tlast  = (beat == BeatsPerRow - 1);
        step();
      end
    end
    idle_inputs();
    repeat (4) step();
    check(refused_payloads - refused_before == 1, "payload overflow not refused");
    check(stall[1], "tenant 1 not stalling without an MSHR");
    mshr_can_take[1] = 1'b1;
    repeat (int'(PayloadRows) * int'(SlotCycles) + 12) step();
    check(model_queue[1].size() == 0 && pay_expect[1].size() == 0, "updates of tenant 1 stuck");
    check(host_pay_credit[1] == int'(PayloadRows), "payload credits of tenant 1 not returned");
  endtask

  // Reset in mid-traffic, then send a request in the first cycle after it
  task automatic reset_mid_traffic();
    $display("tb_ingress: reset under traffic at cycle %0d", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(
        req_credit == '0 && pay_credit == '0 && !pay_tready && !slot.valid &&
          !rsp_take.valid && !mshr_reserve.valid && !pay_wr.valid && !err.valid,
        "outputs active in reset");
    repeat (3) begin
      @(posedge clk);
      #1;
      drive_random();
      @(negedge clk);
      check(
          req_credit == '0 && pay_credit == '0 && !pay_tready && !slot.valid &&
            !rsp_take.valid && !mshr_reserve.valid && !pay_wr.valid,
          "outputs active in reset");
    end
    reset_model();
    @(posedge clk);
    cycle++;
    #1;
    rst_n          = 1'b1;
    resource_mode  = 0;
    rsp_can_take   = '1;
    mshr_can_take  = '1;
    bank_room      = 1'b1;
    maint_req      = 1'b0;
    retire_pending = 1'b0;
    idle_inputs();
    req_valid  = 1'b1;
    req_tenant = 2;
    req_table  = 6'h11;
    req_row    = 28'h123;
    req_tag    = 7'h42;
    req_opcode = OP_LOOKUP;
    host_req_credit[2]--;
    @(negedge clk);
    check(accept[2], "request in the first cycle after reset not accepted");
    monitor();
    @(posedge clk);
    cycle++;
    #1;
    idle_inputs();
    @(negedge clk);
    check(rsp_take.valid && rsp_take.tenant == 2 && rsp_take.tag == 7'h42,
          "first request after reset not issued in the next cycle");
    monitor();
    @(posedge clk);
    cycle++;
    #1;
    repeat (4) step();
  endtask

  initial begin
    idle_inputs();
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].weight = 1;
      issues[t] = 0;
      tag_counter[t] = 0;
    end
    epoch = '0;
    maint_req = 1'b0;
    retire_pending = 1'b0;
    rsp_can_take = '1;
    mshr_can_take = '1;
    bank_room = 1'b1;
    rsp_free_rid = '0;
    reset_model();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;

    // Idle block: a request issues the cycle after it arrives
    $display("tb_ingress: directed latency");
    idle_inputs();
    req_valid  = 1'b1;
    req_tenant = 1;
    req_tag    = 7'h11;
    host_req_credit[1]--;
    step();
    idle_inputs();
    check(rsp_take.valid && rsp_take.tenant == 1, "idle issue latency");
    repeat (6) step();

    overflow_requests();
    overflow_payloads();
    drain(2000);

    $display("tb_ingress: random traffic with resource gaps");
    set_weights(3, 1, 2, 0);
    resource_mode = 1;
    req_pct = 60;
    update_pct = 40;
    pay_pct = 70;
    maint_pct = 30;
    retire_pct = 10;
    run_random(30000);
    $display("tb_ingress: cycle %0d, %0d issues, %0d updates, %0d maint slots", cycle,
             issues[0] + issues[1] + issues[2] + issues[3], update_issues, maint_slots);
    drain(4000);

    $display("tb_ingress: saturated updates");
    resource_mode = 0;
    req_pct = 100;
    update_pct = 100;
    pay_pct = 100;
    maint_pct = 0;
    maint_req = 1'b0;
    retire_pct = 0;
    run_random(8000);
    drain(4000);

    $display("tb_ingress: maint against saturated lookups");
    set_weights(1, 1, 1, 1);
    req_pct = 100;
    update_pct = 0;
    maint_req = 1'b1;
    maint_pct = 100;
    begin
      int maint_before;
      int slots_before;
      maint_before = maint_slots;
      slots_before = slots;
      run_random(4000);
      check(
          2 * (maint_slots - maint_before) >= (slots - slots_before) - 1 &&
            2 * (maint_slots - maint_before) <= (slots - slots_before) + 1,
          $sformatf("maint had %0d of %0d slots", maint_slots - maint_before, slots - slots_before
          ));
      check(slots - slots_before >= 4000 / int'(SlotCycles) - 2, "slot rate with maint");
    end
    maint_req = 1'b0;
    maint_pct = 0;
    drain(2000);

    $display("tb_ingress: weighted shares");
    check_shares(4, 2, 1, 1, 40000);
    check_shares(0, 3, 1, 2, 16000);

    run_random(2000);
    reset_mid_traffic();
    resource_mode = 1;
    req_pct = 60;
    update_pct = 50;
    pay_pct = 70;
    maint_pct = 20;
    retire_pct = 10;
    run_random(10000);

    // Offer retirements while requests are scarce, with bank room falling now and then
    req_pct = 5;
    retire_pct = 40;
    run_random(4000);
    drain(4000);

    $display("tb_ingress: %0d checks, %0d slots (%0d maint, %0d retirement only, %0d contested)",
             checks, slots, maint_slots, retire_slots, contested_slots);
    $display(
        "tb_ingress: %0d updates issued, %0d beats moved, %0d beats met the move, %0d refused requests, %0d refused payloads, %0d stall cycles",
        update_issues, beats_moved, bank_meetings, refused_requests, refused_payloads,
        stall_cycles);
    if (update_issues < 2000 || bank_meetings < 100 || maint_slots < 500 || contested_slots < 500 || stall_cycles < 1000 ||
        retire_slots < 100) begin
      fail("too little traffic exercised the unit");
    end
    check(full_done, "payload buffer at eight tenants did not finish");
    errors += full_errors;
    if (errors == 0) $display("tb_ingress: PASS");
    else $fatal(1, "tb_ingress: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

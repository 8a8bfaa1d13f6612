// Egress unit test

module tb_egress;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumRespRows = 16;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned CreditMax = 255;

  // How each row completes
  typedef enum int {
    K_DA_HIT,
    K_MSHR_HIT,
    K_TP_ERR,
    K_MSHR_POISON,
    K_DA_UPD,
    K_MSHR_UPD,
    K_TP_UPD
  } kind_e;

  typedef struct {
    int      rid;
    int      cycle;
    status_e status;
  } done_job_t;

  // DUT ports
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  logic        [NumTenants-1:0] rsp_can_take;
  rid_t                         rsp_free_rid;
  rsp_take_t                    rsp_take;
  beat_wr_t                     pay_wr;
  rsp_beat_t                    da_beat;
  pay_rd_t                      da_pay_rd;
  data_t                        da_pay_data;
  rsp_beat_t                    mshr_beat;
  logic                         mshr_beat_ready;
  pay_rd_t                      mshr_pay_rd;
  logic                         mshr_pay_rd_ready;
  data_t                        mshr_pay_data;
  rsp_done_t                    tp_done;
  rsp_done_t                    da_done;
  rsp_done_t                    mshr_done;
  logic                         rsp_tvalid;
  logic                         rsp_tready;
  data_t                        rsp_tdata;
  tenant_t                      rsp_tid;
  logic                         rsp_tlast;
  rsp_user_t                    rsp_tuser;
  logic        [NumTenants-1:0] rsp_credit;

  bzt_egress #(
      .NumTenants (NumTenants),
      .NumRespRows(NumRespRows)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tenant_cfg_i       (tenant_cfg),
      .rsp_can_take_o     (rsp_can_take),
      .rsp_free_rid_o     (rsp_free_rid),
      .rsp_take_i         (rsp_take),
      .pay_wr_i           (pay_wr),
      .da_beat_i          (da_beat),
      .da_pay_rd_i        (da_pay_rd),
      .da_pay_data_o      (da_pay_data),
      .mshr_beat_i        (mshr_beat),
      .mshr_beat_ready_o  (mshr_beat_ready),
      .mshr_pay_rd_i      (mshr_pay_rd),
      .mshr_pay_rd_ready_o(mshr_pay_rd_ready),
      .mshr_pay_data_o    (mshr_pay_data),
      .tp_done_i          (tp_done),
      .da_done_i          (da_done),
      .mshr_done_i        (mshr_done),
      .rsp_tvalid_o       (rsp_tvalid),
      .rsp_tready_i       (rsp_tready),
      .rsp_tdata_o        (rsp_tdata),
      .rsp_tid_o          (rsp_tid),
      .rsp_tlast_o        (rsp_tlast),
      .rsp_tuser_o        (rsp_tuser),
      .rsp_credit_i       (rsp_credit)
  );

  always #5 clk = ~clk;

  int        cycle = 0;
  int        errors = 0;
  int        checks = 0;

  // Model of every response row
  bit        row_held                [NumRespRows];
  int        row_tenant              [NumRespRows];
  tag_t      row_tag                 [NumRespRows];
  opcode_e   row_opcode              [NumRespRows];
  kind_e     row_kind                [NumRespRows];
  status_e   row_status              [NumRespRows];
  bit        row_done                [NumRespRows];
  int        row_done_key            [NumRespRows];
  int        row_first_key           [NumRespRows];
  int        row_beat0               [NumRespRows];
  bit        row_started             [NumRespRows];
  data_t     row_pay                 [NumRespRows] [BeatsPerRow];
  data_t     row_data                [NumRespRows] [BeatsPerRow];
  int        row_earliest            [NumRespRows];
  int        held_count              [ NumTenants];
  int        credit                  [ NumTenants];
  int        started_rows            [          $];
  int        tag_next                [ NumTenants];

  // Producers acting as ingress, dataarr, mshr and tagpipe
  int        last_take;
  int        da_jobs                 [          $];
  int        mshr_beat_jobs          [          $];
  int        mshr_pay_jobs           [          $];
  done_job_t tp_done_jobs            [          $];
  done_job_t da_done_jobs            [          $];
  done_job_t mshr_done_jobs          [          $];
  bit        forbid_start            [int];
  beat_wr_t  pay_wr_plan             [int];
  bit        da_active;
  int        da_rid;
  int        da_step;
  bit        da_read_expect;
  int        da_read_rid;
  int        da_read_beat;
  bit        mshr_beat_active;
  int        mshr_beat_rid;
  int        mshr_beat_step;
  bit        mshr_read_active;
  int        mshr_read_rid;
  int        mshr_read_step;
  bit        mshr_read_expect;
  int        mshr_read_expect_rid;
  int        mshr_read_expect_beat;

  // Port state
  bit        in_response;
  int        port_rid;
  int        port_beat;
  bit        hold_valid;
  data_t     hold_data;
  tenant_t   hold_tid;
  logic      hold_last;
  rsp_user_t hold_user;

  // Knobs
  int        take_pct = 60;
  int        update_pct = 40;
  int        ready_pct = 80;
  int        credit_pct = 30;
  int        credit_tenants = 4'hF;
  bit        traffic = 1'b0;
  bit        measure_mode = 1'b0;
  int        only_kind = -1;
  int        only_tenant = -1;
  int        fixed_status = -1;

  // Statistics
  int        responses = 0;
  int        cut_throughs = 0;
  int        kind_count              [          7];
  int        backpressure_cycles = 0;
  int        payload_reads = 0;
  int        mshr_waits = 0;
  int        order_checks = 0;
  int        port_beats = 0;
  int        first_port_beat = -1;
  int        last_port_beat = -1;
  int        port_order              [          $];
  int        credit_waits = 0;

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  task automatic fail(input string message);
    $error("tb_egress: cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Quota rule: below the minimum, or below the cap with a spare row
  function automatic bit model_can_take(int tenant);
    int used = 0;
    int owed = 0;
    for (int other = 0; other < NumTenants; other++) begin
      used += held_count[other];
      if (tenant_cfg[other].rsp_quota.min > held_count[other]) begin
        owed += tenant_cfg[other].rsp_quota.min - held_count[other];
      end
    end
    if (used >= NumRespRows) return 0;
    if (held_count[tenant] < tenant_cfg[tenant].rsp_quota.min) return 1;
    return (held_count[tenant] < tenant_cfg[tenant].rsp_quota.cap) && (used + owed < NumRespRows);
  endfunction

  task automatic reset_model();
    for (int row = 0; row < NumRespRows; row++) row_held[row] = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      held_count[tenant] = 0;
      credit[tenant] = 0;
    end
    da_jobs.delete();
    mshr_beat_jobs.delete();
    mshr_pay_jobs.delete();
    tp_done_jobs.delete();
    da_done_jobs.delete();
    mshr_done_jobs.delete();
    forbid_start.delete();
    pay_wr_plan.delete();
    started_rows.delete();
    last_take        = -100;
    da_active        = 1'b0;
    da_read_expect   = 1'b0;
    mshr_beat_active = 1'b0;
    mshr_read_active = 1'b0;
    mshr_read_expect = 1'b0;
    in_response      = 1'b0;
    hold_valid       = 1'b0;
  endtask

  task automatic idle_inputs();
    rsp_take    = '0;
    pay_wr      = '0;
    da_beat     = '0;
    da_pay_rd   = '0;
    mshr_beat   = '0;
    mshr_pay_rd = '0;
    tp_done     = '0;
    da_done     = '0;
    mshr_done   = '0;
    rsp_credit  = '0;
  endtask

  // Choose a completion for a new row and queue its jobs
  task automatic plan_row(input int rid, input int take_cycle);
    int draw;
    if (row_opcode[rid] == OP_LOOKUP) begin
      draw = $urandom_range(99);
      row_kind[rid] = (draw < 50) ? K_DA_HIT : (draw < 75) ? K_MSHR_HIT :
                      (draw < 87) ? K_TP_ERR : K_MSHR_POISON;
    end else begin
      draw = $urandom_range(99);
      row_kind[rid] = (draw < 50) ? K_DA_UPD : (draw < 80) ? K_MSHR_UPD : K_TP_UPD;
    end
    if (only_kind >= 0) row_kind[rid] = kind_e'(only_kind);
    kind_count[row_kind[rid]]++;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_data[rid][beat] = random_data();
      row_pay[rid][beat]  = random_data();
    end
    row_status[rid] = ST_OKAY;
    case (row_kind[rid])
      K_DA_HIT: begin
        if ($urandom_range(99) < 15) row_status[rid] = ST_POISON;
        row_earliest[rid] = take_cycle + 3 + (measure_mode ? 0 : $urandom_range(6));
        da_jobs.push_back(rid);
      end
      K_MSHR_HIT: begin
        row_earliest[rid] = take_cycle + 6 + $urandom_range(20);
        mshr_beat_jobs.push_back(rid);
      end
      K_TP_ERR, K_TP_UPD: begin
        row_status[rid] = ($urandom_range(1) == 0) ? ST_DECERR : ST_POISON;
        tp_done_jobs.push_back('{rid: rid, cycle: take_cycle + 4, status: row_status[rid]});
      end
      K_MSHR_POISON: begin
        row_status[rid] = ST_POISON;
        mshr_done_jobs.push_back('{rid: rid, cycle: take_cycle + 10 + $urandom_range(30),
                                 status: ST_POISON});
      end
      K_DA_UPD: begin
        if ($urandom_range(99) < 10) row_status[rid] = ST_POISON;
        row_earliest[rid] = take_cycle + 3 + $urandom_range(8);
        da_jobs.push_back(rid);
      end
      K_MSHR_UPD: begin
        row_earliest[rid] = take_cycle + 6 + $urandom_range(20);
        mshr_pay_jobs.push_back(rid);
      end
      default: ;
    endcase
    if (fixed_status >= 0) row_status[rid] = status_e'(fixed_status);
    if (row_opcode[rid] == OP_UPDATE) begin
      forbid_start[take_cycle+2] = 1'b1;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        pay_wr_plan[take_cycle+2+beat] = '{
            valid: 1'b1,
            rid: rid_t'(rid),
            beat: beat_t'(beat),
            data: row_pay[rid][beat]
        };
      end
    end
  endtask

  // Completion of a row, in the order tagpipe, dataarr, mshr within a cycle
  task automatic complete(input int rid, input int source, input status_e status);
    check(row_held[rid] && !row_done[rid], $sformatf("completion of row %0d not held", rid));
    row_done[rid] = 1'b1;
    row_done_key[rid] = cycle * 4 + source;
    if (row_kind[rid] != K_DA_HIT) row_first_key[rid] = row_done_key[rid];
    check(status == row_status[rid], "completion status");
  endtask

  // Check the outputs of this cycle and advance the model
  task automatic monitor();
    int    rid;
    int    tenant;
    int    length;
    data_t expected;
    bit    zero_data;

    // Stable port while stalled
    if (hold_valid) begin
      check(
          rsp_tvalid && rsp_tdata == hold_data && rsp_tid == hold_tid &&
            rsp_tlast == hold_last && rsp_tuser == hold_user,
          "port changed while stalled");
    end
    hold_valid = rsp_tvalid && !rsp_tready;
    hold_data  = rsp_tdata;
    hold_tid   = rsp_tid;
    hold_last  = rsp_tlast;
    hold_user  = rsp_tuser;
    if (rsp_tvalid && !rsp_tready) backpressure_cycles++;

    // Quota and the offered row
    for (int t = 0; t < NumTenants; t++) begin
      check(rsp_can_take[t] == model_can_take(t), $sformatf(
            "can_take of tenant %0d is %0b", t, rsp_can_take[t]));
    end

    // Payload read data one cycle after the read
    if (da_read_expect) begin
      check(da_pay_data == row_pay[da_read_rid][da_read_beat], "dataarr payload read data");
      payload_reads++;
    end
    da_read_expect = da_pay_rd.valid;
    da_read_rid    = int'(da_pay_rd.rid);
    da_read_beat   = int'(da_pay_rd.beat);
    if (mshr_read_expect) begin
      check(mshr_pay_data == row_pay[mshr_read_expect_rid][mshr_read_expect_beat],
            "mshr payload read data");
      payload_reads++;
    end
    mshr_read_expect = mshr_pay_rd.valid && mshr_pay_rd_ready;
    mshr_read_expect_rid = int'(mshr_pay_rd.rid);
    mshr_read_expect_beat = int'(mshr_pay_rd.beat);
    if (mshr_pay_rd.valid && mshr_pay_rd_ready) begin
      mshr_read_step++;
      if (mshr_read_step == BeatsPerRow) begin
        mshr_read_active = 1'b0;
        mshr_done_jobs.push_back('{rid: mshr_read_rid, cycle: cycle + 4 + $urandom_range(3),
                                 status: row_status[mshr_read_rid]});
      end
    end else if (mshr_pay_rd.valid) begin
      mshr_waits++;
    end
    if (mshr_beat.valid && mshr_beat_ready) begin
      mshr_beat_step++;
      if (mshr_beat_step == BeatsPerRow) begin
        mshr_beat_active = 1'b0;
        mshr_done_jobs.push_back('{rid: mshr_beat_rid, cycle: cycle + 1 + $urandom_range(3),
                                 status: row_status[mshr_beat_rid]});
      end
    end else if (mshr_beat.valid) begin
      mshr_waits++;
    end

    // First beat of a hit
    if (da_beat.valid && da_beat.beat == 0) begin
      rid = int'(da_beat.rid);
      row_beat0[rid] = cycle;
      row_first_key[rid] = cycle * 4 - 1;
    end

    // Completions
    if (tp_done.valid) complete(int'(tp_done.rid), 0, tp_done.status);
    if (da_done.valid) complete(int'(da_done.rid), 1, da_done.status);
    if (mshr_done.valid) complete(int'(mshr_done.rid), 2, mshr_done.status);

    // Response port
    if (rsp_tvalid && rsp_tready) begin
      tenant = int'(rsp_tid);
      port_beats++;
      if (first_port_beat < 0) first_port_beat = cycle;
      last_port_beat = cycle;
      if (!in_response) begin
        rid = -1;
        for (int row = 0; row < NumRespRows; row++) begin
          if (row_held[row] && !row_started[row] && row_tenant[row] == tenant &&
              row_tag[row] == rsp_tuser.tag) begin
            rid = row;
          end
        end
        check(rid >= 0, $sformatf(
              "response of tenant %0d tag %0d matches no row", tenant, rsp_tuser.tag));
        if (rid >= 0) begin
          check(row_done[rid] || (row_kind[rid] == K_DA_HIT && row_beat0[rid] < cycle),
                "response started before it could");
          if (row_kind[rid] == K_DA_HIT && !row_done[rid]) cut_throughs++;
          if (measure_mode) check(cycle == row_beat0[rid] + 1, "cut-through not in the next cycle");
          for (int other = 0; other < NumRespRows; other++) begin
            if (other != rid && row_held[other] && !row_started[other] &&
                row_tenant[other] == tenant && row_done[other]) begin
              order_checks++;
              check(row_done_key[other] > row_first_key[rid], $sformatf(
                    "tenant %0d response of row %0d overtook row %0d", tenant, rid, other));
            end
          end
          check(started_rows.size() > 0 && started_rows[0] == rid, $sformatf(
                "tenant %0d response of row %0d on the port without a start", tenant, rid));
          if (started_rows.size() > 0) void'(started_rows.pop_front());
          row_started[rid] = 1'b1;
          in_response = 1'b1;
          port_rid = rid;
          port_beat = 0;
        end
      end
      if (in_response) begin
        rid = port_rid;
        length = (row_opcode[rid] == OP_LOOKUP) ? BeatsPerRow : 1;
        zero_data = !(row_kind[rid] inside {K_DA_HIT, K_MSHR_HIT});
        expected = zero_data ? '0 : row_data[rid][port_beat];
        check(rsp_tid == tenant_t'(row_tenant[rid]), "response tenant");
        check(rsp_tuser.tag == row_tag[rid] && rsp_tuser.opcode == row_opcode[rid],
              "response tag or opcode");
        check(rsp_tdata == expected, $sformatf("response data of row %0d beat %0d", rid, port_beat
              ));
        check(rsp_tlast == (port_beat == length - 1), "response last");
        if (rsp_tlast) begin
          check(rsp_tuser.status == row_status[rid], $sformatf(
                "response status %0d expected %0d", rsp_tuser.status, row_status[rid]));
          check(row_done[rid], "last beat before the completion");
          row_held[rid] = 1'b0;
          held_count[row_tenant[rid]]--;
          in_response = 1'b0;
          responses++;
          port_order.push_back(tenant);
        end
        port_beat++;
      end
    end

    // Spend the credit as the response starts inside the unit, which can be
    // cycles before its first beat reaches the port. A grant in the same cycle is
    // added after the spend, so a full count stays full.
    if (dut.start) begin
      tenant = int'(dut.act_tenant);
      check(credit[tenant] > 0, $sformatf("tenant %0d response without a credit", tenant));
      credit[tenant]--;
      started_rows.push_back(int'(dut.act_row));
    end

    // Count cycles in which a completed response waits for a credit
    for (int row = 0; row < NumRespRows; row++) begin
      if (row_held[row] && row_done[row] && !row_started[row] && credit[row_tenant[row]] == 0) begin
        credit_waits++;
        break;
      end
    end

    // Credits granted this cycle
    for (int t = 0; t < NumTenants; t++) begin
      if (rsp_credit[t] && credit[t] < int'(CreditMax)) credit[t]++;
    end

    // Row taken this cycle
    if (rsp_take.valid) begin
      tenant = int'(rsp_take.tenant);
      rid = int'(rsp_free_rid);
      check(rid < NumRespRows && !row_held[rid], $sformatf("offered row %0d is held", rid));
      check(model_can_take(tenant), "take beyond the quota");
      row_held[rid] = 1'b1;
      row_tenant[rid] = tenant;
      row_tag[rid] = rsp_take.tag;
      row_opcode[rid] = rsp_take.opcode;
      row_done[rid] = 1'b0;
      row_started[rid] = 1'b0;
      row_beat0[rid] = 1 << 30;
      row_first_key[rid] = 1 << 30;
      held_count[tenant]++;
      plan_row(rid, cycle);
    end
  endtask

  // Drive the producers for this cycle
  task automatic drive();
    int tenant;
    int rid;
    int first;
    idle_inputs();

    // Take a row at most once per slot
    if (traffic && (cycle - last_take) >= int'(SlotCycles) && (measure_mode || $urandom_range(
            99
        ) < take_pct)) begin
      first = (only_tenant >= 0) ? only_tenant : $urandom_range(NumTenants - 1);
      for (int step = 0; step < NumTenants; step++) begin
        tenant = (first + step) % NumTenants;
        if (rsp_can_take[tenant] && (only_tenant < 0 || tenant == only_tenant)) begin
          rsp_take = '{
              valid: 1'b1,
              tenant: tenant_t'(tenant),
              tag: tag_t'(tag_next[tenant]),
              opcode: ($urandom_range(99) < update_pct) ? OP_UPDATE : OP_LOOKUP
          };
          tag_next[tenant] = (tag_next[tenant] + 1) % 128;
          last_take = cycle;
          if (measure_mode) only_tenant = (only_tenant + 1) % NumTenants;
          break;
        end
      end
    end

    // Payload move from ingress
    if (pay_wr_plan.exists(cycle)) begin
      pay_wr = pay_wr_plan[cycle];
      pay_wr_plan.delete(cycle);
    end

    // Dataarr: one stream of four accesses at a time
    if (!da_active && da_jobs.size() > 0 && row_earliest[da_jobs[0]] <= cycle &&
        !forbid_start.exists(
            cycle
        )) begin
      da_active = 1'b1;
      da_rid    = da_jobs.pop_front();
      da_step   = 0;
    end
    if (da_active) begin
      if (row_opcode[da_rid] == OP_LOOKUP) begin
        da_beat = '{
            valid: 1'b1,
            rid: rid_t'(da_rid),
            beat: beat_t'(da_step),
            data: row_data[da_rid][da_step],
            poison: row_status[da_rid] == ST_POISON
        };
        if (da_step == BeatsPerRow - 1) begin
          da_done = '{valid: 1'b1, rid: rid_t'(da_rid), status: row_status[da_rid]};
        end
      end else begin
        da_pay_rd = '{valid: 1'b1, rid: rid_t'(da_rid), beat: beat_t'(da_step)};
        if (da_step == BeatsPerRow - 1) begin
          da_done_jobs.push_back('{rid: da_rid, cycle: cycle + 4, status: row_status[da_rid]});
        end
      end
      da_step++;
      if (da_step == BeatsPerRow) da_active = 1'b0;
    end
    if (!da_done.valid && da_done_jobs.size() > 0 && da_done_jobs[0].cycle <= cycle) begin
      done_job_t job;
      job = da_done_jobs.pop_front();
      da_done = '{valid: 1'b1, rid: rid_t'(job.rid), status: job.status};
    end

    // Mshr: replay beats and payload reads held until ready
    if (!mshr_beat_active && mshr_beat_jobs.size() > 0 &&
        row_earliest[mshr_beat_jobs[0]] <= cycle) begin
      mshr_beat_active = 1'b1;
      mshr_beat_rid    = mshr_beat_jobs.pop_front();
      mshr_beat_step   = 0;
    end
    if (mshr_beat_active) begin
      mshr_beat = '{
          valid: 1'b1,
          rid: rid_t'(mshr_beat_rid),
          beat: beat_t'(mshr_beat_step),
          data: row_data[mshr_beat_rid][mshr_beat_step],
          poison: 1'b0
      };
    end
    if (!mshr_read_active && mshr_pay_jobs.size() > 0 &&
        row_earliest[mshr_pay_jobs[0]] <= cycle) begin
      mshr_read_active = 1'b1;
      mshr_read_rid    = mshr_pay_jobs.pop_front();
      mshr_read_step   = 0;
    end
    if (mshr_read_active) begin
      mshr_pay_rd = '{valid: 1'b1, rid: rid_t'(mshr_read_rid), beat: beat_t'(mshr_read_step)};
    end
    for (int index = 0; index < mshr_done_jobs.size(); index++) begin
      if (mshr_done_jobs[index].cycle <= cycle) begin
        mshr_done = '{
            valid: 1'b1,
            rid: rid_t'(mshr_done_jobs[index].rid),
            status: mshr_done_jobs[index].status
        };
        mshr_done_jobs.delete(index);
        break;
      end
    end

    // Tagpipe completions
    if (tp_done_jobs.size() > 0 && tp_done_jobs[0].cycle <= cycle) begin
      done_job_t job;
      job = tp_done_jobs.pop_front();
      tp_done = '{valid: 1'b1, rid: rid_t'(job.rid), status: job.status};
    end

    // Host: backpressure and credits
    rsp_tready = ($urandom_range(99) < ready_pct);
    for (int t = 0; t < NumTenants; t++) begin
      rsp_credit[t] = credit_tenants[t] && ($urandom_range(99) < credit_pct);
    end
  endtask

  task automatic step();
    @(negedge clk);
    if (rst_n) monitor();
    @(posedge clk);
    cycle++;
    if (cycle > int'(MaxCycles)) $fatal(1, "tb_egress: watchdog expired at cycle %0d", cycle);
    #1;
    drive();
  endtask

  function automatic bit model_busy();
    for (int row = 0; row < NumRespRows; row++) begin
      if (row_held[row]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stop taking rows, grant credits and wait until every row is free
  task automatic drain(input int limit);
    int waited = 0;
    traffic = 1'b0;
    credit_tenants = 4'hF;
    credit_pct = 50;
    ready_pct = 100;
    while (model_busy()) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "tb_egress: rows not free within %0d cycles", limit);
    end
    repeat (4) step();
    check(started_rows.size() == 0, $sformatf(
          "%0d started responses never sent", started_rows.size()));
  endtask

  task automatic set_quota(input int min, input int cap);
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t].rsp_quota.min = quota_t'(min);
      tenant_cfg[t].rsp_quota.cap = quota_t'(cap);
    end
  endtask

  // Complete responses for every tenant with credits withheld, then grant
  // credits to all and expect strict rotation
  task automatic round_robin();
    int order[$];
    int seen;
    $display("tb_egress: round robin among tenants with credits");
    for (int t = 0; t < NumTenants; t++) check(credit[t] == 0, "credits left before round robin");
    set_quota(4, 4);
    credit_tenants = 0;
    credit_pct = 0;
    ready_pct = 100;
    only_kind = K_TP_UPD;
    update_pct = 100;
    traffic = 1'b1;
    take_pct = 100;
    repeat (200) step();
    traffic = 1'b0;
    repeat (20) step();
    check(responses >= 0 && !rsp_tvalid, "response without credits");
    credit_tenants = 4'hF;
    credit_pct = 100;
    seen = port_order.size();
    repeat (4) step();
    credit_pct = 0;
    credit_tenants = 0;
    repeat (40) step();
    for (int index = seen; index < port_order.size(); index++) order.push_back(port_order[index]);
    check(order.size() == 4 * NumTenants, $sformatf("%0d responses after credits", order.size()));
    for (int index = 0; index + 1 < order.size(); index++) begin
      check(order[index+1] == (order[index] + 1) % NumTenants, $sformatf(
            "round robin order %p", order));
    end
    only_kind  = -1;
    update_pct = 40;
    set_quota(2, 8);
    drain(4000);
  endtask

  // Grant far more credits than the count holds, then send responses
  task automatic credit_saturation();
    int start;
    $display("tb_egress: credit saturation at %0d", CreditMax);
    drain(4000);
    credit_tenants = 4'b0001;
    credit_pct = 100;
    traffic = 1'b0;
    repeat (300) step();
    credit_pct = 0;
    only_tenant = 0;
    only_kind = K_TP_UPD;
    update_pct = 100;
    take_pct = 100;
    ready_pct = 100;
    traffic = 1'b1;
    start = responses;
    while (responses - start < int'(CreditMax)) begin
      step();
      if (cycle > int'(MaxCycles)) break;
    end
    repeat (100) step();
    traffic = 1'b0;
    check(responses - start == int'(CreditMax), $sformatf(
          "%0d responses on %0d credits", responses - start, CreditMax));
    check(credit[0] == 0, "model credits left");
    only_tenant = -1;
    only_kind   = -1;
    update_pct  = 40;
    drain(4000);
  endtask

  // Back-to-back lookup hits with the port always ready
  task automatic measure_cut_through(input int lookups);
    int  start_responses;
    real utilisation;
    $display("tb_egress: back-to-back cut-through lookups");
    drain(4000);
    set_quota(2, 8);
    credit_tenants = 4'hF;
    credit_pct = 100;
    ready_pct = 100;
    repeat (8) step();
    only_kind = K_DA_HIT;
    fixed_status = ST_OKAY;
    update_pct = 0;
    only_tenant = 0;
    measure_mode = 1'b1;
    traffic = 1'b1;
    start_responses = responses;
    port_beats = 0;
    first_port_beat = -1;
    while (responses - start_responses < lookups) begin
      step();
      if (cycle > int'(MaxCycles)) break;
    end
    traffic = 1'b0;
    utilisation = real'(port_beats) / real'(last_port_beat - first_port_beat + 1);
    $display("MEASURE egress_cut_through_port_utilisation %.4f beats %0d cycles %0d", utilisation,
             port_beats, last_port_beat - first_port_beat + 1);
    check(utilisation >= 0.95, "port utilisation of back-to-back hits below 95%");
    measure_mode = 1'b0;
    only_tenant = -1;
    only_kind = -1;
    fixed_status = -1;
    update_pct = 40;
    drain(4000);
  endtask

  // Isolated hits: the first beat follows the data array beat by one cycle
  task automatic directed_cut_through();
    $display("tb_egress: isolated cut-through timing");
    drain(4000);
    credit_tenants = 4'hF;
    credit_pct = 100;
    ready_pct = 100;
    only_kind = K_DA_HIT;
    update_pct = 0;
    measure_mode = 1'b1;
    only_tenant = 1;
    traffic = 1'b1;
    repeat (40) begin
      step();
      traffic = 1'b0;
      repeat (11) step();
      traffic = 1'b1;
    end
    traffic = 1'b0;
    measure_mode = 1'b0;
    only_tenant = -1;
    only_kind = -1;
    update_pct = 40;
    drain(4000);
  endtask

  // Reset in mid-traffic, then take a row in the first cycle after it
  task automatic reset_mid_traffic();
    $display("tb_egress: reset under traffic at cycle %0d", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(!rsp_tvalid, "response valid in reset");
    repeat (3) begin
      @(posedge clk);
      #1;
      drive();
      @(negedge clk);
      check(!rsp_tvalid, "response valid in reset");
    end
    reset_model();
    @(posedge clk);
    cycle++;
    #1;
    rst_n = 1'b1;
    traffic = 1'b1;
    take_pct = 100;
    credit_tenants = 4'hF;
    drive();
    check(rsp_take.valid, "no take in the first cycle after reset");
    take_pct = 70;
    repeat (2000) step();
    drain(4000);
  endtask

  initial begin
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].weight = 1;
      tag_next[t] = 0;
    end
    set_quota(2, 8);
    foreach (kind_count[kind]) kind_count[kind] = 0;
    idle_inputs();
    rsp_tready = 1'b0;
    reset_model();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Run first, while no tenant holds a credit
    round_robin();
    directed_cut_through();
    measure_cut_through(2000);

    $display("tb_egress: random traffic with backpressure and credit gaps");
    traffic = 1'b1;
    take_pct = 70;
    ready_pct = 70;
    credit_pct = 5;
    credit_tenants = 4'hF;
    repeat (20000) begin
      step();
      if (cycle % 500 == 0) credit_tenants = $urandom_range(15);
      if (cycle % 700 == 0) ready_pct = 30 + $urandom_range(70);
    end
    $display("tb_egress: cycle %0d, %0d responses, %0d cut through", cycle, responses,
             cut_throughs);
    drain(6000);

    credit_saturation();

    $display("tb_egress: random traffic with tight quotas");
    tenant_cfg[0].rsp_quota = '{min: 8'd4, cap: 8'd16};
    tenant_cfg[1].rsp_quota = '{min: 8'd1, cap: 8'd4};
    tenant_cfg[2].rsp_quota = '{min: 8'd0, cap: 8'd16};
    tenant_cfg[3].rsp_quota = '{min: 8'd2, cap: 8'd2};
    traffic = 1'b1;
    take_pct = 90;
    ready_pct = 60;
    credit_pct = 6;
    repeat (15000) begin
      step();
      if (cycle % 400 == 0) credit_tenants = $urandom_range(15);
    end
    reset_mid_traffic();
    set_quota(2, 8);

    $display("tb_egress: %0d checks, %0d responses, %0d cut through, %0d order checks", checks,
             responses, cut_throughs, order_checks);
    $display(
        "tb_egress: kinds %p, %0d payload reads, %0d mshr waits, %0d backpressure cycles, %0d credit waits",
        kind_count, payload_reads, mshr_waits, backpressure_cycles, credit_waits);
    if (responses < 5000 || credit_waits < 2000 || cut_throughs < 1000 || payload_reads < 2000 || mshr_waits < 50 ||
        order_checks < 5000) begin
      fail("too little traffic exercised the unit");
    end
    if (errors == 0) $display("tb_egress: PASS");
    else $fatal(1, "tb_egress: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

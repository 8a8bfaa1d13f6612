// MSHR proof harness

module bzt_mshr_formal
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = 2,
    parameter int unsigned NumMshrs = 4,
    parameter int unsigned NumRespRows = 4,
    parameter int unsigned NumTrackers = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input quota_cfg_t [  NumTenants-1:0] quota_any,
    input logic                          reserve_any,
    input tenant_t                       reserve_tenant_any,
    input logic                          slot_any,
    input key_t                          key_any,
    input rid_t                          rid_any,
    input logic                          decide_any,
    input mshr_cmd_t                     cmd_any,
    input logic       [             1:0] outcome_any,
    input wb_id_t                        wb_id_any,
    input logic       [  NumTenants-1:0] wb_free_any,
    input logic                          admit_early_any,
    input logic                          admit_any,
    input logic                          fill_ready_any,
    input logic                          beat_any,
    input logic       [             1:0] beat_id_any,
    input logic                          beat_error_any,
    input logic                          fwd_any,
    input logic       [             1:0] fwd_id_any,
    input logic                          fwd_poison_any,
    input write_done_t                   write_done_any,
    input logic                          rsp_ready_any,
    input logic                          pay_ready_any,
    input data_t                         pay_data_any,
    input logic                          acc_ready_any,
    input logic                          read_any,
    input logic       [             1:0] read_id_any
);

  localparam int unsigned IdW = $clog2(NumMshrs);
  localparam int unsigned KeyRows = 4;
  localparam int unsigned KeyTables = 2;
  localparam int unsigned PoolSlots = 8;

  typedef logic [IdW-1:0] id_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only, quotas fixed after it
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;
  quota_cfg_t [NumTenants-1:0] quota_q;
  logic [4:0] min_sum;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    cycle_q <= cycle_q + 1'b1;
    quota_q <= quota_any;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) assume (quota_any == quota_q);
    min_sum = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      assume (quota_any[tenant].cap <= quota_t'(7));
      assume (quota_any[tenant].min <= quota_t'(NumMshrs));
      min_sum = min_sum + 5'(quota_any[tenant].min);
    end
    assume (min_sum <= 5'(NumMshrs));
  end

  tenant_cfg_t [NumTenants-1:0] tenant_cfg;

  always_comb begin
    tenant_cfg = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      tenant_cfg[tenant].mshr_quota = quota_any[tenant];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: a reservation at S-1, the slot at S, four cycles apart
  // ---------------------------------------------------------------------------

  logic [NumTenants-1:0] can_take;
  mshr_reserve_t         reserve;
  mshr_reserve_t         reserve_q;
  slot_t                 slot;
  logic [2:0]            gap_q;

  assign reserve = '{valid: reserve_any, tenant: reserve_tenant_any};

  always_comb begin
    slot                 = '0;
    slot.valid           = reserve_q.valid || slot_any;
    slot.req_valid       = reserve_q.valid;
    slot.issue.tenant    = reserve_q.tenant;
    slot.issue.key       = key_any;
    slot.issue.rid       = rid_any;
    assume (32'(reserve_tenant_any) < NumTenants);
    assume (32'(key_any.table_id) < KeyTables);
    assume (32'(key_any.row) < KeyRows);
    assume (32'(rid_any) < NumRespRows);
    if (reserve_any) assume (can_take[reserve_tenant_any[0]] && !init_q);
    if (slot.valid) assume (gap_q >= 3'd4);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
      gap_q     <= 3'd4;
    end else begin
      reserve_q <= reserve;
      if (slot.valid) begin
        gap_q <= 3'd1;
      end else if (gap_q < 3'd4) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response rows: a waiter's row is not reused before its completion
  // ---------------------------------------------------------------------------

  logic [NumRespRows-1:0] row_busy_q;
  rsp_done_t              done;

  always_comb begin
    if (reserve_q.valid) assume (!row_busy_q[rid_any[1:0]]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_busy_q <= '0;
    end else begin
      if (done.valid) row_busy_q[done.rid[1:0]] <= 1'b0;
      if (reserve_q.valid) row_busy_q[rid_any[1:0]] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision three cycles after the slot, as tagpipe takes it
  // ---------------------------------------------------------------------------

  slot_t [2:0] slot_pipe_q;
  mshr_match_t match;
  mshr_match_t match_q;
  mshr_cmd_t   cmd;
  mshr_id_t    free_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pipe_q <= '0;
      match_q     <= '0;
    end else begin
      slot_pipe_q <= {slot_pipe_q[1:0], slot};
      if (slot_pipe_q[0].valid) match_q <= match;
    end
  end

  // A hit merges unless decode fails; a miss allocates unless the request
  // hit a way, was poisoned or failed decode
  always_comb begin
    cmd        = cmd_any;
    cmd.valid  = slot_pipe_q[2].valid && slot_pipe_q[2].req_valid;
    cmd.tenant = slot_pipe_q[2].issue.tenant;
    cmd.key    = slot_pipe_q[2].issue.key;
    cmd.rid    = slot_pipe_q[2].issue.rid;
    if (match_q.hit) begin
      cmd.cmd     = decide_any ? MSHR_CMD_MERGE : MSHR_CMD_RELEASE;
      cmd.mshr_id = match_q.mshr_id;
    end else begin
      cmd.cmd     = decide_any ? MSHR_CMD_ALLOC : MSHR_CMD_RELEASE;
      cmd.mshr_id = free_id;
    end
    assume (32'(cmd_any.wait_trk) < NumTrackers);
  end

  // ---------------------------------------------------------------------------
  // Retirement outcome three cycles after the slot that takes it
  // ---------------------------------------------------------------------------

  retire_t [2:0] retire_pipe_q;
  retire_t       retire;
  retire_ack_t   retire_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_pipe_q <= '0;
    end else begin
      retire_pipe_q <= {retire_pipe_q[1:0], slot.valid ? retire : retire_t'('0)};
    end
  end

  always_comb begin
    retire_ack         = '0;
    retire_ack.valid   = retire_pipe_q[2].valid;
    retire_ack.mshr_id = retire_pipe_q[2].mshr_id;
    retire_ack.wb_id   = wb_id_any;
    retire_ack.outcome = retire_e'(outcome_any);
    if (retire_pipe_q[2].fill_error) begin
      assume (outcome_any == RET_ERROR);
    end else begin
      assume (outcome_any != RET_ERROR);
      if (outcome_any == RET_ALLOCATE) assume (retire_pipe_q[2].has_way);
      if (outcome_any == RET_WRITE) assume (retire_pipe_q[2].changed);
      if (outcome_any == RET_DROP) assume (!retire_pipe_q[2].changed);
    end
  end

  // ---------------------------------------------------------------------------
  // Fills, admission, forwarding and copy-out, per entry
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0] ar_sent_q;
  logic [NumMshrs-1:0] from_wb_q;
  beat_t [NumMshrs-1:0] beats_q;
  logic [NumMshrs-1:0][2:0] beat_count_q;
  logic [NumMshrs-1:0][2:0] read_count_q;
  logic [NumMshrs-1:0] placed_q;
  fill_req_t fill_req;
  fill_beat_t fill_beat;
  fwd_beat_t fwd_beat;
  fill_rd_t fill_rd;
  admit_t admit;
  logic [NumMshrs-1:0] fill_final;
  logic alloc;
  logic [3:0] alloc_pipe_q;
  id_t [3:0] alloc_id_pipe_q;
  logic [3:0] admit_late_q;

  assign alloc = cmd.valid && (cmd.cmd == MSHR_CMD_ALLOC);

  always_comb begin
    fill_beat         = '0;
    fill_beat.valid   = beat_any;
    fill_beat.mshr_id = mshr_id_t'(beat_id_any);
    fill_beat.beat    = beat_t'(beat_count_q[beat_id_any]);
    fill_beat.error   = beat_error_any;
    if (beat_any) assume (ar_sent_q[beat_id_any] && (beat_count_q[beat_id_any] < 3'd4));

    fwd_beat         = '0;
    fwd_beat.valid   = fwd_any;
    fwd_beat.mshr_id = mshr_id_t'(fwd_id_any);
    fwd_beat.beat    = beat_t'(beat_count_q[fwd_id_any]);
    fwd_beat.poison  = fwd_poison_any;
    if (fwd_any) begin
      assume (from_wb_q[fwd_id_any] && (beat_count_q[fwd_id_any] < 3'd4));
      assume (!(beat_any && (beat_id_any == fwd_id_any)));
    end

    fill_rd         = '0;
    fill_rd.valid   = read_any;
    fill_rd.mshr_id = mshr_id_t'(read_id_any);
    fill_rd.beat    = beat_t'(read_count_q[read_id_any]);
    if (read_any) begin
      assume (placed_q[read_id_any] && fill_final[read_id_any] &&
              (read_count_q[read_id_any] < 3'd4));
    end

    // The sketch answers two or four cycles after the allocation
    admit         = '0;
    admit.valid   = (alloc_pipe_q[1] && !admit_late_q[1]) || (alloc_pipe_q[3] && admit_late_q[3]);
    admit.mshr_id = mshr_id_t'(alloc_pipe_q[1] && !admit_late_q[1] ? alloc_id_pipe_q[1] :
                                                                     alloc_id_pipe_q[3]);
    admit.admit   = admit_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_sent_q       <= '0;
      from_wb_q       <= '0;
      beat_count_q    <= '0;
      read_count_q    <= '0;
      placed_q        <= '0;
      alloc_pipe_q    <= '0;
      alloc_id_pipe_q <= '0;
      admit_late_q    <= '0;
    end else begin
      alloc_pipe_q    <= {alloc_pipe_q[2:0], alloc};
      alloc_id_pipe_q <= {alloc_id_pipe_q[2:0], id_t'(free_id)};
      admit_late_q    <= {admit_late_q[2:0], admit_early_any};
      if (fill_req.valid && fill_ready_any) ar_sent_q[id_t'(fill_req.mshr_id)] <= 1'b1;
      if (beat_any) beat_count_q[beat_id_any] <= beat_count_q[beat_id_any] + 1'b1;
      if (fwd_any) beat_count_q[fwd_id_any] <= beat_count_q[fwd_id_any] + 1'b1;
      if (read_any) read_count_q[read_id_any] <= read_count_q[read_id_any] + 1'b1;
      if (retire_ack.valid && (retire_ack.outcome == RET_ALLOCATE)) begin
        placed_q[id_t'(retire_ack.mshr_id)] <= 1'b1;
      end
      if (alloc) begin
        ar_sent_q[id_t'(free_id)]    <= 1'b0;
        from_wb_q[id_t'(free_id)]    <= cmd.from_wb;
        beat_count_q[id_t'(free_id)] <= '0;
        read_count_q[id_t'(free_id)] <= '0;
        placed_q[id_t'(free_id)]     <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gradacc: every accepted beat returns three cycles later
  // ---------------------------------------------------------------------------

  acc_in_t  acc_in;
  acc_out_t [2:0] acc_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_pipe_q <= '0;
    end else begin
      acc_pipe_q[0]         <= '0;
      acc_pipe_q[0].valid   <= acc_in.valid && acc_ready_any;
      acc_pipe_q[0].src     <= ACC_SRC_MSHR;
      acc_pipe_q[0].beat    <= acc_in.beat;
      acc_pipe_q[0].mshr_id <= acc_in.mshr_id;
      acc_pipe_q[0].rid     <= acc_in.rid;
      acc_pipe_q[0].poison  <= acc_in.poison;
      acc_pipe_q[2:1]       <= acc_pipe_q[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  bzt_mshr #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (1'b1)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tenant_cfg_i    (tenant_cfg),
      .reserve_i       (reserve),
      .can_take_o      (can_take),
      .slot_i          (slot),
      .match_o         (match),
      .free_id_o       (free_id),
      .cmd_i           (cmd),
      .retire_o        (retire),
      .retire_pending_o(),
      .retire_ack_i    (retire_ack),
      .wb_free_i       (wb_free_any),
      .effect_o        (),
      .admit_i         (admit),
      .fill_req_o      (fill_req),
      .fill_ready_i    (fill_ready_any),
      .fill_beat_i     (fill_beat),
      .fwd_beat_i      (fwd_beat),
      .write_done_i    (write_done_any),
      .rsp_beat_o      (),
      .rsp_beat_ready_i(rsp_ready_any),
      .pay_rd_o        (),
      .pay_rd_ready_i  (pay_ready_any),
      .pay_data_i      (pay_data_any),
      .acc_o           (acc_in),
      .acc_ready_i     (acc_ready_any),
      .acc_i           (acc_pipe_q[2]),
      .done_o          (done),
      .err_o           (),
      .fill_final_o    (fill_final),
      .fill_rd_i       (fill_rd),
      .fill_data_o     (),
      .wb_copy_o       ()
  );

  // ---------------------------------------------------------------------------
  // Retirement bound environment
  // ---------------------------------------------------------------------------

`ifdef BOUND
  // Answer within the latency L and stall no input more than K cycles in a
  // row. A free write-back entry is taken only by a slot, so its offer falls
  // only in the cycle after one.
  localparam int unsigned EnvLatency = `ENV_LATENCY;
  localparam int unsigned EnvStall = `ENV_STALL;

  logic [NumMshrs-1:0][7:0] alloc_age_q;
  logic [NumMshrs-1:0][7:0] ar_age_q;
  logic [NumMshrs-1:0] beat_due;
  logic [NumMshrs-1:0] fwd_due;
  logic [NumMshrs-1:0] read_due;
  logic [NumMshrs-1:0] waiting;
  logic [NumMshrs-1:0] older_read;
  logic [3:0] ar_stall_q;
  logic [3:0] rsp_stall_q;
  logic [3:0] pay_stall_q;
  logic [3:0] acc_stall_q;
  logic [3:0] read_stall_q;
  logic [3:0] slot_stall_q;
  logic [NumTenants-1:0][3:0] wb_stall_q;
  logic [NumTenants-1:0] wb_free_q;
  logic slot_q;

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      beat_due[entry] = u_mshr.valid_q[entry] && ar_sent_q[entry] && (beat_count_q[entry] < 3'd4);
      fwd_due[entry]  = u_mshr.valid_q[entry] && from_wb_q[entry] && (beat_count_q[entry] < 3'd4);
      read_due[entry] = placed_q[entry] && fill_final[entry] && (read_count_q[entry] < 3'd4);
      waiting[entry]  = u_mshr.valid_q[entry] && u_mshr.u_fill.wait_q[entry];
    end

    // Meet the deadlines of each entry
    for (int entry = 0; entry < NumMshrs; entry++) begin
      assume (!(beat_due[entry] && (ar_age_q[entry] >= 8'(EnvLatency))));
      assume (!(fwd_due[entry] && (alloc_age_q[entry] >= 8'(EnvLatency))));
      assume (!(waiting[entry] && (alloc_age_q[entry] >= 8'(EnvLatency))));
    end

    // Serve copy reads oldest first
    for (int entry = 0; entry < NumMshrs; entry++) begin
      older_read[entry] = 1'b0;
      for (int other = 0; other < NumMshrs; other++) begin
        if (read_due[other] && (alloc_age_q[other] > alloc_age_q[entry])) older_read[entry] = 1'b1;
      end
    end
    if (read_any) assume (!older_read[read_id_any]);

    // Limit stalls to K cycles in a row
    if (fill_req.valid && (ar_stall_q >= 4'(EnvStall))) assume (fill_ready_any);
    if (rsp_stall_q >= 4'(EnvStall)) assume (rsp_ready_any);
    if (pay_stall_q >= 4'(EnvStall)) assume (pay_ready_any);
    if (acc_stall_q >= 4'(EnvStall)) assume (acc_ready_any);
    if ((read_due != '0) && (read_stall_q >= 4'(EnvStall))) assume (read_any);
    if ((gap_q >= 3'd4) && (slot_stall_q >= 4'(EnvStall)) && !init_q) assume (slot.valid);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (wb_stall_q[tenant] >= 4'(EnvStall)) assume (wb_free_any[tenant]);
      if (wb_free_q[tenant] && !slot_q && !init_q) assume (wb_free_any[tenant]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_age_q  <= '0;
      ar_age_q     <= '0;
      ar_stall_q   <= '0;
      rsp_stall_q  <= '0;
      pay_stall_q  <= '0;
      acc_stall_q  <= '0;
      read_stall_q <= '0;
      slot_stall_q <= '0;
      wb_stall_q   <= '0;
      wb_free_q    <= '0;
      slot_q       <= 1'b0;
    end else begin
      wb_free_q    <= wb_free_any;
      slot_q       <= slot.valid;
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (alloc_age_q[entry] != '1) alloc_age_q[entry] <= alloc_age_q[entry] + 1'b1;
        if (ar_age_q[entry] != '1) ar_age_q[entry] <= ar_age_q[entry] + 1'b1;
      end
      if (fill_req.valid && fill_ready_any) ar_age_q[id_t'(fill_req.mshr_id)] <= '0;
      if (alloc) alloc_age_q[id_t'(free_id)] <= '0;
      ar_stall_q   <= (fill_req.valid && !fill_ready_any) ? ar_stall_q + 1'b1 : '0;
      rsp_stall_q  <= rsp_ready_any ? '0 : rsp_stall_q + 1'b1;
      pay_stall_q  <= pay_ready_any ? '0 : pay_stall_q + 1'b1;
      acc_stall_q  <= acc_ready_any ? '0 : acc_stall_q + 1'b1;
      read_stall_q <= ((read_due != '0) && !read_any) ? read_stall_q + 1'b1 : '0;
      slot_stall_q <= ((gap_q >= 3'd4) && !slot.valid) ? slot_stall_q + 1'b1 : '0;
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        wb_stall_q[tenant] <= wb_free_any[tenant] ? '0 : wb_stall_q[tenant] + 1'b1;
      end
    end
  end

  // Show an entry freed after a hold close to the bound
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_mshr.free_now && (u_mshr.u_rules.u_held.count_q[u_mshr.free_pick] >= (`MSHR_BOUND - 8)));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Error paths
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0] taken_clean_q;
  logic [NumMshrs-1:0] beat_failed_q;
  logic [NumMshrs-1:0] write_failed_q;
  logic [NumMshrs-1:0] copy_write_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_clean_q       <= '0;
      beat_failed_q       <= '0;
      write_failed_q      <= '0;
      copy_write_failed_q <= '0;
    end else begin
      taken_clean_q <= u_mshr.valid_q & ~u_mshr.open_q & ~u_mshr.u_fill.error_q;
      if (beat_any && beat_error_any) beat_failed_q[beat_id_any] <= 1'b1;
      if (write_done_any.valid && write_done_any.error) begin
        write_failed_q      <= write_failed_q | (u_mshr.valid_q & u_mshr.u_fill.wait_q);
        copy_write_failed_q <= copy_write_failed_q | (u_mshr.valid_q & from_wb_q);
      end
      if (alloc) begin
        beat_failed_q[id_t'(free_id)]       <= 1'b0;
        write_failed_q[id_t'(free_id)]      <= 1'b0;
        copy_write_failed_q[id_t'(free_id)] <= 1'b0;
      end
    end
  end

  // Restate the unit's error assertions as single expressions
  always_comb begin
    if (rst_ni) begin
      CopyWaitsForNoWrite: assert ((u_mshr.u_fill.wait_q & u_mshr.u_fill.from_wb_q) == '0);
      if (u_mshr.taken) begin
        TakenErrorCurrent: assert (u_mshr.retire_q.fill_error == u_mshr.u_fill.error_q[u_mshr.taken_id]);
      end
      NoErrorAfterTaken: assert ((taken_clean_q & u_mshr.u_fill.error_q) == '0);
    end
  end

  // Show errored fills and writes ending in a free
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_mshr.free_now && beat_failed_q[u_mshr.free_pick]);
      cover (u_mshr.free_now && write_failed_q[u_mshr.free_pick]);
      cover (u_mshr.free_now && copy_write_failed_q[u_mshr.free_pick]);
      cover (retire_ack.valid && (retire_ack.outcome == RET_ERROR));
    end
  end

  // ---------------------------------------------------------------------------
  // The issue and retirement models agree with the unit
  // ---------------------------------------------------------------------------

  // Count each reservation from the slot to its command, keep one slot in the
  // pipeline and acknowledge only a retirement taken, because an induction
  // step starts from any state
  logic [NumTenants-1:0][3:0] in_flight;

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      in_flight[tenant] = 4'(reserve_q.valid && (reserve_q.tenant == tenant_t'(tenant)));
      for (int stage = 0; stage < 3; stage++) begin
        in_flight[tenant] = in_flight[tenant] +
            4'(slot_pipe_q[stage].valid && slot_pipe_q[stage].req_valid &&
               (slot_pipe_q[stage].issue.tenant == tenant_t'(tenant)));
      end
    end
    if (rst_ni) begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        assert (4'(u_mshr.u_rules.reserved_q[tenant]) == in_flight[tenant]);
      end
      for (int stage = 0; stage < 3; stage++) begin
        if (slot_pipe_q[stage].valid) assert (gap_q == 3'(stage + 1));
        if (retire_pipe_q[stage].valid) begin
          assert (slot_pipe_q[stage].valid);
          assert (u_mshr.valid_q[id_t'(retire_pipe_q[stage].mshr_id)] &&
                  !u_mshr.open_q[id_t'(retire_pipe_q[stage].mshr_id)] &&
                  !u_mshr.retired_q[id_t'(retire_pipe_q[stage].mshr_id)]);
        end
      end
    end
  end

  // Keep the fill model's counts in range, its copies flagged as the unit's,
  // and the gradacc model's beats as the checker's record of them
  always_comb begin
    if (rst_ni) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        assert (beat_count_q[entry] <= 3'd4);
        assert (read_count_q[entry] <= 3'd4);
        assert (from_wb_q[entry] == u_mshr.u_fill.from_wb_q[entry]);
      end
      for (int stage = 0; stage < 3; stage++) begin
        assert (acc_pipe_q[stage].valid == u_mshr.u_rules.acc_valid_q[stage]);
        if (acc_pipe_q[stage].valid) begin
          assert (acc_pipe_q[stage].src == ACC_SRC_MSHR);
          assert (acc_pipe_q[stage].mshr_id == u_mshr.u_rules.acc_entry_q[stage]);
          assert (acc_pipe_q[stage].beat == u_mshr.u_rules.acc_beat_q[stage]);
          assert (acc_pipe_q[stage].rid == u_mshr.u_rules.acc_rid_q[stage]);
        end
      end
    end
  end

`ifdef LOOKUP_ONLY
  // ---------------------------------------------------------------------------
  // Lookup traffic and the fill stages of each entry
  // ---------------------------------------------------------------------------

  // Issue lookups only. With updates the fill-error rules are proved to the
  // depth of the check task, because their update beats in gradacc are not
  // yet tied to the waiter that sent them.
  always_comb begin
    if (!init_q) assume (cmd_any.opcode == OP_LOOKUP);
    if (rst_ni) begin
      // Keep every update flag clear
      assert (u_mshr.u_fill.u_replay.update_q == '0);
      assert (u_mshr.u_fill.u_replay.lead_update_q == '0);
      assert (!u_mshr.u_fill.u_replay.next_update_q);
      assert (!u_mshr.u_fill.u_replay.current_update_q);
      assert (u_mshr.u_fill.u_replay.fifo_update_q == '0);
      assert (u_mshr.u_fill.u_replay.scoreboard_q == '0);
      assert (u_mshr.u_fill.u_replay.chain_valid_q == '0);
      assert (u_mshr.u_fill.u_replay.acc_sent_q == '0);
      assert (u_mshr.u_fill.u_replay.results_q == '0);
      assert (u_mshr.u_rules.acc_valid_q == '0);
    end
  end

  logic [NumMshrs-1:0] requested;
  logic [NumMshrs-1:0] no_fill;

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      requested[entry] = fill_req.valid && (id_t'(fill_req.mshr_id) == id_t'(entry));
      no_fill[entry] = !from_wb_q[entry] && !u_mshr.u_fill.ar_q[entry] && !ar_sent_q[entry] &&
                       !requested[entry];
    end
    if (rst_ni) begin
      // Offer only settled entries, with their error as it stands
      if (fill_req.valid) assert (32'(fill_req.mshr_id) < NumMshrs);
      if (u_mshr.retire_q.valid) begin
        assert (32'(u_mshr.retire_q.mshr_id) < NumMshrs);
        assert (u_mshr.valid_q[id_t'(u_mshr.retire_q.mshr_id)] &&
                u_mshr.open_q[id_t'(u_mshr.retire_q.mshr_id)] &&
                (u_mshr.u_fill.settled_q[id_t'(u_mshr.retire_q.mshr_id)] == '1) &&
                (u_mshr.retire_q.fill_error ==
                 u_mshr.u_fill.error_q[id_t'(u_mshr.retire_q.mshr_id)]));
      end

      // Place each entry in one fill stage and settle only arrived beats
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (u_mshr.valid_q[entry]) begin
          if (!u_mshr.open_q[entry]) assert (u_mshr.u_fill.settled_q[entry] == '1);
          for (int bank = 0; bank < NumBanks; bank++) begin
            if (u_mshr.u_fill.settled_q[entry][bank]) begin
              assert ((beat_count_q[entry] > 3'(bank)) || no_fill[entry]);
            end
          end
          if (!from_wb_q[entry] && !ar_sent_q[entry]) assert (beat_count_q[entry] == '0);
          if (no_fill[entry]) begin
            assert (u_mshr.u_fill.error_q[entry] && (u_mshr.u_fill.settled_q[entry] == '1) &&
                    !u_mshr.u_fill.wait_q[entry]);
          end
          if (u_mshr.u_fill.wait_q[entry]) assert (u_mshr.u_fill.ar_q[entry]);
          if (u_mshr.u_fill.ar_q[entry] || requested[entry]) begin
            assert (!from_wb_q[entry] && !ar_sent_q[entry] && !u_mshr.u_fill.error_q[entry] &&
                    (u_mshr.u_fill.settled_q[entry] == '0) && !u_mshr.u_rules.failed_q[entry]);
          end
          if (requested[entry]) assert (!u_mshr.u_fill.ar_q[entry] && !u_mshr.u_fill.wait_q[entry]);
          if (from_wb_q[entry]) assert (!ar_sent_q[entry]);
          if (!from_wb_q[entry] && u_mshr.u_rules.failed_q[entry]) assert (no_fill[entry]);
        end else begin
          assert (!requested[entry]);
          assert ((!from_wb_q[entry] && !ar_sent_q[entry]) || (beat_count_q[entry] == 3'd4));
        end
      end

      // Pool only arrived, unsettled beats, one per entry and bank
      for (int slot = 0; slot < PoolSlots; slot++) begin
        if (u_mshr.u_fill.u_buffer.slot_valid_q[slot]) begin
          assert (u_mshr.valid_q[id_t'(u_mshr.u_fill.u_buffer.slot_id_q[slot])]);
          assert (beat_count_q[id_t'(u_mshr.u_fill.u_buffer.slot_id_q[slot])] >
                  3'(u_mshr.u_fill.u_buffer.slot_beat_q[slot]));
          assert (!u_mshr.u_fill.settled_q[id_t'(u_mshr.u_fill.u_buffer.slot_id_q[slot])]
                                          [u_mshr.u_fill.u_buffer.slot_beat_q[slot]]);
          for (int other = slot + 1; other < PoolSlots; other++) begin
            if (u_mshr.u_fill.u_buffer.slot_valid_q[other] &&
                (u_mshr.u_fill.u_buffer.slot_beat_q[other] ==
                 u_mshr.u_fill.u_buffer.slot_beat_q[slot])) begin
              assert (id_t'(u_mshr.u_fill.u_buffer.slot_id_q[other]) !=
                      id_t'(u_mshr.u_fill.u_buffer.slot_id_q[slot]));
            end
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability of the rule triggers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      cover (cmd.valid && (cmd.cmd == MSHR_CMD_MERGE));
      cover (alloc && cmd_any.wait_write);
      cover (fill_req.valid && fill_ready_any && u_mshr.u_fill.trk_q[id_t'(fill_req.mshr_id)] != '0);
      cover (retire_ack.valid && (retire_ack.outcome == RET_ALLOCATE));
      cover (u_mshr.free_now);
      cover (!can_take[0] && (quota_any[0].cap != '0) && (u_mshr.valid_q != '1));
    end
  end

endmodule

`ifndef MSHR_BOUND
`define MSHR_BOUND 0
`endif
`ifndef ENV_LATENCY
`define ENV_LATENCY 0
`endif
`ifndef ENV_STALL
`define ENV_STALL 0
`endif

bind bzt_mshr bzt_mshr_rules #(
    .NumTenants (NumTenants),
    .NumMshrs   (NumMshrs),
    .NumTrackers(4),
    .NumRespRows(4),
    .EnvLatency (`ENV_LATENCY),
    .EnvStall   (`ENV_STALL),
    .RetireBound(`MSHR_BOUND),
    .FullCheck  (1'b1)
) u_rules (
    `include "bzt_mshr_ports.svh"
);

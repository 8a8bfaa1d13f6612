// Miss status holding registers

module bzt_mshr
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter bit Training = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  tenant_cfg_t   [NumTenants-1:0] tenant_cfg_i,
    input  mshr_reserve_t                  reserve_i,
    output logic          [NumTenants-1:0] can_take_o,
    input  slot_t                          slot_i,
    output mshr_match_t                    match_o,
    output mshr_id_t                       free_id_o,
    input  mshr_cmd_t                      cmd_i,
    output retire_t                        retire_o,
    output logic                           retire_pending_o,
    input  retire_ack_t                    retire_ack_i,
    input  logic          [NumTenants-1:0] wb_free_i,
    output effect_t       [           1:0] effect_o,
    input  admit_t                         admit_i,
    output fill_req_t                      fill_req_o,
    input  logic                           fill_ready_i,
    input  fill_beat_t                     fill_beat_i,
    input  fwd_beat_t                      fwd_beat_i,
    input  write_done_t                    write_done_i,
    output rsp_beat_t                      rsp_beat_o,
    input  logic                           rsp_beat_ready_i,
    output pay_rd_t                        pay_rd_o,
    input  logic                           pay_rd_ready_i,
    input  data_t                          pay_data_i,
    output acc_in_t                        acc_o,
    input  logic                           acc_ready_i,
    input  acc_out_t                       acc_i,
    output rsp_done_t                      done_o,
    output err_evt_t                       err_o,
    output logic          [  NumMshrs-1:0] fill_final_o,
    input  fill_rd_t                       fill_rd_i,
    output data_t                          fill_data_o,
    output wb_copy_t                       wb_copy_o
);

  `include "bzt_assert.svh"

  localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1;
  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned RowIdxW = (NumRespRows > 1) ? $clog2(NumRespRows) : 1;
  localparam int unsigned CountW = RidW + 1;

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0] valid_q, valid_d;
  logic [NumMshrs-1:0] open_q, open_d;
  key_t    [NumMshrs-1:0] key_q;
  tenant_t [NumMshrs-1:0] tenant_q;
  addr_t   [NumMshrs-1:0] addr_q;
  format_e [NumMshrs-1:0] format_q;
  set_t    [NumMshrs-1:0] set_q;
  logic    [NumMshrs-1:0] has_way_q;
  way_t    [NumMshrs-1:0] way_q;
  logic    [NumMshrs-1:0] victim_valid_q;
  key_t    [NumMshrs-1:0] victim_key_q;
  logic [NumMshrs-1:0] hold_q, hold_d;
  logic [NumMshrs-1:0][IdW-1:0] hold_id_q, hold_id_d;
  logic [NumMshrs-1:0] led_q, led_d;
  logic [NumMshrs-1:0] admit_seen_q, admit_seen_d;
  logic [NumMshrs-1:0] admit_q, admit_d;
  logic [NumMshrs-1:0] window_q, window_d;
  logic [NumMshrs-1:0] changed_q, changed_d;
  logic [NumMshrs-1:0][1:0][CountW-1:0] count_q, count_d;
  logic [NumMshrs-1:0] retired_q, retired_d;
  retire_e [NumMshrs-1:0] outcome_q, outcome_d;
  wb_id_t [NumMshrs-1:0] wb_dest_q, wb_dest_d;
  logic [NumMshrs-1:0][NumBanks-1:0] read_mask_q, read_mask_d;
  logic [NumMshrs-1:0] copy_wait_q, copy_wait_d;
  logic [NumMshrs-1:0] copy_done_q, copy_done_d;

  logic [NumMshrs-1:0] fill_done;
  logic [NumMshrs-1:0] fill_error;
  logic [NumMshrs-1:0] err_pending;
  logic [NumMshrs-1:0] busy;
  logic [NumMshrs-1:0] final_row;

  // ---------------------------------------------------------------------------
  // Commands at the decision
  // ---------------------------------------------------------------------------

  logic                free_valid_q;
  logic [     IdW-1:0] free_id_q;
  logic                alloc;
  logic                merge;
  logic                release_cmd;
  logic [     IdW-1:0] merge_id;
  logic                cmd_update;

  assign alloc       = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_ALLOC);
  assign merge       = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_MERGE);
  assign release_cmd = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_RELEASE);
  assign merge_id    = IdW'(cmd_i.mshr_id);
  assign cmd_update  = Training && (cmd_i.opcode == OP_UPDATE);

  // ---------------------------------------------------------------------------
  // Key match at the slot, closed to the entry retired in the same slot
  // ---------------------------------------------------------------------------

  logic                       taken;

  logic                       retire_offer;
  logic        [     IdW-1:0] taken_id;
  logic        [NumMshrs-1:0] key_hit;
  logic        [NumMshrs-1:0] cam_hit;
  logic        [     IdW-1:0] cam_id;
  logic        [NumMshrs-1:0] older_hit;
  logic        [     IdW-1:0] older_id;
  mshr_match_t                match_q;
  logic                       older_valid_q;
  logic        [     IdW-1:0] older_id_q;
  retire_t                    retire_q;

  assign taken    = slot_i.valid && retire_offer;
  assign taken_id = IdW'(retire_q.mshr_id);

  always_comb begin
    cam_id   = '0;
    older_id = '0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      key_hit[entry] = valid_q[entry] && (key_q[entry] == slot_i.issue.key);
      cam_hit[entry] = key_hit[entry] && open_q[entry] && !(taken && (taken_id == IdW'(entry)));
      // The newest closed entry of the key, which no later entry follows yet
      older_hit[entry] = key_hit[entry] && !cam_hit[entry] && !led_q[entry];
      if (cam_hit[entry]) cam_id = cam_id | IdW'(entry);
      if (older_hit[entry]) older_id = older_id | IdW'(entry);
    end
  end

  // Keep the closed entry of the key until the slot's command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_valid_q <= 1'b0;
      older_id_q    <= '0;
    end else if (slot_i.valid) begin
      older_valid_q <= slot_i.req_valid && (older_hit != '0);
      older_id_q    <= older_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q.hit     <= slot_i.valid && slot_i.req_valid && (cam_hit != '0);
      match_q.mshr_id <= mshr_id_t'(cam_id);
    end
  end

  assign match_o = match_q;

  // ---------------------------------------------------------------------------
  // Admission window: no entry retires without its result or frees before
  // the window ends, so a late result can never reach a later occupant
  // ---------------------------------------------------------------------------

  logic [AdmitWindow-1:0]          window_valid_q;
  logic [AdmitWindow-1:0][IdW-1:0] window_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      window_id_q    <= '0;
    end else begin
      window_valid_q <= {window_valid_q[AdmitWindow-2:0], alloc};
      window_id_q    <= {window_id_q[AdmitWindow-2:0], free_id_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement offer
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0] changed_now;
  logic [NumMshrs-1:0] retire_ready;
  logic [     IdW-1:0] retire_start_q;
  logic                retire_pick_valid;
  logic [     IdW-1:0] retire_pick;

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      changed_now[entry] = changed_q[entry] || (merge && cmd_update && (merge_id == IdW'(entry)));
      retire_ready[entry] = valid_q[entry] && open_q[entry] && fill_done[entry] &&
                            (admit_seen_q[entry] || window_q[entry]) &&
                            (!changed_now[entry] || fill_error[entry] ||
                             wb_free_i[TenantIdxW'(tenant_q[entry])]) &&
                            !(taken && (taken_id == IdW'(entry)));
    end
  end

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_retire_rr (
      .req_i  (retire_ready),
      .start_i(retire_start_q),
      .valid_o(retire_pick_valid),
      .index_o(retire_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q       <= '0;
      retire_start_q <= '0;
    end else begin
      retire_q <= '{
          valid: retire_pick_valid,
          mshr_id: mshr_id_t'(retire_pick),
          tenant: tenant_q[retire_pick],
          key: key_q[retire_pick],
          addr: addr_q[retire_pick],
          set: set_q[retire_pick],
          has_way: has_way_q[retire_pick],
          way: way_q[retire_pick],
          victim_valid: victim_valid_q[retire_pick],
          victim_key: victim_key_q[retire_pick],
          admit: admit_q[retire_pick],
          changed: changed_now[retire_pick] && !fill_error[retire_pick],
          fill_error: fill_error[retire_pick]
      };
      if (taken) retire_start_q <= taken_id + 1'b1;
    end
  end

  // Check the write-back entry of a changed row again in the slot cycle,
  // because the slot before may have taken the last one after the offer was
  // registered
  always_comb begin
    retire_offer = retire_q.valid && (!retire_q.changed || wb_free_i[TenantIdxW'(retire_q.tenant)]);
    retire_o = retire_q;
    retire_o.valid = retire_offer;
  end

  assign retire_pending_o = retire_offer;

  // ---------------------------------------------------------------------------
  // Effects at the retirement ack
  // ---------------------------------------------------------------------------

  effect_t [1:0] effect_q;
  logic [IdW-1:0] ack_id;

  assign ack_id = IdW'(retire_ack_i.mshr_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      effect_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        effect_q[epoch] <= '{
            valid: retire_ack_i.valid && (count_q[ack_id][epoch] != '0),
            tenant: tenant_q[ack_id],
            epoch: epoch[0],
            count: count_q[ack_id][epoch]
        };
      end
    end
  end

  assign effect_o = effect_q;

  // ---------------------------------------------------------------------------
  // Copy-out and freeing
  // ---------------------------------------------------------------------------

  logic                    copy_idle;
  logic                    copy_start;
  logic     [     IdW-1:0] copy_pick;
  logic                    copy_done;
  mshr_id_t                copy_done_id;
  logic     [NumMshrs-1:0] free_ready;
  logic                    free_now;
  logic     [     IdW-1:0] free_pick;

  logic                    copy_any;
  logic     [     IdW-1:0] copy_next_q;

  // Rotate the copy turn so that a steady run of copies from low entries
  // cannot hold back a copy waiting in a higher entry
  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_copy_pick (
      .req_i  (copy_wait_q & final_row),
      .start_i(copy_next_q),
      .valid_o(copy_any),
      .index_o(copy_pick)
  );

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_free_pick (
      .req_i  (free_ready),
      .start_i('0),
      .valid_o(free_now),
      .index_o(free_pick)
  );

  assign copy_start = copy_idle && copy_any;

  if (Training) begin : g_copy_turn
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_next_q <= '0;
      end else if (copy_start) begin
        copy_next_q <= copy_pick + 1'b1;
      end
    end
  end else begin : g_no_copy_turn
    assign copy_next_q = '0;
  end

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      final_row[entry] = valid_q[entry] && fill_done[entry] && !fill_error[entry] && !busy[entry];
      free_ready[entry] = valid_q[entry] && retired_q[entry] && !busy[entry] &&
                          !err_pending[entry] && window_q[entry] &&
                          ((outcome_q[entry] == RET_ALLOCATE) ? (read_mask_q[entry] == '1) :
                           (outcome_q[entry] == RET_WRITE) ? copy_done_q[entry] : 1'b1);
    end
  end

  assign fill_final_o = final_row;

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------

  logic           freed_q;
  logic [IdW-1:0] freed_id_q;
  logic           hold_new;
  logic [IdW-1:0] hold_target;

  // An entry freed in a cycle is not offered again before the next, so the
  // registered free still names it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q    <= 1'b0;
      freed_id_q <= '0;
    end else begin
      freed_q    <= free_now;
      freed_id_q <= free_pick;
    end
  end

  // Hold a new entry behind a closed entry of its key still valid, or
  // behind the entry that one was held behind when it was freed since the slot
  assign hold_target = valid_q[older_id_q] ? older_id_q : hold_id_q[older_id_q];
  assign hold_new    = alloc && older_valid_q &&
                       (valid_q[older_id_q] || (hold_q[older_id_q] && valid_q[hold_target]));

  always_comb begin
    valid_d      = valid_q;
    open_d       = open_q;
    hold_d       = hold_q;
    hold_id_d    = hold_id_q;
    led_d        = led_q;
    admit_seen_d = admit_seen_q;
    admit_d      = admit_q;
    window_d     = window_q;
    changed_d    = changed_q;
    count_d      = count_q;
    retired_d    = retired_q;
    outcome_d    = outcome_q;
    wb_dest_d    = wb_dest_q;
    read_mask_d  = read_mask_q;
    copy_wait_d  = copy_wait_q;
    copy_done_d  = copy_done_q;

    // Release entries held behind the entry freed last cycle, or pass them
    // to the entry it was itself held behind
    if (freed_q) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (hold_q[entry] && (hold_id_q[entry] == freed_id_q)) begin
          if (hold_q[freed_id_q]) hold_id_d[entry] = hold_id_q[freed_id_q];
          else hold_d[entry] = 1'b0;
        end
      end
    end

    // A held entry freed with no follower leaves its own leader the newest
    // entry of the key
    if (freed_q && hold_q[freed_id_q] && !led_q[freed_id_q]) begin
      led_d[hold_id_q[freed_id_q]] = 1'b0;
    end

    // Admission
    if (admit_i.valid && valid_q[IdW'(admit_i.mshr_id)]) begin
      admit_seen_d[IdW'(admit_i.mshr_id)] = 1'b1;
      admit_d[IdW'(admit_i.mshr_id)] = admit_i.admit;
    end
    if (window_valid_q[AdmitWindow-1]) window_d[window_id_q[AdmitWindow-1]] = 1'b1;

    // Merge
    if (merge) begin
      if (cmd_update) changed_d[merge_id] = 1'b1;
      count_d[merge_id][cmd_i.epoch] = count_q[merge_id][cmd_i.epoch] + 1'b1;
    end

    // Retirement taken in the slot, then its ack
    if (taken) open_d[taken_id] = 1'b0;
    if (retire_ack_i.valid) begin
      retired_d[ack_id]   = 1'b1;
      outcome_d[ack_id]   = retire_ack_i.outcome;
      wb_dest_d[ack_id]   = retire_ack_i.wb_id;
      copy_wait_d[ack_id] = retire_ack_i.outcome == RET_WRITE;
    end

    // Copy-out
    if (fill_rd_i.valid) read_mask_d[IdW'(fill_rd_i.mshr_id)][fill_rd_i.beat] = 1'b1;
    if (copy_start) copy_wait_d[copy_pick] = 1'b0;
    if (copy_done) copy_done_d[IdW'(copy_done_id)] = 1'b1;

    // Free one entry a cycle
    if (free_now) valid_d[free_pick] = 1'b0;

    // Allocate the offered entry
    if (alloc) begin
      valid_d[free_id_q]              = 1'b1;
      open_d[free_id_q]               = 1'b1;
      hold_d[free_id_q]               = hold_new;
      led_d[free_id_q]                = 1'b0;
      hold_id_d[free_id_q]            = hold_target;
      admit_seen_d[free_id_q]         = 1'b0;
      admit_d[free_id_q]              = 1'b0;
      window_d[free_id_q]             = 1'b0;
      changed_d[free_id_q]            = cmd_update;
      count_d[free_id_q]              = '0;
      count_d[free_id_q][cmd_i.epoch] = CountW'(1);
      retired_d[free_id_q]            = 1'b0;
      read_mask_d[free_id_q]          = '0;
      copy_wait_d[free_id_q]          = 1'b0;
      copy_done_d[free_id_q]          = 1'b0;
      if (hold_new) led_d[hold_target] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      open_q       <= '0;
      hold_q       <= '0;
      led_q        <= '0;
      hold_id_q    <= '0;
      admit_seen_q <= '0;
      admit_q      <= '0;
      window_q     <= '0;
      count_q      <= '0;
      retired_q    <= '0;
      outcome_q    <= '0;
      read_mask_q  <= '0;
    end else begin
      valid_q      <= valid_d;
      open_q       <= open_d;
      hold_q       <= hold_d;
      led_q        <= led_d;
      hold_id_q    <= hold_id_d;
      admit_seen_q <= admit_seen_d;
      admit_q      <= admit_d;
      window_q     <= window_d;
      count_q      <= count_d;
      retired_q    <= retired_d;
      outcome_q    <= outcome_d;
      read_mask_q  <= read_mask_d;
    end
  end

  // Fields written once at allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q          <= '0;
      tenant_q       <= '0;
      addr_q         <= '0;
      set_q          <= '0;
      has_way_q      <= '0;
      way_q          <= '0;
      victim_valid_q <= '0;
    end else if (alloc) begin
      key_q[free_id_q]          <= cmd_i.key;
      tenant_q[free_id_q]       <= cmd_i.tenant;
      addr_q[free_id_q]         <= cmd_i.addr;
      set_q[free_id_q]          <= cmd_i.set;
      has_way_q[free_id_q]      <= cmd_i.has_way;
      way_q[free_id_q]          <= cmd_i.way;
      victim_valid_q[free_id_q] <= cmd_i.victim_valid;
    end
  end

  // Keep changed rows, victim keys, formats and write-back copies only where
  // rows are updated and written back
  if (Training) begin : g_write_back
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        changed_q   <= '0;
        wb_dest_q   <= '0;
        copy_wait_q <= '0;
        copy_done_q <= '0;
      end else begin
        changed_q   <= changed_d;
        wb_dest_q   <= wb_dest_d;
        copy_wait_q <= copy_wait_d;
        copy_done_q <= copy_done_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        victim_key_q <= '0;
        format_q     <= '0;
      end else if (alloc) begin
        victim_key_q[free_id_q] <= cmd_i.victim_key;
        format_q[free_id_q]     <= cmd_i.format;
      end
    end
  end else begin : g_no_write_back
    logic unused_write_back;

    assign changed_q         = '0;
    assign wb_dest_q         = '0;
    assign copy_wait_q       = '0;
    assign copy_done_q       = '0;
    assign victim_key_q      = '0;
    assign format_q          = {NumMshrs{FMT_FP32}};
    assign unused_write_back = ^{changed_d, wb_dest_d, copy_wait_d, copy_done_d, cmd_i.victim_key,
                                 cmd_i.format};
  end

  // Offer the lowest free entry and hold it until an allocation takes it
  logic [NumMshrs-1:0] unused_entries;
  logic                offer_valid;
  logic [     IdW-1:0] offer_id;

  always_comb begin
    unused_entries = ~valid_q;
    if (alloc) unused_entries[free_id_q] = 1'b0;
  end

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_offer_pick (
      .req_i  (unused_entries),
      .start_i('0),
      .valid_o(offer_valid),
      .index_o(offer_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q    <= '0;
    end else if (alloc || !free_valid_q) begin
      free_valid_q <= offer_valid;
      free_id_q    <= offer_id;
    end
  end

  assign free_id_o = mshr_id_t'(free_id_q);

  // ---------------------------------------------------------------------------
  // Quota of entries and reservations per tenant
  // ---------------------------------------------------------------------------

  quota_cfg_t [          NumTenants-1:0]                           quota_cfg;
  logic       [          NumTenants-1:0][                     1:0] quota_release;
  logic       [$clog2(NumMshrs + 1)-1:0]                           quota_free;
  logic       [          NumTenants-1:0][$clog2(NumMshrs + 1)-1:0] quota_count;

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      quota_cfg[tenant] = tenant_cfg_i[tenant].mshr_quota;
      quota_release[tenant] =
          2'((release_cmd || merge) && (TenantIdxW'(cmd_i.tenant) == TenantIdxW'(tenant))) +
          2'(free_now && (TenantIdxW'(tenant_q[free_pick]) == TenantIdxW'(tenant)));
    end
  end

  bzt_quota #(
      .NumTenants(NumTenants),
      .PoolSize  (NumMshrs),
      .ReleaseW  (2)
  ) u_quota (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (quota_cfg),
      .take_i       (reserve_i.valid),
      .take_tenant_i(TenantIdxW'(reserve_i.tenant)),
      .release_i    (quota_release),
      .can_take_o   (can_take_o),
      .count_o      (quota_count),
      .free_o       (quota_free)
  );

  // ---------------------------------------------------------------------------
  // Fill path, fill buffer and replay
  // ---------------------------------------------------------------------------

  bzt_mshr_fill #(
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (Training)
  ) u_fill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (alloc),
      .alloc_id_i        (free_id_q),
      .alloc_wait_write_i(cmd_i.wait_write),
      .alloc_from_wb_i   (cmd_i.from_wb),
      .alloc_trk_i       (cmd_i.wait_trk),
      .append_i          (alloc || merge),
      .append_id_i       (alloc ? mshr_id_t'(free_id_q) : cmd_i.mshr_id),
      .append_rid_i      (cmd_i.rid),
      .append_opcode_i   (cmd_i.opcode),
      .valid_i           (valid_q),
      .hold_i            (hold_q),
      .tenant_i          (tenant_q),
      .addr_i            (addr_q),
      .key_i             (key_q),
      .format_i          (format_q),
      .fill_done_o       (fill_done),
      .error_o           (fill_error),
      .err_pending_o     (err_pending),
      .busy_o            (busy),
      .write_done_i      (write_done_i),
      .fill_req_o        (fill_req_o),
      .fill_ready_i      (fill_ready_i),
      .fill_beat_i       (fill_beat_i),
      .fwd_beat_i        (fwd_beat_i),
      .err_o             (err_o),
      .fill_rd_i         (fill_rd_i),
      .fill_data_o       (fill_data_o),
      .copy_start_i      (copy_start),
      .copy_id_i         (mshr_id_t'(copy_pick)),
      .copy_wb_id_i      (wb_dest_q[copy_pick]),
      .copy_idle_o       (copy_idle),
      .copy_done_o       (copy_done),
      .copy_done_id_o    (copy_done_id),
      .wb_copy_o         (wb_copy_o),
      .rsp_beat_o        (rsp_beat_o),
      .rsp_beat_ready_i  (rsp_beat_ready_i),
      .pay_rd_o          (pay_rd_o),
      .pay_rd_ready_i    (pay_rd_ready_i),
      .pay_data_i        (pay_data_i),
      .acc_o             (acc_o),
      .acc_ready_i       (acc_ready_i),
      .acc_i             (acc_i),
      .done_o            (done_o)
  );

  // Unused fields
  logic unused_fields;
  assign unused_fields = ^{slot_i.maint_valid, slot_i.issue.tenant, slot_i.issue.tag,
                           slot_i.issue.opcode, slot_i.issue.rid, slot_i.issue.epoch,
                           cmd_i.wb_id, quota_free, copy_done_id};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NumRespRows-1:0] waiting_q;
  logic [NumTenants-1:0][$clog2(NumMshrs + 1)-1:0] entries_of;

  // Track every waiter from its command to its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      if (done_o.valid) waiting_q[RowIdxW'(done_o.rid)] <= 1'b0;
      if (alloc || merge) waiting_q[RowIdxW'(cmd_i.rid)] <= 1'b1;
    end
  end

  always_comb begin
    entries_of = '0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (valid_q[entry]) begin
        entries_of[TenantIdxW'(tenant_q[entry])] = entries_of[TenantIdxW'(tenant_q[entry])] + 1'b1;
      end
    end
  end

  // Age of each copy ready to start
  localparam int unsigned CopyWaitLimit = NumMshrs * 64;
  localparam int unsigned CopyAgeW = $clog2(CopyWaitLimit + 1);
  logic [NumMshrs-1:0][CopyAgeW-1:0] copy_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_age_q <= '0;
    end else begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (!(copy_wait_q[entry] && final_row[entry]) ||
            (copy_start && (copy_pick == IdW'(entry)))) begin
          copy_age_q[entry] <= '0;
        end else if (copy_age_q[entry] != CopyAgeW'(CopyWaitLimit)) begin
          copy_age_q[entry] <= copy_age_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < NumMshrs; entry++) begin : g_copy_checks
    `BZT_ASSERT(CopyServedInLimit, copy_age_q[entry] < CopyAgeW'(CopyWaitLimit))
  end

  // Every older waiter of a row is answered before an R beat of a newer entry
  // of that row arrives
  for (genvar entry = 0; entry < NumMshrs; entry++) begin : g_order_checks
    `BZT_ASSERT(
        NoBeatBehindClosedKey,
        fill_beat_i.valid && (IdW'(fill_beat_i.mshr_id) != IdW'(entry)) |-> !(valid_q[entry] && !open_q[entry] && (key_q[entry] == key_q[IdW'(fill_beat_i.mshr_id)])))
  end

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_tenant_checks
    `BZT_ASSERT(EntriesWithinQuota, entries_of[tenant] <= quota_count[tenant])
  end

  `BZT_ASSERT(WaiterAddedOnce, (alloc || merge) |-> !waiting_q[RowIdxW'(cmd_i.rid)])
  `BZT_ASSERT(WaiterCompletesOnce, done_o.valid |-> waiting_q[RowIdxW'(done_o.rid)])
`endif

  `BZT_ASSERT_ONEHOT0(CamAtMostOne, cam_hit)
  `BZT_ASSERT_ONEHOT0(OlderAtMostOne, older_hit)
  `BZT_ASSERT(AllocFreeEntry, alloc |-> free_valid_q && !valid_q[free_id_q])
  `BZT_ASSERT(AllocTakesOfferedId, alloc |-> (cmd_i.mshr_id == free_id_o))
  `BZT_ASSERT(MergeOpen, merge |-> valid_q[merge_id] && open_q[merge_id])
  `BZT_ASSERT(ReserveAllowed, reserve_i.valid |-> can_take_o[TenantIdxW'(reserve_i.tenant)])
  `BZT_ASSERT(NoCmdAtSlot, cmd_i.valid |-> !slot_i.valid)
  `BZT_ASSERT(AdmitForEntry, admit_i.valid |-> valid_q[IdW'(admit_i.mshr_id)])
  `BZT_ASSERT(
      AdmitInWindow,
      window_valid_q[AdmitWindow-1] && has_way_q[window_id_q[AdmitWindow-1]] |-> admit_seen_q[window_id_q[AdmitWindow-1]] || (admit_i.valid && (IdW'(admit_i.mshr_id) == window_id_q[AdmitWindow-1])))
  `BZT_ASSERT(AckForTaken,
              retire_ack_i.valid |-> valid_q[ack_id] && !open_q[ack_id] && !retired_q[ack_id])
  `BZT_ASSERT(FillReadFinal, fill_rd_i.valid |-> final_row[IdW'(fill_rd_i.mshr_id)])
  `BZT_ASSERT(
      FillReadAllocated,
      fill_rd_i.valid |-> retired_q[IdW'(fill_rd_i.mshr_id)] && (outcome_q[IdW'(fill_rd_i.mshr_id)] == RET_ALLOCATE))
  `BZT_ASSERT(TakenErrorCurrent, taken |-> (retire_q.fill_error == fill_error[taken_id]))
  for (genvar entry = 0; entry < NumMshrs; entry++) begin : g_error_checks
    `BZT_ASSERT(NoErrorAfterTaken,
                valid_q[entry] && !open_q[entry] && !fill_error[entry] |=> !fill_error[entry])
  end
  `BZT_ASSERT(FreeAfterCopy, free_now |-> !busy[free_pick])
  `BZT_ASSERT(BusyOnlyWhileValid, (busy & ~valid_q) == '0)

endmodule

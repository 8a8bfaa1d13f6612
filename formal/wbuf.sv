// Write-back buffer proof harness

module bzt_wbuf_formal
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = 2,
    parameter int unsigned NumTrackers = 4,
    parameter int unsigned NumEntries = 4,
    localparam int unsigned EntryIdxW = $clog2(NumEntries)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input quota_cfg_t [  NumTenants-1:0] quota_any,
    input descriptor_t [             1:0] desc_any,
    input logic                          slot_any,
    input logic                          slot_req_any,
    input key_t                          key_any,
    input logic                          alloc_any,
    input wb_src_e                       alloc_src_any,
    input tenant_t                       alloc_tenant_any,
    input key_t                          alloc_key_any,
    input logic                          forward_any,
    input logic                          bypass_any,
    input mshr_id_t                      forward_mshr_any,
    input logic                          da_beat_any,
    input logic       [   EntryIdxW-1:0] da_entry_any,
    input logic                          da_poison_any,
    input logic                          copy_any,
    input logic       [   EntryIdxW-1:0] copy_entry_any,
    input data_t                         data_any,
    input logic                          write_ready_any,
    input logic                          beat_ready_any,
    input logic                          resp_any,
    input logic       [             1:0] resp_trk_any,
    input logic                          resp_error_any,
    input poison_probe_t                 poison_probe_any,
    input poison_clear_t                 poison_clear_any
);

  localparam int unsigned Entries = NumEntries;
  localparam int unsigned KeyRows = 4;
  localparam int unsigned KeyTables = 2;
  localparam int unsigned TrkIdxW = $clog2(NumTrackers);

  typedef logic [TrkIdxW-1:0] trk_idx_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only, quotas fixed after it
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;
  quota_cfg_t [NumTenants-1:0] quota_q;
  logic [5:0] min_sum;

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
      assume (quota_any[tenant].cap <= quota_t'(Entries));
      assume (quota_any[tenant].min <= quota_t'(Entries));
      min_sum = min_sum + 6'(quota_any[tenant].min);
    end
    assume (min_sum <= 6'(Entries));
  end

  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  descriptor_t [ NumTables-1:0] desc;

  always_comb begin
    tenant_cfg = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      tenant_cfg[tenant].wb_quota = quota_any[tenant];
    end
    desc    = '0;
    desc[0] = desc_any[0];
    desc[1] = desc_any[1];
  end

  // ---------------------------------------------------------------------------
  // Slots four cycles apart; allocation and forward at the decision
  // ---------------------------------------------------------------------------

  slot_t       slot;
  slot_t [2:0] slot_pipe_q;
  logic  [2:0] gap_q;
  wb_match_t   match;
  wb_match_t   match_q;
  logic [NumTenants-1:0] wb_free;
  wb_id_t      wb_free_id;
  wb_alloc_t   alloc;
  wb_forward_t forward;

  always_comb begin
    slot                 = '0;
    slot.valid           = slot_any;
    slot.req_valid       = slot_any && slot_req_any;
    slot.issue.key       = key_any;
    assume (32'(key_any.table_id) < KeyTables);
    assume (32'(key_any.row) < KeyRows);
    assume (32'(alloc_key_any.table_id) < KeyTables);
    assume (32'(alloc_key_any.row) < KeyRows);
    assume (32'(alloc_tenant_any) < NumTenants);
    if (slot.valid) assume (gap_q >= 3'd4 && !init_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pipe_q <= '0;
      gap_q       <= 3'd4;
      match_q     <= '0;
    end else begin
      slot_pipe_q <= {slot_pipe_q[1:0], slot};
      if (slot_pipe_q[0].valid) match_q <= match;
      if (slot.valid) begin
        gap_q <= 3'd1;
      end else if (gap_q < 3'd4) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // A retirement or walk step takes the offered entry, and a request that
  // matched an entry, or the key that this allocation places, supersedes it
  always_comb begin
    alloc         = '0;
    alloc.valid   = slot_pipe_q[2].valid && alloc_any;
    alloc.src     = alloc_src_any;
    alloc.tenant  = alloc_tenant_any;
    alloc.key     = alloc_key_any;
    alloc.wb_id   = wb_free_id;
    if (alloc.valid) begin
      assume (wb_free[alloc_tenant_any[0]]);
      assume (alloc_src_any inside {WB_SRC_DATAARR, WB_SRC_MSHR});
    end

    forward         = '0;
    forward.valid   = slot_pipe_q[2].valid && slot_pipe_q[2].req_valid && forward_any;
    forward.mshr_id = forward_mshr_any;
    if (bypass_any) begin
      forward.wb_id = wb_free_id;
      if (forward.valid) assume (alloc.valid && (alloc_key_any == slot_pipe_q[2].issue.key));
    end else begin
      forward.wb_id = match_q.wb_id;
      if (forward.valid) assume (match_q.wb_hit);
    end

    // Name no entry that still forwards, because a request to its key merges
    // into the MSHR that the forward fills
    if (forward.valid) assume (!u_wbuf.fwd_q[forward.wb_id[EntryIdxW-1:0]]);
  end

  // ---------------------------------------------------------------------------
  // Copy-in beats in order, from the source the entry was allocated with
  // ---------------------------------------------------------------------------

  logic [Entries-1:0] entry_da_q;
  logic [Entries-1:0][2:0] entry_beats_q;
  logic [Entries-1:0] entry_open_q;
  wb_beat_t da_beat;
  wb_copy_t copy;

  always_comb begin
    da_beat        = '0;
    da_beat.valid  = da_beat_any;
    da_beat.wb_id  = wb_id_t'(da_entry_any);
    da_beat.beat   = beat_t'(entry_beats_q[da_entry_any]);
    da_beat.data   = data_any;
    da_beat.poison = da_poison_any && (entry_beats_q[da_entry_any] == 3'd3);
    if (da_beat_any) begin
      assume (entry_open_q[da_entry_any] && entry_da_q[da_entry_any] &&
              (entry_beats_q[da_entry_any] < 3'd4));
    end
    copy       = '0;
    copy.valid = copy_any;
    copy.wb_id = wb_id_t'(copy_entry_any);
    copy.beat  = beat_t'(entry_beats_q[copy_entry_any]);
    copy.data  = data_any;
    if (copy_any) begin
      assume (entry_open_q[copy_entry_any] && !entry_da_q[copy_entry_any] &&
              (entry_beats_q[copy_entry_any] < 3'd4));
      assume (!(da_beat_any && (da_entry_any == copy_entry_any)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_da_q    <= '0;
      entry_beats_q <= '0;
      entry_open_q  <= '0;
    end else begin
      if (da_beat_any) entry_beats_q[da_entry_any] <= entry_beats_q[da_entry_any] + 1'b1;
      if (copy_any) entry_beats_q[copy_entry_any] <= entry_beats_q[copy_entry_any] + 1'b1;
      if (alloc.valid) begin
        entry_da_q[alloc.wb_id[EntryIdxW-1:0]]    <= alloc_src_any == WB_SRC_DATAARR;
        entry_beats_q[alloc.wb_id[EntryIdxW-1:0]] <= '0;
        entry_open_q[alloc.wb_id[EntryIdxW-1:0]]  <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // axim: W beats in AW order, B after the last W beat
  // ---------------------------------------------------------------------------

  write_req_t  write_req;
  write_beat_t write_beat;
  write_next_t write_next;
  write_done_t write_resp;
  trk_idx_t [NumTrackers-1:0] order_q;
  logic [2:0] order_count_q;
  logic [NumTrackers-1:0] b_due_q;
  logic aw_fire;
  logic w_last;

  assign aw_fire = write_req.valid && write_ready_any;
  assign w_last  = write_beat.valid && beat_ready_any && (write_beat.beat == beat_t'(3));

  always_comb begin
    write_next        = '0;
    write_next.valid  = order_count_q != '0;
    write_next.trk_id = trk_id_t'(order_q[0]);
    write_resp        = '0;
    write_resp.valid  = resp_any;
    write_resp.trk_id = trk_id_t'(resp_trk_any);
    write_resp.error  = resp_error_any;
    if (resp_any) assume (b_due_q[resp_trk_any]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
      b_due_q       <= '0;
    end else begin
      if (w_last) begin
        b_due_q[order_q[0]] <= 1'b1;
        for (int index = 0; index < NumTrackers - 1; index++) order_q[index] <= order_q[index+1];
      end
      if (aw_fire) begin
        order_q[order_count_q - 3'(w_last)] <= trk_idx_t'(write_req.trk_id);
      end
      order_count_q <= order_count_q + 3'(aw_fire) - 3'(w_last);
      if (resp_any) b_due_q[resp_trk_any] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic poison_hit;

  bzt_wbuf #(
      .NumTenants (NumTenants),
      .NumTrackers(NumTrackers),
      .NumEntries (NumEntries)
  ) u_wbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_cfg_i      (tenant_cfg),
      .desc_i            (desc),
      .slot_i            (slot),
      .match_o           (match),
      .poison_probe_i    (poison_probe_any),
      .poison_hit_o      (poison_hit),
      .wb_free_o         (wb_free),
      .wb_free_id_o      (wb_free_id),
      .alloc_i           (alloc),
      .forward_i         (forward),
      .da_beat_i         (da_beat),
      .mshr_copy_i       (copy),
      .fwd_beat_o        (),
      .write_req_o       (write_req),
      .write_ready_i     (write_ready_any),
      .write_next_i      (write_next),
      .write_beat_o      (write_beat),
      .write_beat_ready_i(beat_ready_any),
      .write_resp_i      (write_resp),
      .write_done_o      (),
      .trk_busy_o        (),
      .poison_clear_i    (poison_clear_any),
      .err_o             ()
  );

  // ---------------------------------------------------------------------------
  // Retirement bound environment
  // ---------------------------------------------------------------------------

`ifdef BOUND
  // Answer within the latency L and stall AW and W no more than K cycles in a
  // row. No beat or B carries an error, and the poison store is neither
  // probed nor cleared, because with them the last step of the bound job
  // does not finish within the run time of make formal.
  localparam int unsigned EnvLatency = `ENV_LATENCY;
  localparam int unsigned EnvStall = `ENV_STALL;

  logic [Entries-1:0][7:0] alloc_age_q;
  logic [NumTrackers-1:0][7:0] b_age_q;
  logic [Entries-1:0] copy_due;
  logic [3:0] aw_stall_q;
  logic [3:0] w_stall_q;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      copy_due[entry] = entry_open_q[entry] && (entry_beats_q[entry] < 3'd4) &&
                        u_wbuf.valid_q[entry];
      assume (!(copy_due[entry] && (alloc_age_q[entry] >= 8'(EnvLatency))));
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      assume (!(b_due_q[trk] && (b_age_q[trk] >= 8'(EnvLatency))));
    end
    assume (!da_poison_any && !resp_error_any);
    assume ((poison_probe_any == '0) && (poison_clear_any == '0) && (desc_any == '0));
    if (write_req.valid && (aw_stall_q >= 4'(EnvStall))) assume (write_ready_any);
    if (write_beat.valid && (w_stall_q >= 4'(EnvStall))) assume (beat_ready_any);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_age_q <= '0;
      b_age_q     <= '0;
      aw_stall_q  <= '0;
      w_stall_q   <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (alloc_age_q[entry] != '1) alloc_age_q[entry] <= alloc_age_q[entry] + 1'b1;
      end
      if (alloc.valid) alloc_age_q[alloc.wb_id[EntryIdxW-1:0]] <= '0;
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (b_age_q[trk] != '1) b_age_q[trk] <= b_age_q[trk] + 1'b1;
      end
      if (w_last) b_age_q[order_q[0]] <= '0;
      aw_stall_q <= (write_req.valid && !write_ready_any) ? aw_stall_q + 1'b1 : '0;
      w_stall_q  <= (write_beat.valid && !beat_ready_any) ? w_stall_q + 1'b1 : '0;
    end
  end

  // Show an entry freed after a hold close to the bound
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_wbuf.free_fire && (u_wbuf.u_rules.u_held.count_q[u_wbuf.free_pick] >= (`WBUF_BOUND - 6)));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Error paths
  // ---------------------------------------------------------------------------

  logic [Entries-1:0] copy_poisoned_q;
  logic write_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_poisoned_q <= '0;
      write_failed_q  <= 1'b0;
    end else begin
      if (da_beat.valid && da_beat.poison) copy_poisoned_q[da_entry_any] <= 1'b1;
      if (alloc.valid) copy_poisoned_q[alloc.wb_id[EntryIdxW-1:0]] <= 1'b0;
      if (write_resp.valid && write_resp.error) write_failed_q <= 1'b1;
    end
  end

`ifndef BOUND
  // Show entries freed after a poisoned copy-in and after a failed write
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_wbuf.free_fire && copy_poisoned_q[u_wbuf.free_pick]);
      cover (u_wbuf.free_fire && write_failed_q);
      cover (poison_hit);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // The axim model agrees with the tracker
  // ---------------------------------------------------------------------------

  // Owe a B only to a write past its AW, and keep every write past its AW in
  // the W order or owed a B, because an induction step starts from any state
  logic [NumTrackers-1:0] in_order;
  logic [2:0] w_flight;
  trk_id_t [2:0] w_flight_trk;
  logic [2:0][EntryIdxW-1:0] w_flight_entry;
  beat_t [2:0] w_flight_beat;

  always_comb begin
    // List the W beats in flight, oldest first
    w_flight      = 3'(u_wbuf.w_count_q) + 3'(u_wbuf.w_rd_valid_q);
    w_flight_trk  = '0;
    w_flight_entry = '0;
    w_flight_beat = '0;
    if (u_wbuf.w_count_q != '0) begin
      w_flight_trk[0]  = u_wbuf.w_fifo_q[u_wbuf.w_head_q].trk;
      w_flight_entry[0] = u_wbuf.w_fifo_q[u_wbuf.w_head_q].entry;
      w_flight_beat[0] = u_wbuf.w_fifo_q[u_wbuf.w_head_q].beat;
    end
    if (u_wbuf.w_count_q == 2'd2) begin
      w_flight_trk[1]  = u_wbuf.w_fifo_q[!u_wbuf.w_head_q].trk;
      w_flight_entry[1] = u_wbuf.w_fifo_q[!u_wbuf.w_head_q].entry;
      w_flight_beat[1] = u_wbuf.w_fifo_q[!u_wbuf.w_head_q].beat;
    end
    w_flight_trk[u_wbuf.w_count_q]  = u_wbuf.w_rd_trk_q;
    w_flight_entry[u_wbuf.w_count_q] = u_wbuf.w_rd_entry_q;
    w_flight_beat[u_wbuf.w_count_q] = u_wbuf.w_rd_stage_beat_q;
    in_order = '0;
    for (int index = 0; index < NumTrackers; index++) begin
      if (3'(index) < order_count_q) in_order[order_q[index]] = 1'b1;
    end
    if (rst_ni) begin
      assert (order_count_q <= 3'(NumTrackers));
      for (int index = 0; index < NumTrackers; index++) begin
        for (int other = index + 1; other < NumTrackers; other++) begin
          if (3'(other) < order_count_q) assert (order_q[index] != order_q[other]);
        end
      end
      // Check that the copy-in beats written or waiting in a skid were sent.
      // A beat can be lost where the model sends two beats for one bank of a
      // full skid.
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_open_q[entry] && !u_wbuf.valid_q[entry]) assert (entry_beats_q[entry] == 3'd4);
        if (u_wbuf.valid_q[entry]) begin
          assert (entry_open_q[entry] && (entry_beats_q[entry] <= 3'd4));
          for (int beat = 0; beat < 4; beat++) begin
            if (u_wbuf.beats_q[entry][beat]) assert (3'(beat) < entry_beats_q[entry]);
          end
        end
      end
      if (u_wbuf.da_skid_q.valid) begin
        assert (u_wbuf.valid_q[u_wbuf.da_skid_q.entry] && entry_da_q[u_wbuf.da_skid_q.entry] &&
                (3'(u_wbuf.da_skid_q.beat) < entry_beats_q[u_wbuf.da_skid_q.entry]));
      end
      if (u_wbuf.mshr_skid_q.valid) begin
        assert (u_wbuf.valid_q[u_wbuf.mshr_skid_q.entry] && !entry_da_q[u_wbuf.mshr_skid_q.entry] &&
                (3'(u_wbuf.mshr_skid_q.beat) < entry_beats_q[u_wbuf.mshr_skid_q.entry]));
      end

      // Check that the W beats read and not yet taken are the next beats of
      // the head write
      assert ((u_wbuf.w_head_q ^ u_wbuf.w_tail_q) == u_wbuf.w_count_q[0]);
      assert (u_wbuf.w_count_q <= 2'd2);
      if (u_wbuf.w_rd_pos_q == 2'd0) begin
        assert (3'(u_wbuf.w_rd_beat_q) >= w_flight);
      end else begin
        assert ((u_wbuf.w_rd_pos_q == 2'd1) && (u_wbuf.w_rd_beat_q == '0) && (w_flight != '0));
      end
      for (int index = 0; index < 3; index++) begin
        if (3'(index) < w_flight) begin
          assert (w_flight_entry[index] == EntryIdxW'(u_wbuf.u_track.entry_q[order_q[0]]));
          assert ((order_count_q != '0) && (trk_idx_t'(w_flight_trk[index]) == order_q[0]) &&
                  (w_flight_beat[index] == beat_t'(u_wbuf.w_rd_beat_q - beat_t'(w_flight) +
                                                   beat_t'(index))));
        end
      end
      // Check that a write in the W order belongs to a valid entry whose W
      // beats have not all left, and that a write owed a B belongs to none
      for (int trk = 0; trk < NumTrackers; trk++) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (b_due_q[trk] && u_wbuf.valid_q[entry] && !u_wbuf.sent_q[entry]) begin
            assert (trk_idx_t'(u_wbuf.trk_q[entry]) != trk_idx_t'(trk));
          end
        end
        if (in_order[trk]) begin
          assert (u_wbuf.valid_q[EntryIdxW'(u_wbuf.u_track.entry_q[trk])] &&
                  !u_wbuf.sent_q[EntryIdxW'(u_wbuf.u_track.entry_q[trk])] &&
                  (trk_idx_t'(u_wbuf.trk_q[EntryIdxW'(u_wbuf.u_track.entry_q[trk])]) ==
                   trk_idx_t'(trk)));
        end
      end
      for (int trk = 0; trk < NumTrackers; trk++) begin
        assert ((in_order[trk] || b_due_q[trk]) ==
                (u_wbuf.u_track.busy_q[trk] && u_wbuf.u_track.aw_q[trk] &&
                 !(u_wbuf.u_track.comp_q.valid && (u_wbuf.u_track.comp_q.trk == trk_idx_t'(trk)))));
        assert (!(in_order[trk] && b_due_q[trk]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the rule triggers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      cover (forward.valid);
      cover (write_resp.valid);
      cover (match.write_pending && slot_pipe_q[0].valid);
      cover (u_wbuf.u_rules.pending_q[0] && u_wbuf.u_rules.pending_q[1] &&
             (u_wbuf.u_rules.trk_key_q[0] == u_wbuf.u_rules.trk_key_q[1]));
    end
  end

endmodule

`ifndef WBUF_BOUND
`define WBUF_BOUND 0
`endif
`ifndef ENV_LATENCY
`define ENV_LATENCY 0
`endif
`ifndef ENV_STALL
`define ENV_STALL 0
`endif

bind bzt_wbuf bzt_wbuf_rules #(
    .NumTrackers(NumTrackers),
    .Entries    (NumEntries),
    .EnvLatency (`ENV_LATENCY),
    .EnvStall   (`ENV_STALL),
    .RetireBound(`WBUF_BOUND),
    .FullCheck  (1'b1)
) u_rules (
    `include "bzt_wbuf_ports.svh"
);

// Write-back buffer

module bzt_wbuf
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants  = MaxTenants,
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter int unsigned NumEntries  = NumWbEntries
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input descriptor_t [ NumTables-1:0] desc_i,

    // Key probes
    input  slot_t         slot_i,
    output wb_match_t     match_o,
    input  poison_probe_t poison_probe_i,
    output logic          poison_hit_o,

    // Allocation and forward from tagpipe
    output logic          [NumTenants-1:0] wb_free_o,
    output wb_id_t                         wb_free_id_o,
    input  wb_alloc_t                      alloc_i,
    input  wb_forward_t                    forward_i,

    // Copy-in and forwarding
    input  wb_beat_t  da_beat_i,
    input  wb_copy_t  mshr_copy_i,
    output fwd_beat_t fwd_beat_o,

    // Writes to axim
    output write_req_t                    write_req_o,
    input  logic                          write_ready_i,
    input  write_next_t                   write_next_i,
    output write_beat_t                   write_beat_o,
    input  logic                          write_beat_ready_i,
    input  write_done_t                   write_resp_i,
    output write_done_t                   write_done_o,
    output logic        [NumTrackers-1:0] trk_busy_o,

    // Poison store
    input  poison_clear_t                    poison_mark_i,
    input  poison_clear_t                    poison_clear_i,
    output err_evt_t      [WbErrSources-1:0] err_o
);

  `include "bzt_assert.svh"

  localparam int unsigned Entries = NumEntries;
  localparam int unsigned EntryIdxW = $clog2(Entries);
  localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned QuotaCountW = $clog2(Entries + 1);
  localparam int unsigned WFifoDepth = 2;
  localparam int unsigned HoldCycles = 2;

  typedef logic [EntryIdxW-1:0] entry_idx_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;
  typedef logic [BeatsPerRow-1:0] beat_mask_t;

  // Copy-in beat waiting for its bank
  typedef struct packed {
    logic       valid;
    entry_idx_t entry;
    beat_t      beat;
    data_t      data;
  } push_t;

  // W beat on its way to axim
  typedef struct packed {
    trk_id_t    trk;
    entry_idx_t entry;
    beat_t      beat;
    data_t      data;
  } w_beat_t;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic [Entries-1:0] valid_d, valid_q;
  key_t    [Entries-1:0] key_q;
  tenant_t [Entries-1:0] tenant_q;
  trk_id_t [Entries-1:0] trk_q;
  beat_mask_t [Entries-1:0] beats_d, beats_q;
  logic [Entries-1:0] poison_d, poison_q;
  logic [Entries-1:0] superseded_d, superseded_q;
  logic [Entries-1:0] fwd_d, fwd_q;
  mshr_id_t [Entries-1:0] fwd_mshr_q;
  logic [Entries-1:0] req_d, req_q;
  logic [Entries-1:0] sent_d, sent_q;
  logic       [    Entries-1:0] hold_q;
  logic       [ HoldCycles-1:0] hold_timer_q;

  logic       [    Entries-1:0] complete;
  logic       [    Entries-1:0] live;
  logic       [    Entries-1:0] draining;
  logic       [    Entries-1:0] probe_hit;
  logic       [    Entries-1:0] held;
  logic       [    Entries-1:0] trk_wait;
  logic       [    Entries-1:0] write_ready;
  logic       [    Entries-1:0] suppress_ready;
  logic       [    Entries-1:0] release_ready;
  logic       [    Entries-1:0] free_ready;
  entry_idx_t                   free_pick;
  logic                         free_fire;
  logic                         free_suppress;
  entry_idx_t                   free_id;
  entry_idx_t                   alloc_entry;

  // Tracker and poison store links
  logic                         trk_free;
  trk_id_t                      trk_alloc_id;
  logic                         trk_pending;
  trk_id_t                      trk_pending_id;
  logic       [NumTrackers-1:0] trk_wait_all;
  wb_id_t     [NumTrackers-1:0] trk_entry;
  logic                         poison_insert;
  key_t                         poison_key;
  logic                         poison_suppr;
  logic                         slot_poisoned;

  assign alloc_entry = entry_idx_t'(alloc_i.wb_id);

  // An entry whose write has left, or whose suppression is due, no longer
  // answers the probe. A request to its key then waits for the tracker like
  // one that comes after the entry is freed, and a probe in every slot cannot
  // renew the hold that keeps the entry from being freed. The sent term also
  // covers an entry whose forward copy outlasts its last W beat.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      complete[entry] = (beats_q[entry] == '1);
      live[entry] = valid_q[entry] && !superseded_q[entry];
      trk_wait[entry] = trk_wait_all[trk_idx_t'(trk_q[entry])];
      draining[entry] = valid_q[entry] && !fwd_q[entry] &&
                        (sent_q[entry] || (complete[entry] && poison_q[entry] && !trk_wait[entry]));
      probe_hit[entry] = live[entry] && !sent_q[entry] && !draining[entry] &&
                         (key_q[entry] == slot_i.issue.key);
    end
  end

  // ---------------------------------------------------------------------------
  // Key probe at S, answered at S+1
  // ---------------------------------------------------------------------------

  wb_match_t match_d, match_q;
  entry_idx_t probe_entry;

  always_comb begin
    probe_entry = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (probe_hit[entry]) probe_entry |= entry_idx_t'(entry);
    end
    match_d = '{
        wb_hit: (probe_hit != '0),
        wb_id: wb_id_t'(probe_entry),
        poisoned: slot_poisoned,
        write_pending: trk_pending,
        write_trk: trk_pending_id
    };
  end

  // Hold an entry matched by a request from S to S+3, so it cannot drain
  // before the decision can allocate an MSHR from it
  assign held = hold_q | ((slot_i.valid && slot_i.req_valid) ? probe_hit : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      hold_q <= '0;
      hold_timer_q <= '0;
    end else begin
      match_q <= match_d;
      if (slot_i.valid && slot_i.req_valid) begin
        hold_q <= probe_hit;
        hold_timer_q <= HoldCycles'(HoldCycles);
      end else if (hold_timer_q != '0) begin
        hold_timer_q <= hold_timer_q - 1'b1;
      end else begin
        hold_q <= '0;
      end
    end
  end

  assign match_o = match_q;

  // ---------------------------------------------------------------------------
  // Free port and quota
  // ---------------------------------------------------------------------------

  logic       [ NumTenants-1:0]                  can_take;
  logic       [ NumTenants-1:0][            0:0] quota_release;
  logic       [ NumTenants-1:0][QuotaCountW-1:0] quota_count;
  logic       [QuotaCountW-1:0]                  quota_free;
  quota_cfg_t [ NumTenants-1:0]                  quota_cfg;

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      quota_cfg[tenant] = tenant_cfg_i[tenant].wb_quota;
      quota_release[tenant] = free_fire && (32'(tenant_q[free_pick]) == tenant);
    end
  end

  bzt_quota #(
      .NumTenants(NumTenants),
      .PoolSize  (Entries),
      .ReleaseW  (1)
  ) u_quota (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (quota_cfg),
      .take_i       (alloc_i.valid),
      .take_tenant_i(TenantIdxW'(alloc_i.tenant)),
      .release_i    (quota_release),
      .can_take_o   (can_take),
      .count_o      (quota_count),
      .free_o       (quota_free)
  );

  // Offer the lowest free entry
  always_comb begin
    free_id = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) free_id = entry_idx_t'(entry);
    end
  end

  // Offer nothing in reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign wb_free_o = (out_of_reset_q && trk_free && (valid_q != '1)) ? can_take : '0;
  assign wb_free_id_o = wb_id_t'(free_id);

  // ---------------------------------------------------------------------------
  // Copy-in through one skid per source
  // ---------------------------------------------------------------------------

  push_t da_push;
  push_t mshr_push;
  push_t da_skid_d, da_skid_q;
  push_t mshr_skid_d, mshr_skid_q;
  push_t [         3:0] push_cand;
  logic  [         3:0] push_grant;
  logic  [NumBanks-1:0] bank_write;
  push_t [NumBanks-1:0] bank_push;

  assign da_push = '{
          valid: da_beat_i.valid,
          entry: entry_idx_t'(da_beat_i.wb_id),
          beat: da_beat_i.beat,
          data: da_beat_i.data
      };
  assign mshr_push = '{
          valid: mshr_copy_i.valid,
          entry: entry_idx_t'(mshr_copy_i.wb_id),
          beat: mshr_copy_i.beat,
          data: mshr_copy_i.data
      };

  // Skids first, so a beat waits at most one cycle
  assign push_cand = {mshr_push, da_push, mshr_skid_q, da_skid_q};

  always_comb begin
    push_grant = '0;
    bank_write = '0;
    bank_push  = '0;
    for (int cand = 0; cand < 4; cand++) begin
      if (push_cand[cand].valid && !bank_write[push_cand[cand].beat]) begin
        push_grant[cand] = 1'b1;
        bank_write[push_cand[cand].beat] = 1'b1;
        bank_push[push_cand[cand].beat] = push_cand[cand];
      end
    end
  end

  assign da_skid_d = (da_push.valid && !push_grant[2]) ? da_push : (push_grant[0] ? '0 : da_skid_q);
  assign mshr_skid_d = (mshr_push.valid && !push_grant[3]) ? mshr_push :
                       (push_grant[1] ? '0 : mshr_skid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      da_skid_q   <= '0;
      mshr_skid_q <= '0;
    end else begin
      da_skid_q   <= da_skid_d;
      mshr_skid_q <= mshr_skid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Forward engine, one entry at a time
  // ---------------------------------------------------------------------------

  logic fwd_active_d, fwd_active_q;
  entry_idx_t fwd_entry_d, fwd_entry_q;
  beat_t fwd_beat_d, fwd_beat_q;
  logic       fwd_start;
  entry_idx_t fwd_pick;
  logic       fwd_read;
  fwd_beat_t fwd_out_d, fwd_out_q;
  logic [Entries-1:0] fwd_ready;

  always_comb begin
    fwd_pick = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      fwd_ready[entry] = fwd_q[entry] && complete[entry];
    end
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (fwd_ready[entry]) fwd_pick = entry_idx_t'(entry);
    end
  end

  assign fwd_start = !fwd_active_q && (fwd_ready != '0);
  assign fwd_read  = fwd_active_q && !bank_write[fwd_beat_q];

  always_comb begin
    fwd_active_d = fwd_active_q;
    fwd_entry_d  = fwd_entry_q;
    fwd_beat_d   = fwd_beat_q;
    if (fwd_start) begin
      fwd_active_d = 1'b1;
      fwd_entry_d  = fwd_pick;
      fwd_beat_d   = '0;
    end else if (fwd_read) begin
      fwd_beat_d = fwd_beat_q + 1'b1;
      if (fwd_beat_q == beat_t'(BeatsPerRow - 1)) fwd_active_d = 1'b0;
    end
  end

  always_comb begin
    fwd_out_d = '0;
    fwd_out_d.valid = fwd_read;
    fwd_out_d.mshr_id = fwd_mshr_q[fwd_entry_q];
    fwd_out_d.beat = fwd_beat_q;
    fwd_out_d.poison = poison_q[fwd_entry_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_active_q <= 1'b0;
      fwd_entry_q <= '0;
      fwd_beat_q <= '0;
      fwd_out_q <= '0;
    end else begin
      fwd_active_q <= fwd_active_d;
      fwd_entry_q <= fwd_entry_d;
      fwd_beat_q <= fwd_beat_d;
      fwd_out_q <= fwd_out_d;
    end
  end

  // ---------------------------------------------------------------------------
  // W reads in the order axim takes them
  // ---------------------------------------------------------------------------

  localparam int unsigned WCountW = $clog2(WFifoDepth + 1);

  entry_idx_t                  w_entry;
  logic                        w_rd_valid;
  trk_id_t                     w_rd_trk;
  beat_t                       w_rd_beat_q;
  logic       [           1:0] w_rd_pos_q;
  logic       [           1:0] w_rd_pos_d;
  logic                        w_read;
  logic                        w_rd_valid_q;
  trk_id_t                     w_rd_trk_q;
  entry_idx_t                  w_rd_entry_q;
  beat_t                       w_rd_stage_beat_q;
  w_beat_t    [WFifoDepth-1:0] w_fifo_q;
  logic       [   WCountW-1:0] w_count_q;
  logic                        w_head_q;
  logic                        w_tail_q;
  w_beat_t                     w_stage;
  w_beat_t                     w_out;
  logic                        w_take;
  logic                        w_push;
  logic                        w_pop;
  logic                        w_last_taken;
  data_t      [  NumBanks-1:0] bank_rdata;

  // Read the head write of axim's order, then the write after it. Position 2
  // means both are read and the next read waits for the head to leave.
  assign w_rd_valid = (w_rd_pos_q == 2'd0) ? write_next_i.valid :
                      (w_rd_pos_q == 2'd1) ? write_next_i.after_valid : 1'b0;
  assign w_rd_trk = (w_rd_pos_q == 2'd0) ? write_next_i.trk_id : write_next_i.after_trk_id;
  assign w_entry = entry_idx_t'(trk_entry[trk_idx_t'(w_rd_trk)]);
  assign w_read = w_rd_valid && !bank_write[w_rd_beat_q] &&
                  !(fwd_read && (fwd_beat_q == w_rd_beat_q)) &&
                  ((32'(w_count_q) + 32'(w_rd_valid_q)) < WFifoDepth);

  assign w_stage = '{
          trk: w_rd_trk_q,
          entry: w_rd_entry_q,
          beat: w_rd_stage_beat_q,
          data: bank_rdata[w_rd_stage_beat_q]
      };
  assign w_out = (w_count_q != '0) ? w_fifo_q[w_head_q] : w_stage;
  assign w_take = ((w_count_q != '0) || w_rd_valid_q) && write_beat_ready_i;
  assign w_pop = (w_count_q != '0) && w_take;
  assign w_push = w_rd_valid_q && !((w_count_q == '0) && w_take);
  assign w_last_taken = w_take && (w_out.beat == beat_t'(BeatsPerRow - 1));

  // Move one write on after a last beat read, and one back as the head leaves
  always_comb begin
    w_rd_pos_d = w_rd_pos_q;
    if (w_read && (w_rd_beat_q == beat_t'(BeatsPerRow - 1))) w_rd_pos_d = w_rd_pos_d + 2'd1;
    if (w_last_taken) w_rd_pos_d = w_rd_pos_d - 2'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_rd_beat_q <= '0;
      w_rd_pos_q <= '0;
      w_rd_valid_q <= 1'b0;
      w_rd_trk_q <= '0;
      w_rd_entry_q <= '0;
      w_rd_stage_beat_q <= '0;
      w_count_q <= '0;
      w_head_q <= 1'b0;
      w_tail_q <= 1'b0;
    end else begin
      if (w_read) w_rd_beat_q <= w_rd_beat_q + 1'b1;
      w_rd_pos_q   <= w_rd_pos_d;
      w_rd_valid_q <= w_read;
      if (w_read) begin
        w_rd_trk_q <= w_rd_trk;
        w_rd_entry_q <= w_entry;
        w_rd_stage_beat_q <= w_rd_beat_q;
      end
      if (w_push) w_tail_q <= !w_tail_q;
      if (w_pop) w_head_q <= !w_head_q;
      w_count_q <= w_count_q + WCountW'(w_push) - WCountW'(w_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_push) w_fifo_q[w_tail_q] <= w_stage;
  end

  always_comb begin
    write_beat_o = '0;
    write_beat_o.valid = (w_count_q != '0) || w_rd_valid_q;
    write_beat_o.trk_id = w_out.trk;
    write_beat_o.beat = w_out.beat;
    write_beat_o.data = w_out.data;
  end

  // ---------------------------------------------------------------------------
  // Beat banks
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_banks
    logic       req;
    entry_idx_t addr;

    always_comb begin
      req  = 1'b0;
      addr = '0;
      if (bank_write[bank]) begin
        req  = 1'b1;
        addr = bank_push[bank].entry;
      end else if (fwd_read && (32'(fwd_beat_q) == bank)) begin
        req  = 1'b1;
        addr = fwd_entry_q;
      end else if (w_read && (32'(w_rd_beat_q) == bank)) begin
        req  = 1'b1;
        addr = w_entry;
      end
    end

    bzt_ram_sp #(
        .Depth(Entries),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (bank_write[bank]),
        .addr_i (addr),
        .wdata_i(bank_push[bank].data),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_comb begin
    fwd_beat_o = fwd_out_q;
    fwd_beat_o.data = bank_rdata[fwd_out_q.beat];
    if (!fwd_out_q.valid) fwd_beat_o.data = '0;
  end

  // ---------------------------------------------------------------------------
  // Write requests: pick, then address
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic    valid;
    trk_id_t trk;
    tenant_t tenant;
    key_t    key;
  } pick_t;

  pick_t pick_d, pick_q;
  write_req_t write_req_d, write_req_q;
  entry_idx_t req_pick;
  logic       req_take;
  logic       req_load;
  logic       pick_free;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      write_ready[entry] = valid_q[entry] && complete[entry] && !poison_q[entry] &&
                           !req_q[entry] && !trk_wait[entry];
    end
    req_pick = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (write_ready[entry]) req_pick = entry_idx_t'(entry);
    end
  end

  assign req_load  = !write_req_q.valid || write_ready_i;
  assign pick_free = !pick_q.valid || req_load;
  assign req_take  = pick_free && (write_ready != '0);

  always_comb begin
    pick_d = pick_q;
    if (req_load) pick_d.valid = 1'b0;
    if (req_take) begin
      pick_d = '{
          valid: 1'b1,
          trk: trk_q[req_pick],
          tenant: tenant_q[req_pick],
          key: key_q[req_pick]
      };
    end
    write_req_d = write_req_q;
    if (req_load) begin
      write_req_d = '0;
      if (pick_q.valid) begin
        write_req_d.valid = 1'b1;
        write_req_d.trk_id = pick_q.trk;
        write_req_d.tenant = pick_q.tenant;
        write_req_d.addr = {desc_i[pick_q.key.table_id].base + row_addr_t'(pick_q.key.row), 8'h00};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      write_req_q <= '0;
    end else begin
      pick_q <= pick_d;
      write_req_q <= write_req_d;
    end
  end

  assign write_req_o = write_req_q;

  // ---------------------------------------------------------------------------
  // Release and suppression, one entry a cycle
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      release_ready[entry] = draining[entry] && sent_q[entry] && !held[entry];
      suppress_ready[entry] = draining[entry] && !sent_q[entry] && !held[entry] &&
                              !write_resp_i.valid;
    end
    free_ready = release_ready | suppress_ready;
    free_pick  = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free_ready[entry]) free_pick = entry_idx_t'(entry);
    end
  end

  assign free_fire = (free_ready != '0);
  assign free_suppress = free_fire && suppress_ready[free_pick];

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------

  always_comb begin
    valid_d = valid_q;
    beats_d = beats_q;
    poison_d = poison_q;
    superseded_d = superseded_q;
    fwd_d = fwd_q;
    req_d = req_q;
    sent_d = sent_q;

    // Copy-in
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank_write[bank]) beats_d[bank_push[bank].entry][bank] = 1'b1;
    end
    if (da_beat_i.valid && da_beat_i.poison) begin
      poison_d[entry_idx_t'(da_beat_i.wb_id)] = 1'b1;
    end

    // Forward copy finished
    if (fwd_read && (fwd_beat_q == beat_t'(BeatsPerRow - 1))) begin
      fwd_d[fwd_entry_q] = 1'b0;
    end

    // Write picked and W beats sent
    if (req_take) req_d[req_pick] = 1'b1;
    if (w_last_taken) sent_d[w_out.entry] = 1'b1;

    if (free_fire) valid_d[free_pick] = 1'b0;

    // Allocate, superseding every older entry of the key
    if (alloc_i.valid) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (valid_q[entry] && (key_q[entry] == alloc_i.key)) superseded_d[entry] = 1'b1;
      end
      valid_d[alloc_entry] = 1'b1;
      beats_d[alloc_entry] = '0;
      poison_d[alloc_entry] = 1'b0;
      superseded_d[alloc_entry] = 1'b0;
      fwd_d[alloc_entry] = 1'b0;
      req_d[alloc_entry] = 1'b0;
      sent_d[alloc_entry] = 1'b0;
    end

    // Forward to an MSHR allocated from the entry. The entry stays live, so
    // a request after the MSHR retires without placing the row is answered
    // from it again. This comes after the allocation because a request can
    // be decided on the entry that the retirement of its own slot allocates.
    if (forward_i.valid) begin
      fwd_d[entry_idx_t'(forward_i.wb_id)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      beats_q <= '0;
      poison_q <= '0;
      superseded_q <= '0;
      fwd_q <= '0;
      req_q <= '0;
      sent_q <= '0;
      key_q <= '0;
      tenant_q <= '0;
      trk_q <= '0;
      fwd_mshr_q <= '0;
    end else begin
      valid_q <= valid_d;
      beats_q <= beats_d;
      poison_q <= poison_d;
      superseded_q <= superseded_d;
      fwd_q <= fwd_d;
      req_q <= req_d;
      sent_q <= sent_d;
      if (alloc_i.valid) begin
        key_q[alloc_entry] <= alloc_i.key;
        tenant_q[alloc_entry] <= alloc_i.tenant;
        trk_q[alloc_entry] <= trk_alloc_id;
      end
      if (forward_i.valid) begin
        fwd_mshr_q[entry_idx_t'(forward_i.wb_id)] <= forward_i.mshr_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker and poison store
  // ---------------------------------------------------------------------------

  bzt_wbuf_track #(
      .NumTrackers(NumTrackers)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i.valid),
      .alloc_key_i   (alloc_i.key),
      .alloc_entry_i (alloc_i.wb_id),
      .free_o        (trk_free),
      .alloc_trk_o   (trk_alloc_id),
      .probe_key_i   (slot_i.issue.key),
      .pending_o     (trk_pending),
      .pending_trk_o (trk_pending_id),
      .wait_o        (trk_wait_all),
      .entry_o       (trk_entry),
      .req_fire_i    (write_req_q.valid && write_ready_i),
      .req_trk_i     (write_req_q.trk_id),
      .resp_i        (write_resp_i),
      .suppress_i    (free_suppress),
      .suppress_trk_i(trk_q[free_pick]),
      .poison_o      (poison_insert),
      .poison_key_o  (poison_key),
      .poison_suppr_o(poison_suppr),
      .done_o        (write_done_o),
      .busy_o        (trk_busy_o)
  );

  bzt_wbuf_poison #(
      .NumTenants(NumTenants)
  ) u_poison (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_i         (desc_i),
      .insert_i       (poison_insert),
      .insert_key_i   (poison_key),
      .insert_suppr_i (poison_suppr),
      .slot_key_i     (slot_i.issue.key),
      .slot_poisoned_o(slot_poisoned),
      .probe_i        (poison_probe_i),
      .probe_hit_o    (poison_hit_o),
      .mark_i         (poison_mark_i),
      .clear_i        (poison_clear_i),
      .err_o          (err_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic unused_inputs;
  assign unused_inputs = ^{slot_i.maint_valid, slot_i.issue.tenant, slot_i.issue.tag,
                           slot_i.issue.opcode, slot_i.issue.rid, slot_i.issue.epoch,
                           alloc_i.src, alloc_i.mshr_id, quota_free};

  `BZT_ASSERT(AllocFree, alloc_i.valid |-> !valid_q[alloc_entry])
  `BZT_ASSERT(AllocOffered, alloc_i.valid |-> wb_free_o[TenantIdxW'(alloc_i.tenant)])
  `BZT_ASSERT(
      AllocWithinCap,
      alloc_i.valid |-> (32'(quota_count[TenantIdxW'(alloc_i.tenant)]) < 32'(tenant_cfg_i[TenantIdxW'(alloc_i.tenant)].wb_quota.cap)) || (32'(quota_count[TenantIdxW'(alloc_i.tenant)]) < 32'(tenant_cfg_i[TenantIdxW'(alloc_i.tenant)].wb_quota.min)))
  `BZT_ASSERT(AllocTenantInRange, alloc_i.valid |-> 32'(alloc_i.tenant) < NumTenants)
  `BZT_ASSERT_ONEHOT0(MatchOnce, probe_hit)
  `BZT_ASSERT(
      ForwardHeld,
      forward_i.valid |-> (live[entry_idx_t'(forward_i.wb_id)] && hold_q[entry_idx_t'(forward_i.wb_id)]) || (alloc_i.valid && (alloc_entry == entry_idx_t'(forward_i.wb_id))))
  `BZT_ASSERT(ForwardNotRunning,
              forward_i.valid |-> !fwd_q[entry_idx_t'(forward_i.wb_id)])
  `BZT_ASSERT(
      DaBeatAllocated,
      da_beat_i.valid |-> valid_q[entry_idx_t'(da_beat_i.wb_id)] && !beats_q[entry_idx_t'(da_beat_i.wb_id)][da_beat_i.beat])
  `BZT_ASSERT(
      CopyAllocated,
      mshr_copy_i.valid |-> valid_q[entry_idx_t'(mshr_copy_i.wb_id)] && !beats_q[entry_idx_t'(mshr_copy_i.wb_id)][mshr_copy_i.beat])
  `BZT_ASSERT(DaSkidNoOverflow, da_skid_q.valid && !push_grant[0] |-> !da_beat_i.valid)
  `BZT_ASSERT(CopySkidNoOverflow, mshr_skid_q.valid && !push_grant[1] |-> !mshr_copy_i.valid)
  `BZT_ASSERT(WriteReqStable, write_req_o.valid && !write_ready_i |=> write_req_o.valid && $stable
                              (write_req_o))
  `BZT_ASSERT(WBeatStable,
              write_beat_o.valid && !write_beat_ready_i |=> write_beat_o.valid && $stable
              (write_beat_o))
  `BZT_ASSERT(
      WBeatInOrder,
      write_beat_o.valid |-> write_next_i.valid && (write_beat_o.trk_id == write_next_i.trk_id))
  `BZT_ASSERT(
      WBeatAfterAw,
      write_beat_o.valid |-> req_q[w_out.entry] && valid_q[w_out.entry] && (trk_q[w_out.entry] == write_beat_o.trk_id))
  `BZT_ASSERT(WFifoBound, 32'(w_count_q) <= WFifoDepth)
  `BZT_ASSERT(WReadPosBound, w_rd_pos_q <= 2'd2)
  `BZT_ASSERT(WLastAfterRead, w_last_taken |-> w_rd_pos_q != 2'd0)
  `BZT_ASSERT(ReleaseAfterW, free_fire && !free_suppress |-> sent_q[free_pick])
  `BZT_ASSERT(ForwardComplete, fwd_read |-> complete[fwd_entry_q] && valid_q[fwd_entry_q])
  `BZT_ASSERT_KNOWN(WriteReqValidKnown, write_req_o.valid)
  `BZT_ASSERT_KNOWN(WBeatValidKnown, write_beat_o.valid)
  `BZT_ASSERT_KNOWN(FwdValidKnown, fwd_beat_o.valid)

`ifndef SYNTHESIS
  logic [Entries-1:0][1:0] drain_held_q;

  // Count the cycles a draining entry is still held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_held_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!(draining[entry] && held[entry])) begin
          drain_held_q[entry] <= '0;
        end else if (drain_held_q[entry] != 2'd3) begin
          drain_held_q[entry] <= drain_held_q[entry] + 1'b1;
        end
      end
    end
  end

  // A hold taken before the entry drained ends within three cycles
  for (genvar entry = 0; entry < Entries; entry++) begin : g_drain_checks
    `BZT_ASSERT(DrainHoldEnds, draining[entry] && held[entry] |-> drain_held_q[entry] < 2'd3)
    `BZT_ASSERT(DrainNoMatch, draining[entry] |-> !probe_hit[entry])
    `BZT_ASSERT(SuppressDueNoMatch,
                valid_q[entry] && !fwd_q[entry] && complete[entry] && poison_q[entry] &&
                !trk_wait[entry] |-> !probe_hit[entry])
  end
`endif

  // A match takes the hold afresh, also in the cycle in which an earlier hold
  // of the entry lapses
  for (genvar entry = 0; entry < Entries; entry++) begin : g_hold_checks
    `BZT_ASSERT(MatchTakesHold,
                slot_i.valid && slot_i.req_valid && probe_hit[entry] |=>
                hold_q[entry] && (hold_timer_q == HoldCycles'(HoldCycles)))
  end

  // One live entry per key, and tracker ids unique among entries
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_checks
    for (genvar other = entry + 1; other < Entries; other++) begin : g_pairs
      `BZT_ASSERT(OneLivePerKey, !(live[entry] && live[other] && (key_q[entry] == key_q[other])))
      `BZT_ASSERT(TrackerUnique,
                  !(valid_q[entry] && !sent_q[entry] && valid_q[other] &&
                                   !sent_q[other] && (trk_q[entry] == trk_q[other])))
    end
  end

endmodule

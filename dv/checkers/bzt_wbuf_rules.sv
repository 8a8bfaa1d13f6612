// Write-back buffer rules

module bzt_wbuf_rules
  import bzt_pkg::*;
#(
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter int unsigned Entries = NumWbEntries,
    parameter int unsigned HeldLimit = 50000,
    parameter int unsigned EnvLatency = 0,
    parameter int unsigned EnvStall = 0,
    parameter int unsigned RetireBound = 0,
    parameter bit FullCheck = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input slot_t                      slot_i,
    input wb_match_t                  match_o,
    input wb_alloc_t                  alloc_i,
    input write_req_t                 write_req_o,
    input logic                       write_ready_i,
    input write_done_t                write_done_o,
    input trk_id_t                    trk_alloc_id,
    input logic       [Entries-1:0]   valid_q,
    input logic       [Entries-1:0]   superseded_q,
    input key_t       [Entries-1:0]   key_q,
    input logic [NumTrackers-1:0] trk_busy,
    input logic [NumTrackers-1:0] trk_newest,
    input logic [NumTrackers-1:0] trk_wait,
    input logic [NumTrackers-1:0] trk_aw,
    input logic [NumTrackers-1:0][((NumTrackers > 1) ? $clog2(NumTrackers) : 1)-1:0] trk_pred,
    input key_t [NumTrackers-1:0] trk_key,
    input wb_id_t [NumTrackers-1:0] trk_entry,
    input trk_id_t [Entries-1:0] entry_trk,
    input logic [Entries-1:0] entry_req,
    input logic [Entries-1:0] entry_sent,
    input logic [Entries-1:0] entry_poison,
    input logic [Entries-1:0] entry_complete,
    input logic pick_valid,
    input trk_id_t pick_trk,
    input logic trk_comp,
    input logic [((NumTrackers > 1) ? $clog2(NumTrackers) : 1)-1:0] trk_comp_id
);

  `include "bzt_rules.svh"

  localparam int unsigned EntryIdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;

  typedef logic [EntryIdxW-1:0] entry_idx_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;

  entry_idx_t alloc_entry;
  trk_idx_t   alloc_trk;
  trk_idx_t   done_trk;
  trk_idx_t   aw_trk;
  logic       aw_fire;

  assign alloc_entry = entry_idx_t'(alloc_i.wb_id);
  assign alloc_trk   = trk_idx_t'(trk_alloc_id);
  assign done_trk    = trk_idx_t'(write_done_o.trk_id);
  assign aw_trk      = trk_idx_t'(write_req_o.trk_id);
  assign aw_fire     = write_req_o.valid && write_ready_i;

  // ---------------------------------------------------------------------------
  // Allocation order of entries
  // ---------------------------------------------------------------------------

  // older_q[a][b] is set when entry a was allocated before entry b
  logic [Entries-1:0][Entries-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc_i.valid) begin
      for (int entry = 0; entry < Entries; entry++) begin
        older_q[entry][alloc_entry] <= valid_q[entry] && (entry_idx_t'(entry) != alloc_entry);
        older_q[alloc_entry][entry] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes from allocation to completion, and their order per key
  // ---------------------------------------------------------------------------

  logic [NumTrackers-1:0] pending_q;
  logic [NumTrackers-1:0] aw_q;
  key_t [NumTrackers-1:0] trk_key_q;
  logic [NumTrackers-1:0][NumTrackers-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      aw_q      <= '0;
      trk_key_q <= '0;
      before_q  <= '0;
    end else begin
      if (aw_fire) aw_q[aw_trk] <= 1'b1;
      if (write_done_o.valid) begin
        pending_q[done_trk] <= 1'b0;
        aw_q[done_trk]      <= 1'b0;
      end
      if (alloc_i.valid) begin
        pending_q[alloc_trk] <= 1'b1;
        aw_q[alloc_trk]      <= 1'b0;
        trk_key_q[alloc_trk] <= alloc_i.key;
        for (int trk = 0; trk < NumTrackers; trk++) begin
          before_q[trk][alloc_trk] <= pending_q[trk] && (trk_idx_t'(trk) != alloc_trk) &&
                                      !(write_done_o.valid && (done_trk == trk_idx_t'(trk)));
          before_q[alloc_trk][trk] <= 1'b0;
        end
      end
    end
  end

  // A write whose completion is shown in this cycle is no longer pending
  logic [NumTrackers-1:0] live;
  logic [NumTrackers-1:0] newest;

  always_comb begin
    for (int trk = 0; trk < NumTrackers; trk++) begin
      live[trk] = pending_q[trk] && !(write_done_o.valid && (done_trk == trk_idx_t'(trk)));
    end
  end

  // What the probe of the slot must report one cycle later
  logic    probe_expect_q;
  trk_id_t probe_trk_q;
  logic    probe_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_expect_q <= 1'b0;
      probe_trk_q    <= '0;
      probe_check_q  <= 1'b0;
    end else begin
      probe_check_q  <= slot_i.valid && slot_i.req_valid;
      probe_expect_q <= 1'b0;
      if (slot_i.valid && slot_i.req_valid) begin
        for (int trk = 0; trk < NumTrackers; trk++) begin
          if (live[trk] && (trk_key_q[trk] == slot_i.issue.key)) begin
            probe_expect_q <= 1'b1;
            if (newest[trk]) probe_trk_q <= trk_id_t'(trk);
          end
        end
      end
    end
  end

  // The entry that the probe of the slot must name one cycle later: the
  // unsent entry of the key that no newer entry superseded. A poisoned entry
  // may be due for suppression, so it is left out.
  logic       answer_expect_q;
  entry_idx_t answer_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_expect_q <= 1'b0;
      answer_entry_q  <= '0;
    end else begin
      answer_expect_q <= 1'b0;
      if (slot_i.valid && slot_i.req_valid) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (valid_q[entry] && !superseded_q[entry] && !entry_sent[entry] &&
              !entry_poison[entry] && (key_q[entry] == slot_i.issue.key)) begin
            answer_expect_q <= 1'b1;
            answer_entry_q  <= entry_idx_t'(entry);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles each entry has been held
  // ---------------------------------------------------------------------------

  // Bound the hold by the environment's latency L and stall K when L is
  // given, by RetireBound if it is set and otherwise by the derived terms.
  localparam int unsigned WriteTime = 5 * (EnvStall + 1);
  localparam int unsigned OlderTime = (Entries - 1) * (WriteTime + EnvLatency);
  localparam int unsigned OwnTime = (EnvStall + 1) * (4 * Entries + 1);
  localparam int unsigned PlanBound = EnvLatency + OlderTime + OwnTime + 12;
  localparam int unsigned Limit = (EnvLatency == 0) ? HeldLimit :
                                  (RetireBound != 0) ? RetireBound : PlanBound;

  logic [Entries-1:0] alloc_onehot;
  logic               held_in_limit;

  always_comb begin
    alloc_onehot = '0;
    if (alloc_i.valid) alloc_onehot[alloc_entry] = 1'b1;
  end

  bzt_held_limit #(
      .Entries(Entries),
      .Limit  (Limit)
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (alloc_onehot),
      .held_i    (valid_q),
      .in_limit_o(held_in_limit)
  );

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  logic one_live_per_key;
  logic older_superseded;
  logic one_write_in_flight;
  logic done_in_order;

  always_comb begin
    for (int trk = 0; trk < NumTrackers; trk++) begin
      newest[trk] = 1'b1;
      for (int other = 0; other < NumTrackers; other++) begin
        if (live[other] && before_q[trk][other] && (trk_key_q[other] == trk_key_q[trk])) begin
          newest[trk] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    one_live_per_key = 1'b1;
    older_superseded = 1'b1;
    for (int first = 0; first < Entries; first++) begin
      for (int second = 0; second < Entries; second++) begin
        if ((first != second) && valid_q[first] && valid_q[second] &&
            (key_q[first] == key_q[second])) begin
          if (!superseded_q[first] && !superseded_q[second]) one_live_per_key = 1'b0;
          if (older_q[first][second] && !superseded_q[first]) older_superseded = 1'b0;
        end
      end
    end
  end

  // Two writes of a key can only be in flight after an AW, so the simulator
  // compares only the tracker of the last AW with the others, and a violation
  // is seen in the same cycle as by comparing every pair. The proofs set
  // FullCheck and compare every pair in every cycle, because an induction
  // step starts from any state.
  logic     aw_fire_q;
  trk_idx_t aw_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_fire_q <= 1'b0;
      aw_trk_q  <= '0;
    end else begin
      aw_fire_q <= aw_fire;
      aw_trk_q  <= aw_trk;
    end
  end

  always_comb begin
    one_write_in_flight = 1'b1;
    done_in_order       = 1'b1;
    if (FullCheck) begin
      for (int first = 0; first < NumTrackers; first++) begin
        for (int second = first + 1; second < NumTrackers; second++) begin
          if (pending_q[first] && pending_q[second] && aw_q[first] && aw_q[second] &&
              (trk_key_q[first] == trk_key_q[second])) begin
            one_write_in_flight = 1'b0;
          end
        end
      end
    end else if (aw_fire_q && pending_q[aw_trk_q] && aw_q[aw_trk_q]) begin
      for (int other = 0; other < NumTrackers; other++) begin
        if ((trk_idx_t'(other) != aw_trk_q) && pending_q[other] && aw_q[other] &&
            (trk_key_q[other] == trk_key_q[aw_trk_q])) begin
          one_write_in_flight = 1'b0;
        end
      end
    end
    if (write_done_o.valid) begin
      for (int first = 0; first < NumTrackers; first++) begin
        if (pending_q[first] && before_q[first][done_trk] &&
            (trk_key_q[first] == trk_key_q[done_trk])) begin
          done_in_order = 1'b0;
        end
      end
    end
  end

  // Tell whether a tracker's entry is valid, holds the tracker and has not
  // sent its write
  function automatic logic entry_owns(trk_idx_t trk);
    entry_idx_t entry;
    entry = entry_idx_t'(trk_entry[trk]);
    return valid_q[entry] && !entry_sent[entry] && entry_req[entry] &&
           (trk_idx_t'(entry_trk[entry]) == trk);
  endfunction

  // The order of pending writes changes only after an allocation or a
  // completion, so the simulator decides it in the cycle after one and keeps
  // that verdict, which is the verdict of the same state, until the next.
  // The proofs set FullCheck and decide it in every cycle.
  logic order_changed_q;
  logic order_kept_q;
  logic order_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_changed_q <= 1'b0;
      order_kept_q    <= 1'b1;
    end else begin
      order_changed_q <= alloc_i.valid || write_done_o.valid;
      order_kept_q    <= order_kept;
    end
  end

  // Check that the pending writes are in a strict total order
  always_comb begin
    order_kept = order_kept_q;
    if (FullCheck || order_changed_q) begin
      order_kept = 1'b1;
      for (int first = 0; first < NumTrackers; first++) begin
        if (pending_q[first] && before_q[first][first]) order_kept = 1'b0;
        for (int second = 0; second < NumTrackers; second++) begin
          if ((first != second) && pending_q[first] && pending_q[second]) begin
            if (before_q[first][second] == before_q[second][first]) order_kept = 1'b0;
            if (before_q[first][second] &&
                ((pending_q & before_q[second] & ~before_q[first]) != '0)) begin
              order_kept = 1'b0;
            end
          end
        end
      end
    end
  end

  // Check the tracker against the writes from allocation to completion: the
  // same writes and keys, allocation order among pending writes, and each
  // write held behind the newest older write of its key until that completes
  logic trk_agrees;
  logic requests_free;
  logic entries_tracked;
  logic order_total;
  logic key_order;
  logic [NumTrackers-1:0] has_newer;

  always_comb begin
    trk_agrees      = 1'b1;
    requests_free   = 1'b1;
    entries_tracked = 1'b1;
    order_total     = 1'b1;
    key_order       = 1'b1;
    has_newer       = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (pending_q[trk] != (trk_busy[trk] ||
                             (write_done_o.valid && (done_trk == trk_idx_t'(trk))))) begin
        trk_agrees = 1'b0;
      end
      if (trk_busy[trk] && ((trk_key_q[trk] != trk_key[trk]) || (aw_q[trk] != trk_aw[trk]))) begin
        trk_agrees = 1'b0;
      end
    end
    if (trk_comp && (!trk_busy[trk_comp_id] || trk_wait[trk_comp_id])) trk_agrees = 1'b0;
    if (((trk_aw & trk_wait) | (trk_aw & ~trk_busy)) != '0) trk_agrees = 1'b0;
    // Check that a picked write has a busy tracker that waits for nothing and
    // has no AW, and that the two request stages hold different writes
    if (write_req_o.valid && (!trk_busy[aw_trk] || trk_wait[aw_trk] || trk_aw[aw_trk])) begin
      requests_free = 1'b0;
    end
    if (pick_valid && (!trk_busy[trk_idx_t'(pick_trk)] || trk_wait[trk_idx_t'(pick_trk)] ||
                       trk_aw[trk_idx_t'(pick_trk)] ||
                       (write_req_o.valid && (trk_idx_t'(pick_trk) == aw_trk)))) begin
      requests_free = 1'b0;
    end
    // Check that a picked write belongs to its tracker's entry, unsent
    if (write_req_o.valid && !entry_owns(aw_trk)) requests_free = 1'b0;
    if (pick_valid && !entry_owns(trk_idx_t'(pick_trk))) requests_free = 1'b0;
    // Check that a sent entry was picked and a picked entry is complete and
    // clean, and that an unsent entry holds a busy tracker of its key, with no
    // AW before its pick, which no other unsent entry shares
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry] && entry_sent[entry] && !entry_req[entry]) entries_tracked = 1'b0;
      if (valid_q[entry] && entry_req[entry] && (entry_poison[entry] || !entry_complete[entry])) begin
        entries_tracked = 1'b0;
      end
      if (valid_q[entry] && !entry_sent[entry]) begin
        if (!trk_busy[trk_idx_t'(entry_trk[entry])] ||
            (trk_key[trk_idx_t'(entry_trk[entry])] != key_q[entry]) ||
            (entry_idx_t'(trk_entry[trk_idx_t'(entry_trk[entry])]) != entry_idx_t'(entry))) begin
          entries_tracked = 1'b0;
        end
        // Check that a picked write is in one request stage or past its AW
        if (entry_req[entry] !=
            (trk_aw[trk_idx_t'(entry_trk[entry])] ||
             (pick_valid && (trk_idx_t'(pick_trk) == trk_idx_t'(entry_trk[entry]))) ||
             (write_req_o.valid && (aw_trk == trk_idx_t'(entry_trk[entry]))))) begin
          entries_tracked = 1'b0;
        end
        for (int other = 0; other < Entries; other++) begin
          if ((other != entry) && valid_q[other] && !entry_sent[other] &&
              (trk_idx_t'(entry_trk[other]) == trk_idx_t'(entry_trk[entry]))) begin
            entries_tracked = 1'b0;
          end
        end
      end
    end
    if (FullCheck || alloc_i.valid || write_done_o.valid || trk_comp || aw_fire) begin
      order_total = order_kept;
      for (int later = 0; later < NumTrackers; later++) begin
        if (trk_busy[later]) begin
          // Look for a newer write of the key
          for (int other = 0; other < NumTrackers; other++) begin
            if (trk_busy[other] && before_q[later][other] &&
                (trk_key_q[other] == trk_key_q[later])) begin
              has_newer[later] = 1'b1;
            end
            // Flag an older write of the key that fails to hold this one before
            // its AW
            if (trk_busy[other] && before_q[other][later] &&
                (trk_key_q[other] == trk_key_q[later]) &&
                (!trk_wait[later] || trk_aw[later])) begin
              key_order = 1'b0;
            end
          end
          if (trk_newest[later] == has_newer[later]) key_order = 1'b0;
          // Check that a held write names the newest older write of its key
          if (trk_wait[later]) begin
            if (!trk_busy[trk_pred[later]] || !before_q[trk_pred[later]][later] ||
                (trk_key_q[trk_pred[later]] != trk_key_q[later])) begin
              key_order = 1'b0;
            end
            for (int other = 0; other < NumTrackers; other++) begin
              if (trk_busy[other] && before_q[trk_pred[later]][other] &&
                  before_q[other][later] && (trk_key_q[other] == trk_key_q[later])) begin
                key_order = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  `BZT_RULE(WbufOneLivePerKey, one_live_per_key)
  `BZT_RULE(WbufOlderSuperseded, older_superseded)
  `BZT_RULE(WbufProbeShowsWrite, !probe_check_q ||
                                 ((match_o.write_pending == probe_expect_q) &&
                                  (!match_o.write_pending || (match_o.write_trk == probe_trk_q))))
  `BZT_RULE(WbufUnsentEntryAnswers, !answer_expect_q ||
                                     (match_o.wb_hit &&
                                      (entry_idx_t'(match_o.wb_id) == answer_entry_q)))
  `BZT_RULE(WbufOneWriteOfKeyInFlight, one_write_in_flight)
  `BZT_RULE(WbufWritesOfKeyInOrder, done_in_order)
  `BZT_RULE(WbufHeldInLimit, held_in_limit)
  `BZT_RULE(WbufDoneForPendingWrite, !write_done_o.valid || pending_q[done_trk])

  // Invariants that make the rules inductive
  `BZT_RULE(WbufTrackerAgrees, trk_agrees)
  `BZT_RULE(WbufRequestsFree, requests_free)
  `BZT_RULE(WbufEntriesTracked, entries_tracked)
  `BZT_RULE(WbufPendingOrder, order_total)
  `BZT_RULE(WbufKeyWritesChained, key_order)

endmodule

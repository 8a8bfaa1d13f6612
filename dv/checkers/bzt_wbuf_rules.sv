// Write-back buffer rules

module bzt_wbuf_rules
  import bzt_pkg::*;
#(
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter int unsigned Entries = NumWbEntries,
    parameter int unsigned HeldLimit = 50000,
    parameter int unsigned EnvLatency = 0,
    parameter int unsigned EnvStall = 0,
    parameter int unsigned RetireBound = 0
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
    input key_t       [Entries-1:0]   key_q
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

  // Two writes of a key can only be in flight after an AW, so the trackers are
  // compared only then, which keeps the simulator fast
  logic aw_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_fire_q <= 1'b0;
    end else begin
      aw_fire_q <= aw_fire;
    end
  end

  always_comb begin
    one_write_in_flight = 1'b1;
    done_in_order       = 1'b1;
    if (aw_fire_q) begin
      for (int first = 0; first < NumTrackers; first++) begin
        for (int second = first + 1; second < NumTrackers; second++) begin
          if (pending_q[first] && pending_q[second] && aw_q[first] && aw_q[second] &&
              (trk_key_q[first] == trk_key_q[second])) begin
            one_write_in_flight = 1'b0;
          end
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

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  `BZT_RULE(WbufOneLivePerKey, one_live_per_key)
  `BZT_RULE(WbufOlderSuperseded, older_superseded)
  `BZT_RULE(WbufProbeShowsWrite, !probe_check_q ||
                                 ((match_o.write_pending == probe_expect_q) &&
                                  (!match_o.write_pending || (match_o.write_trk == probe_trk_q))))
  `BZT_RULE(WbufOneWriteOfKeyInFlight, one_write_in_flight)
  `BZT_RULE(WbufWritesOfKeyInOrder, done_in_order)
  `BZT_RULE(WbufHeldInLimit, held_in_limit)
  `BZT_RULE(WbufDoneForPendingWrite, !write_done_o.valid || pending_q[done_trk])

endmodule

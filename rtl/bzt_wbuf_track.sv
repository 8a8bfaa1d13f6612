// Outstanding-write tracker

module bzt_wbuf_track
  import bzt_pkg::*;
#(
    parameter int unsigned NumTrackers = MaxTrackers,
    localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation with its entry
    input logic alloc_i,
    input key_t alloc_key_i,
    input wb_id_t alloc_entry_i,
    output logic free_o,
    output trk_id_t alloc_trk_o,

    // Key probe of the slot
    input  key_t    probe_key_i,
    output logic    pending_o,
    output trk_id_t pending_trk_o,

    // Write order and W beats
    output logic    [NumTrackers-1:0] wait_o,
    output wb_id_t  [NumTrackers-1:0] entry_o,
    input  logic                      req_fire_i,
    input  trk_id_t                   req_trk_i,

    // Completion at B or at a suppressed write
    input  write_done_t                   resp_i,
    input  logic                          suppress_i,
    input  trk_id_t                       suppress_trk_i,
    output logic                          poison_o,
    output key_t                          poison_key_o,
    output logic                          poison_suppr_o,
    output write_done_t                   done_o,
    output logic        [NumTrackers-1:0] busy_o
);

  `include "bzt_assert.svh"

  typedef logic [TrkIdxW-1:0] trk_idx_t;

  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
    logic     error;
    logic     suppr;
    key_t     key;
  } comp_t;

  logic [NumTrackers-1:0] busy_d, busy_q;
  logic [NumTrackers-1:0] newest_d, newest_q;
  logic [NumTrackers-1:0] wait_d, wait_q;
  logic [NumTrackers-1:0] aw_d, aw_q;
  logic [NumTrackers-1:0] failed_d, failed_q;
  trk_idx_t [NumTrackers-1:0] pred_q;
  key_t     [NumTrackers-1:0] key_q;
  wb_id_t   [NumTrackers-1:0] entry_q;
  comp_t comp_d, comp_q;
  write_done_t                   done_q;

  logic        [NumTrackers-1:0] alloc_match;
  logic        [NumTrackers-1:0] probe_match;
  trk_idx_t                      alloc_idx;
  trk_idx_t                      pred_idx;
  trk_idx_t                      probe_idx;
  logic                          has_pred;
  logic                          comp_failed;

  // Pick the lowest free tracker
  always_comb begin
    alloc_idx = '0;
    for (int trk = NumTrackers - 1; trk >= 0; trk--) begin
      if (!busy_q[trk]) alloc_idx = trk_idx_t'(trk);
    end
  end

  assign free_o = (busy_q != '1);
  assign alloc_trk_o = trk_id_t'(alloc_idx);

  // Find the newest write of a key, for the allocation and for the probe
  always_comb begin
    for (int trk = 0; trk < NumTrackers; trk++) begin
      alloc_match[trk] = busy_q[trk] && newest_q[trk] && (key_q[trk] == alloc_key_i);
      probe_match[trk] = busy_q[trk] && newest_q[trk] && (key_q[trk] == probe_key_i);
    end
    pred_idx  = '0;
    probe_idx = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (alloc_match[trk]) pred_idx |= trk_idx_t'(trk);
      if (probe_match[trk]) probe_idx |= trk_idx_t'(trk);
    end
  end

  assign has_pred = (alloc_match != '0);
  assign pending_o = (probe_match != '0);
  assign pending_trk_o = trk_id_t'(probe_idx);

  // Register completions for one cycle, so the busy bit, the done event and
  // the poison store change at the same edge
  always_comb begin
    comp_d = '0;
    if (resp_i.valid) begin
      comp_d.valid = 1'b1;
      comp_d.trk   = trk_idx_t'(resp_i.trk_id);
      comp_d.error = resp_i.error;
      comp_d.key   = key_q[trk_idx_t'(resp_i.trk_id)];
    end else if (suppress_i) begin
      comp_d.valid = 1'b1;
      comp_d.trk   = trk_idx_t'(suppress_trk_i);
      comp_d.error = 1'b1;
      comp_d.suppr = 1'b1;
      comp_d.key   = key_q[trk_idx_t'(suppress_trk_i)];
    end
  end

  // A fill may wait only for the newest write of its key, so an error is
  // passed on to every newer write of the key and reported again at its own
  // completion. Only the first error poisons the key and is logged.
  assign comp_failed = comp_q.valid && (comp_q.error || failed_q[comp_q.trk]);

  // Update busy, order, error and the address-issued flags
  always_comb begin
    busy_d = busy_q;
    newest_d = newest_q;
    wait_d = wait_q;
    aw_d = aw_q;
    failed_d = failed_q;

    if (comp_q.valid) begin
      busy_d[comp_q.trk] = 1'b0;
      aw_d[comp_q.trk]   = 1'b0;
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (pred_q[trk] == comp_q.trk) wait_d[trk] = 1'b0;
      end
    end

    if (comp_failed) begin
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (busy_q[trk] && (key_q[trk] == comp_q.key)) failed_d[trk] = 1'b1;
      end
    end

    if (req_fire_i) begin
      aw_d[trk_idx_t'(req_trk_i)] = 1'b1;
    end

    if (alloc_i) begin
      busy_d[alloc_idx]   = 1'b1;
      newest_d[alloc_idx] = 1'b1;
      wait_d[alloc_idx]   = has_pred && !(comp_q.valid && (comp_q.trk == pred_idx));
      failed_d[alloc_idx] = comp_failed && (alloc_key_i == comp_q.key);
      if (has_pred) newest_d[pred_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      newest_q <= '0;
      wait_q <= '0;
      aw_q <= '0;
      failed_q <= '0;
      pred_q <= '0;
      comp_q <= '0;
      done_q <= '0;
    end else begin
      busy_q <= busy_d;
      newest_q <= newest_d;
      wait_q <= wait_d;
      aw_q <= aw_d;
      failed_q <= failed_d;
      comp_q <= comp_d;
      done_q <= '{valid: comp_q.valid, trk_id: trk_id_t'(comp_q.trk), error: comp_failed};
      if (alloc_i) pred_q[alloc_idx] <= pred_idx;
    end
  end

  // Keys and entries need no reset, busy qualifies them
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      key_q[alloc_idx]   <= alloc_key_i;
      entry_q[alloc_idx] <= alloc_entry_i;
    end
  end

  assign wait_o = wait_q;
  assign entry_o = entry_q;
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign poison_o = comp_q.valid && comp_q.error;
  assign poison_key_o = comp_q.key;
  assign poison_suppr_o = comp_q.suppr;

  // Upper id bits stay zero in small builds
  logic unused_ids;
  assign unused_ids = ^{req_trk_i, suppress_trk_i, resp_i.trk_id};

  `BZT_ASSERT(AllocFree, alloc_i |-> free_o)
  `BZT_ASSERT_ONEHOT0(OnePredecessor, alloc_match)
  `BZT_ASSERT_ONEHOT0(OneNewestPerKey, probe_match)
  `BZT_ASSERT(
      RespBusy,
      resp_i.valid |-> (32'(resp_i.trk_id) < NumTrackers) && busy_q[trk_idx_t'(resp_i.trk_id)] && aw_q[trk_idx_t'(resp_i.trk_id)])
  `BZT_ASSERT(RespInOrder, resp_i.valid |-> !wait_q[trk_idx_t'(resp_i.trk_id)])
  `BZT_ASSERT(
      SuppressBusy,
      suppress_i |-> busy_q[trk_idx_t'(suppress_trk_i)] && !aw_q[trk_idx_t'(suppress_trk_i)] && !wait_q[trk_idx_t'(suppress_trk_i)])
  `BZT_ASSERT(SuppressNotWithResp, suppress_i |-> !resp_i.valid)
  `BZT_ASSERT(
      ReqOnce,
      req_fire_i |-> busy_q[trk_idx_t'(req_trk_i)] && !aw_q[trk_idx_t'(req_trk_i)] && !wait_q[trk_idx_t'(req_trk_i)])
  `BZT_ASSERT(CompOnce, comp_q.valid |-> busy_q[comp_q.trk])
  `BZT_ASSERT(NoCompTwice, comp_q.valid && comp_d.valid |-> comp_q.trk != comp_d.trk)

endmodule

// Pooling reorder ring rules

module bzt_pool_rob_rules
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter int unsigned NumSlots = MaxSlots,
    parameter int unsigned DataCheckW = DataW,
    parameter int unsigned DrainBound = 3,
    localparam int unsigned SlotIdxW = $clog2(NumSlots),
    localparam int unsigned OutCreditW = $clog2(OutQueueBeats + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               rsp_tvalid_i,
    input logic                               rsp_tready_o,
    input data_t                              rsp_tdata_i,
    input rsp_user_t                          rsp_tuser_i,
    input pool_alloc_t                        alloc_i,
    input logic                               slot_free_o,
    input pool_err_evt_t                      row_err_o,
    input pool_drain_t                        drain_o,
    input logic                               out_free_i,
    input slot_status_t  [      NumSlots-1:0] slot_q,
    input logic          [      NumSlots-1:0] taken_q,
    input logic                               lookup_done,
    input logic                               update_done,
    input logic          [      SlotIdxW-1:0] current_slot_q,
    input logic          [      SlotIdxW-1:0] in_slot,
    input logic                               write_valid,
    input beat_t                              write_beat,
    input logic          [      SlotIdxW-1:0] write_slot,
    input logic                               start,
    input logic          [      SlotIdxW-1:0] head_q,
    input logic          [    OutCreditW-1:0] credits_q
);

  `include "bzt_rules.svh"

  localparam int unsigned CountW = SlotIdxW + 1;
  localparam int unsigned WaitW = $clog2(DrainBound + 2);
  localparam beat_t LastBeat = beat_t'(BeatsPerRow - 1);

  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [DataCheckW-1:0] check_data_t;

  // A slot as the rules see it, from its allocation to its free
  typedef enum logic [2:0] {
    RING_FREE     = 3'd0,
    RING_WAIT     = 3'd1,
    RING_TAKEN    = 3'd2,
    RING_COMPLETE = 3'd3,
    RING_DRAIN    = 3'd4
  } ring_state_e;

  function automatic status_e worst(status_e left, status_e right);
    return (left > right) ? left : right;
  endfunction

  function automatic logic [5:0] credits_for(direction_e direction);
    return (direction == DIR_FORWARD) ? 6'(BeatsPerRow) : 6'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // Response beats as taken on the port
  // ---------------------------------------------------------------------------

  check_data_t rsp_data_q;
  status_e     rsp_status_q;

  always_ff @(posedge clk_i) begin
    if (rsp_tvalid_i && rsp_tready_o) begin
      rsp_data_q   <= rsp_tdata_i[DataCheckW-1:0];
      rsp_status_q <= (rsp_tuser_i.status > ST_DECERR) ? ST_DECERR : rsp_tuser_i.status;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring of slots, records and data
  // ---------------------------------------------------------------------------

  ring_state_e [NumSlots-1:0] ring_q;
  slot_idx_t                  tail_q;
  slot_idx_t                  next_q;
  count_t                     held_q;
  pool_cmd_t                  record_q    [NumSlots];
  status_e     [NumSlots-1:0] status_q;
  entry_kind_e [NumSlots-1:0] kind_q;
  check_data_t                data_q      [NumSlots][BeatsPerRow];
  logic        [NumSlots-1:0] complete_now;
  slot_idx_t                  alloc_slot;
  logic                       drain_active_q;
  beat_t                      drain_beat_q;
  slot_idx_t                  drain_slot_q;

  assign alloc_slot = slot_idx_t'(alloc_i.slot);

  // A lookup is complete once rob shows it so, after its response was taken
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      complete_now[slot] = (ring_q[slot] == RING_COMPLETE) ||
                           ((ring_q[slot] == RING_TAKEN) && (slot_q[slot].state == SLOT_COMPLETE));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q   <= '0;
      tail_q   <= '0;
      next_q   <= '0;
      held_q   <= '0;
      status_q <= '0;
      kind_q   <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (complete_now[slot] && (ring_q[slot] == RING_TAKEN)) ring_q[slot] <= RING_COMPLETE;
      end
      if (lookup_done) begin
        ring_q[current_slot_q]   <= RING_TAKEN;
        status_q[current_slot_q] <= worst(status_q[current_slot_q], rsp_status_q);
      end
      if (update_done) begin
        ring_q[in_slot]   <= RING_COMPLETE;
        status_q[in_slot] <= worst(status_q[in_slot], rsp_status_q);
      end
      if (start) begin
        ring_q[next_q] <= RING_DRAIN;
        next_q         <= next_q + 1'b1;
      end
      if (slot_free_o) ring_q[drain_slot_q] <= RING_FREE;
      if (alloc_i.valid) begin
        ring_q[alloc_slot]   <= (alloc_i.entry.kind == KIND_NONE) ? RING_COMPLETE : RING_WAIT;
        status_q[alloc_slot] <= alloc_i.entry.status;
        kind_q[alloc_slot]   <= alloc_i.entry.kind;
        tail_q               <= tail_q + 1'b1;
      end
      held_q <= held_q + count_t'(alloc_i.valid) - count_t'(slot_free_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i.valid) record_q[alloc_slot] <= alloc_i.entry;
    if (write_valid) data_q[write_slot][write_beat] <= rsp_data_q;
  end

  // ---------------------------------------------------------------------------
  // Drain beats, bag status and row errors
  // ---------------------------------------------------------------------------

  status_e       bag_status_q;
  status_e       drain_status_q;
  pool_err_evt_t row_err_q;
  pool_cmd_t     head_record;
  status_e       head_bag_status;

  assign head_record = record_q[next_q];
  assign head_bag_status = head_record.first ? status_q[next_q] :
                                               worst(bag_status_q, status_q[next_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_beat_q   <= '0;
      drain_slot_q   <= '0;
      bag_status_q   <= ST_OKAY;
      drain_status_q <= ST_OKAY;
      row_err_q      <= '0;
    end else begin
      row_err_q <= '0;
      if (start) begin
        drain_active_q <= 1'b1;
        drain_beat_q   <= '0;
        drain_slot_q   <= next_q;
        bag_status_q   <= head_bag_status;
        drain_status_q <= head_bag_status;
        if ((head_record.kind != KIND_NONE) && (status_q[next_q] != ST_OKAY)) begin
          row_err_q.valid    <= 1'b1;
          row_err_q.code     <= (status_q[next_q] == ST_POISON) ? POOL_ERR_ROW_POISON :
                                                                  POOL_ERR_ROW_DECERR;
          row_err_q.tag      <= slot_id_t'(next_q);
          row_err_q.table_id <= head_record.table_id;
          row_err_q.row      <= head_record.row;
          row_err_q.bag_id   <= head_record.bag_id;
        end
      end else if (drain_active_q) begin
        drain_active_q <= drain_beat_q != LastBeat;
        drain_beat_q   <= drain_beat_q + 1'b1;
      end
    end
  end

  // Compare every drain beat with the record and the data of its slot
  pool_cmd_t drain_record;
  logic      drain_matches;

  assign drain_record = record_q[drain_slot_q];

  always_comb begin
    drain_matches = (drain_o.beat == drain_beat_q) &&
                    (drain_o.has_data == (drain_record.kind == KIND_LOOKUP)) &&
                    (drain_o.weight == drain_record.weight) &&
                    (drain_o.format == drain_record.format) &&
                    (drain_o.direction == drain_record.direction) &&
                    (drain_o.first == drain_record.first) &&
                    (drain_o.last == drain_record.last) &&
                    (drain_o.bag_id == drain_record.bag_id) &&
                    (drain_o.status == drain_status_q);
    if (drain_o.has_data && (drain_o.data[DataCheckW-1:0] != data_q[drain_slot_q][drain_beat_q])) begin
      drain_matches = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output credits spent and not yet returned
  // ---------------------------------------------------------------------------

  logic [5:0] owed_q;
  logic [5:0] spend;

  assign spend = (drain_o.valid && (drain_o.beat == '0) && drain_o.last) ?
                 credits_for(drain_o.direction) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + spend - 6'(out_free_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles a complete head slot waits with its credits at hand
  // ---------------------------------------------------------------------------

  logic [WaitW-1:0] wait_q;
  logic             head_ready;
  logic             drain_ending;

  assign head_ready = complete_now[next_q] && (!head_record.last ||
                      (6'(credits_q) >= credits_for(head_record.direction)));
  assign drain_ending = !drain_active_q || (drain_beat_q == LastBeat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (head_ready && !start) begin
      if (wait_q <= WaitW'(DrainBound)) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  logic states_agree;
  logic free_after_drain;

  always_comb begin
    states_agree     = 1'b1;
    free_after_drain = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      case (slot_q[slot].state)
        SLOT_FREE: begin
          if (!((ring_q[slot] == RING_FREE) ||
                ((ring_q[slot] == RING_DRAIN) && drain_active_q && (drain_beat_q == LastBeat) &&
                 (drain_slot_q == slot_idx_t'(slot))))) begin
            free_after_drain = 1'b0;
          end
        end
        SLOT_ISSUED: begin
          if (ring_q[slot] != (taken_q[slot] ? RING_TAKEN : RING_WAIT)) states_agree = 1'b0;
          if (slot_q[slot].kind != kind_q[slot]) states_agree = 1'b0;
        end
        SLOT_COMPLETE: begin
          if ((ring_q[slot] == RING_FREE) || (ring_q[slot] == RING_WAIT)) states_agree = 1'b0;
        end
        default: states_agree = 1'b0;
      endcase
      if ((ring_q[slot] > RING_DRAIN) ||
          ((ring_q[slot] == RING_DRAIN) && (!drain_active_q || (drain_slot_q != slot_idx_t'(slot))))) begin
        states_agree = 1'b0;
      end
    end
  end

  // Check that the held slots run from the oldest to the tail, that the
  // draining slot is the oldest and the next to drain follows it, and that
  // rob's kind and status of every held slot are the rules' own
  slot_idx_t oldest;
  logic      ring_window;
  logic      held_agree;

  assign oldest = tail_q - slot_idx_t'(held_q);

  always_comb begin
    ring_window = (next_q == oldest + slot_idx_t'(drain_active_q)) && (head_q == next_q);
    if (drain_active_q && ((drain_slot_q != oldest) || (held_q == '0) ||
                           (ring_q[drain_slot_q] != RING_DRAIN))) begin
      ring_window = 1'b0;
    end
    held_agree = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if ((ring_q[slot] != RING_FREE) != (count_t'(slot_idx_t'(tail_q - 1'b1 - slot_idx_t'(slot))) < held_q)) begin
        ring_window = 1'b0;
      end
      if ((ring_q[slot] != RING_FREE) &&
          ((slot_q[slot].kind != kind_q[slot]) || (slot_q[slot].status != status_q[slot]) ||
           (record_q[slot].kind != kind_q[slot]) || (kind_q[slot] == 2'd3))) begin
        held_agree = 1'b0;
      end
      if (((ring_q[slot] == RING_WAIT) && (kind_q[slot] == KIND_NONE)) ||
          ((ring_q[slot] == RING_TAKEN) && (kind_q[slot] != KIND_LOOKUP))) begin
        held_agree = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // Slots are taken in ring order, each only once freed. The free pulse
  // itself may meet the allocation of its slot.
  `BZT_RULE(PoolRobAllocFree, !alloc_i.valid ||
                              ((alloc_slot == tail_q) && (slot_q[alloc_slot].state == SLOT_FREE) &&
                               ((ring_q[alloc_slot] == RING_FREE) ||
                                (slot_free_o && (drain_slot_q == alloc_slot))) &&
                               (32'(alloc_i.slot) < NumSlots)))
  `BZT_RULE(PoolRobHeldInRing, 32'(held_q) <= NumSlots)

  // A response is taken once, by a slot waiting for it, and beats are
  // written only into a lookup slot waiting for its response
  `BZT_RULE(PoolRobTakeWaiting, !lookup_done ||
                                ((ring_q[current_slot_q] == RING_WAIT) &&
                                 (kind_q[current_slot_q] == KIND_LOOKUP)))
  `BZT_RULE(PoolRobUpdateTakeWaiting, !update_done ||
                                      ((ring_q[in_slot] == RING_WAIT) &&
                                       (kind_q[in_slot] == KIND_UPDATE)))
  `BZT_RULE(PoolRobOneTake, !(lookup_done && update_done))
  `BZT_RULE(PoolRobWriteWaiting, !write_valid ||
                                 ((ring_q[write_slot] == RING_WAIT) &&
                                  (kind_q[write_slot] == KIND_LOOKUP)))
  `BZT_RULE(PoolRobStatesAgree, states_agree)

  // Slots drain in ring order once complete, four beats in a row, and are
  // freed after their last drain read
  `BZT_RULE(PoolRobDrainInOrder, !start || ((head_q == next_q) && complete_now[next_q]))
  `BZT_RULE(PoolRobDrainBeats, (drain_o.valid == drain_active_q) && (!drain_o.valid || drain_matches))
  `BZT_RULE(PoolRobFreeAfterDrain, free_after_drain)
  `BZT_RULE(PoolRobFreePulse, slot_free_o == (drain_active_q && (drain_beat_q == LastBeat)))
  `BZT_RULE(PoolRobRowError, row_err_o == row_err_q)

  // A complete head slot with its credits at hand starts within the bound,
  // and in the cycle of the last beat of the slot before it at the latest
  `BZT_RULE(PoolRobDrainWithin, 32'(wait_q) <= DrainBound)
  `BZT_RULE(PoolRobStartOnTime, !(head_ready && drain_ending) || start)

  // Output credits stay between zero and their start value
  `BZT_RULE(PoolRobCreditsInRange, credits_q <= OutCreditW'(OutQueueBeats))
  `BZT_RULE(PoolRobCreditsCounted, 32'(credits_q) + 32'(owed_q) + 32'(spend) == OutQueueBeats)
  `BZT_RULE(PoolRobCreditReturnOwed, !out_free_i || (owed_q != '0))

  // Invariants that make the rules inductive
  `BZT_RULE(PoolRobRingWindow, ring_window)
  `BZT_RULE(PoolRobHeldAgree, held_agree)
  `BZT_RULE(PoolRobWaitReady, (wait_q == '0) || head_ready)

endmodule

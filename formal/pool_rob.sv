// Pooling reorder ring proof harness

module bzt_pool_rob_formal
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter int unsigned NumSlots = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      rsp_valid_any,
    input data_t     rsp_data_any,
    input tenant_t   rsp_tid_any,
    input logic      rsp_last_any,
    input rsp_user_t rsp_user_any,
    input tenant_t   tenant_any,
    input logic      alloc_any,
    input pool_cmd_t entry_any,
    input logic      out_free_any
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = SlotIdxW + 1;
  localparam int unsigned DrainBound = 3;

  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [CountW-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ---------------------------------------------------------------------------
  // Issue: allocation in ring order in any cycle while a slot is free,
  // counting a slot free from the cycle of its free pulse, which is a cycle
  // sooner than issue allocates
  // ---------------------------------------------------------------------------

  logic        slot_free;
  count_t      issue_held_q;
  slot_idx_t   issue_tail_q;
  logic        first_q;
  direction_e  bag_direction_q;
  format_e     bag_format_q;
  bag_id_t     bag_id_q;
  pool_alloc_t alloc;

  always_comb begin
    alloc       = '0;
    alloc.valid = alloc_any && !init_q && (32'(issue_held_q) - 32'(slot_free) < NumSlots);
    alloc.slot  = slot_id_t'(issue_tail_q);
    alloc.entry = entry_any;
  end

  // Frame entries into bags as cmd does
  always_comb begin
    if (alloc.valid) begin
      assume (entry_any.kind != 2'd3);
      assume (entry_any.first == first_q);
      if (!first_q) begin
        assume (entry_any.direction == bag_direction_q);
        assume (entry_any.format == bag_format_q);
        assume (entry_any.bag_id == bag_id_q);
      end
      if (entry_any.kind == KIND_LOOKUP) assume (entry_any.direction == DIR_FORWARD);
      if (entry_any.kind == KIND_UPDATE) assume (entry_any.direction == DIR_BACKWARD);
      if (entry_any.kind != KIND_NONE) begin
        assume (entry_any.status == ST_OKAY);
      end else begin
        assume ((entry_any.status == ST_OKAY) || (entry_any.status == ST_DECERR));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_held_q    <= '0;
      issue_tail_q    <= '0;
      first_q         <= 1'b1;
      bag_direction_q <= DIR_FORWARD;
      bag_format_q    <= FMT_FP32;
      bag_id_q        <= '0;
    end else begin
      issue_held_q <= issue_held_q + count_t'(alloc.valid) - count_t'(slot_free);
      if (alloc.valid) begin
        issue_tail_q    <= issue_tail_q + 1'b1;
        first_q         <= entry_any.last;
        bag_direction_q <= entry_any.direction;
        bag_format_q    <= entry_any.format;
        bag_id_q        <= entry_any.bag_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tenant: written only while no slot is held and none is allocated
  // ---------------------------------------------------------------------------

  tenant_t tenant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant_q <= '0;
    end else if ((issue_held_q == '0) && !alloc.valid) begin
      tenant_q <= tenant_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Out: one credit back for a beat of a bag already spent for
  // ---------------------------------------------------------------------------

  logic out_free;

  assign out_free = out_free_any;

  always_comb begin
    if (out_free) assume (u_rob.u_rules.owed_q != '0);
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic          rsp_ready;
  pool_drain_t   drain;
  pool_err_evt_t rsp_err;
  pool_err_evt_t row_err;

  bzt_pool_rob #(
      .NumSlots(NumSlots)
  ) u_rob (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rsp_tvalid_i(rsp_valid_any),
      .rsp_tready_o(rsp_ready),
      .rsp_tdata_i (rsp_data_any),
      .rsp_tid_i   (rsp_tid_any),
      .rsp_tlast_i (rsp_last_any),
      .rsp_tuser_i (rsp_user_any),
      .alloc_i     (alloc),
      .slot_free_o (slot_free),
      .tenant_i    (tenant_q),
      .rsp_err_o   (rsp_err),
      .row_err_o   (row_err),
      .drain_o     (drain),
      .out_free_i  (out_free)
  );

  // ---------------------------------------------------------------------------
  // Beats written into each slot since reset
  // ---------------------------------------------------------------------------

  logic [NumSlots-1:0][BeatsPerRow-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (u_rob.write_valid) begin
      written_q[u_rob.write_slot][u_rob.write_beat] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Harness invariants
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RING_FREE     = 3'd0,
    RING_WAIT     = 3'd1,
    RING_TAKEN    = 3'd2,
    RING_COMPLETE = 3'd3,
    RING_DRAIN    = 3'd4
  } ring_state_e;

  ring_state_e [NumSlots-1:0] ring;
  logic [2:0] drain_left;
  logic [2:0] record_left;
  logic [1:0] bank_data [BeatsPerRow][NumSlots];
  logic [1:0] bank_rdata [BeatsPerRow];
  logic [BeatsPerRow-1:0][1:0] queue_count;
  slot_idx_t [BeatsPerRow-1:0] queue_slot;
  logic [BeatsPerRow-1:0][1:0] queue_data;
  pool_cmd_t record_ram [NumSlots];
  pool_cmd_t record_rdata [2];

  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_bank_view
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slots
      assign bank_data[bank][slot] = u_rob.g_banks[bank].u_bank.u_ram.g_flops.mem_q[slot][1:0];
    end
    assign bank_rdata[bank]  = u_rob.g_banks[bank].u_bank.u_ram.g_flops.rdata_q[1:0];
    assign queue_count[bank] = u_rob.g_banks[bank].u_bank.queue_count_q;
    assign queue_slot[bank]  = u_rob.g_banks[bank].u_bank.queue_q[0].addr;
    assign queue_data[bank]  = u_rob.g_banks[bank].u_bank.queue_q[0].data[1:0];
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_record_view
    assign record_ram[slot] = u_rob.g_records[slot%2].u_records.g_flops.mem_q[slot/2];
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_record_rdata
    assign record_rdata[bank] = u_rob.g_records[bank].u_records.g_flops.rdata_q;
  end

  // Cycles until the drain and the record register let the head start
  always_comb begin
    ring        = u_rob.u_rules.ring_q;
    drain_left  = (u_rob.drain_valid_q && (u_rob.drain_beat_q != 2'd3)) ?
                  3'd3 - 3'(u_rob.drain_beat_q) : 3'd0;
    record_left = u_rob.rec_valid_q ? 3'd0 :
                  u_rob.read_data_q ? 3'd1 :
                  u_rob.read_wait_q ? ((u_rob.drain_beat_q == 2'd0) ? 3'd3 : 3'd2) : 3'd7;
  end

  always_comb begin
    if (rst_ni) begin
      // Issue's count and tail are the rules' own
      assert (issue_held_q == u_rob.u_rules.held_q);
      assert (issue_tail_q == u_rob.u_rules.tail_q);

      // Check the drain against the rules' copy of it
      assert (u_rob.drain_valid_q == u_rob.u_rules.drain_active_q);
      assert (u_rob.head_next_q == u_rob.head_q + 1'b1);
      assert (u_rob.slot_free_q == (u_rob.drain_valid_q && (u_rob.drain_beat_q == 2'd3)));
      assert (u_rob.bag_status_q == u_rob.u_rules.bag_status_q);
      assert (u_rob.row_err_q == u_rob.u_rules.row_err_q);
      if (u_rob.drain_valid_q) begin
        assert (u_rob.drain_beat_q == u_rob.u_rules.drain_beat_q);
        assert (u_rob.drain_slot_q == u_rob.u_rules.drain_slot_q);
        assert (u_rob.drain_info_q.has_data == (u_rob.u_rules.kind_q[u_rob.drain_slot_q] == KIND_LOOKUP));
        assert (u_rob.drain_info_q.weight == u_rob.u_rules.drain_record.weight);
        assert (u_rob.drain_info_q.format == u_rob.u_rules.drain_record.format);
        assert (u_rob.drain_info_q.direction == u_rob.u_rules.drain_record.direction);
        assert (u_rob.drain_info_q.first == u_rob.u_rules.drain_record.first);
        assert (u_rob.drain_info_q.last == u_rob.u_rules.drain_record.last);
        assert (u_rob.drain_info_q.bag_id == u_rob.u_rules.drain_record.bag_id);
        assert (u_rob.drain_info_q.status == u_rob.u_rules.drain_status_q);
        assert ((u_rob.slot_q[u_rob.drain_slot_q].state == SLOT_FREE) == (u_rob.drain_beat_q == 2'd3));
      end

      // Check the record register and its read against the rules' records.
      // A read runs in the first three beats of the drain before it, and one
      // that waited in beat 0 finds the next allocation in the other bank.
      assert (!(u_rob.read_wait_q && u_rob.read_data_q));
      if (u_rob.rec_valid_q) begin
        assert (!u_rob.read_wait_q && !u_rob.read_data_q &&
                (u_rob.rec_q == u_rob.u_rules.head_record));
      end
      if (u_rob.read_wait_q || u_rob.read_data_q) assert (u_rob.read_slot_q == u_rob.head_q);
      if (u_rob.read_wait_q) begin
        assert (u_rob.drain_valid_q && (u_rob.drain_beat_q <= 2'd1));
        if (u_rob.drain_beat_q == 2'd1) assert (issue_tail_q[0] != u_rob.read_slot_q[0]);
      end
      if (u_rob.read_data_q) begin
        assert (u_rob.drain_valid_q && (u_rob.drain_beat_q != 2'd0) && (u_rob.drain_beat_q != 2'd3));
        assert (record_rdata[u_rob.read_slot_q[0]] == u_rob.u_rules.head_record);
      end
      if (u_rob.rec_valid_q || u_rob.read_wait_q || u_rob.read_data_q) begin
        assert ((ring[u_rob.head_q] != RING_FREE) && (ring[u_rob.head_q] != RING_DRAIN));
      end else begin
        assert (ring[u_rob.head_q] == RING_FREE);
      end

      // Check that a complete head waits no longer than the drain and the
      // record read take
      if (u_rob.u_rules.wait_q != '0) begin
        assert (32'(u_rob.u_rules.wait_q) + 32'((drain_left > record_left) ? drain_left : record_left)
                <= DrainBound);
      end

      // Check the response under way
      assert (!(u_rob.busy_q && u_rob.drop_q));
      if (u_rob.busy_q) begin
        assert ((ring[u_rob.current_slot_q] == RING_WAIT) &&
                (u_rob.u_rules.kind_q[u_rob.current_slot_q] == KIND_LOOKUP) &&
                (u_rob.beat_q != '0));
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          if (2'(beat) < u_rob.beat_q) assert (written_q[u_rob.current_slot_q][beat]);
        end
      end
      if (u_rob.in_valid_q) assert (u_rob.in_data_q[1:0] == u_rob.u_rules.rsp_data_q);
      if (u_rob.in_valid_q) begin
        assert (u_rob.u_rules.rsp_status_q ==
                ((u_rob.in_user_q.status > ST_DECERR) ? ST_DECERR : u_rob.in_user_q.status));
      end

      // A write waits in a bank queue only in the cycle after a drain read
      // of its bank, and for a slot still waiting or taken
      if (u_rob.tenant_q != tenant_q) assert (issue_held_q == '0);
      for (int bank = 0; bank < BeatsPerRow; bank++) begin
        assert (queue_count[bank] <= 2'd1);
        if (queue_count[bank] != '0) begin
          assert (u_rob.drain_valid_q && (u_rob.drain_beat_q == 2'(bank)));
          assert (u_rob.u_rules.kind_q[queue_slot[bank]] == KIND_LOOKUP);
          if (bank < BeatsPerRow - 1) begin
            assert (u_rob.busy_q && (u_rob.beat_q == 2'(bank + 1)) &&
                    (u_rob.current_slot_q == queue_slot[bank]));
          end else begin
            assert (!u_rob.busy_q);
          end
          assert ((ring[queue_slot[bank]] == RING_WAIT) || (ring[queue_slot[bank]] == RING_TAKEN));
          assert (written_q[queue_slot[bank]][bank]);
          assert (queue_data[bank] == u_rob.u_rules.data_q[queue_slot[bank]][bank]);
        end
      end

      for (int slot = 0; slot < NumSlots; slot++) begin
        // A taken lookup not yet complete has its beat 3 in the queue
        if ((u_rob.slot_q[slot].state == SLOT_ISSUED) && u_rob.taken_q[slot]) begin
          assert ((queue_count[3] != '0) && (queue_slot[3] == slot_idx_t'(slot)));
        end

        // Every beat written holds the rules' data, in its bank or queue
        for (int bank = 0; bank < BeatsPerRow; bank++) begin
          if (written_q[slot][bank] &&
              !((queue_count[bank] != '0) && (queue_slot[bank] == slot_idx_t'(slot)))) begin
            assert (bank_data[bank][slot] == u_rob.u_rules.data_q[slot][bank]);
          end
        end

        // A taken lookup had all four beats written
        if (((ring[slot] == RING_TAKEN) || (ring[slot] == RING_COMPLETE) ||
             (ring[slot] == RING_DRAIN)) && (u_rob.u_rules.kind_q[slot] == KIND_LOOKUP)) begin
          assert (written_q[slot] == '1);
        end

        // The record RAM holds the record of every held slot
        if (ring[slot] != RING_FREE) assert (record_ram[slot] == u_rob.u_rules.record_q[slot]);
      end

      // The drain reads of the slot so far hold its beats
      if (u_rob.drain_valid_q && u_rob.drain_info_q.has_data) begin
        for (int bank = 0; bank < BeatsPerRow; bank++) begin
          if (2'(bank) <= u_rob.drain_beat_q) begin
            assert (bank_rdata[bank] == u_rob.u_rules.data_q[u_rob.drain_slot_q][bank]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  logic [3:0] allocs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocs_q <= '0;
    end else if (alloc.valid && (allocs_q != '1)) begin
      allocs_q <= allocs_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      cover (drain.valid && drain.has_data && (drain.beat == 2'd3));
      cover (slot_free && (u_rob.u_rules.held_q == count_t'(NumSlots)));
      cover (drain.valid && drain.last && (drain.direction == DIR_BACKWARD) && (drain.status != ST_OKAY));
      cover (u_rob.u_rules.wait_q == 2'(DrainBound));
      cover (u_rob.rec_valid_q && u_rob.rec_q.last && !u_rob.credits_ok);
      cover (alloc.valid && slot_free && (alloc.slot == slot_id_t'(u_rob.drain_slot_q)));
      cover (queue_count != '0);
      cover (u_rob.read_wait_q && !u_rob.read_go);
      cover (u_rob.read_go && alloc.valid);
      cover (alloc.valid && (allocs_q >= 4'd4));
      cover (rsp_err.valid && (rsp_err.code == POOL_ERR_RSP_LENGTH));
      cover (row_err.valid && (row_err.code == POOL_ERR_ROW_POISON));
      cover ((u_rob.tenant_q != tenant_q) && (allocs_q != '0));
    end
  end

endmodule

bind bzt_pool_rob bzt_pool_rob_rules #(
    .NumSlots  (NumSlots),
    .DataCheckW(2),
    .DrainBound(3)
) u_rules (
    `include "bzt_pool_rob_ports.svh"
);

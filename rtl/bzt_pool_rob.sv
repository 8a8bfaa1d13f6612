// Pooling reorder ring

module bzt_pool_rob
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter int unsigned NumSlots = MaxSlots
) (
    input logic clk_i,
    input logic rst_ni,

    // Row response
    input  logic      rsp_tvalid_i,
    output logic      rsp_tready_o,
    input  data_t     rsp_tdata_i,
    input  tenant_t   rsp_tid_i,
    input  logic      rsp_tlast_i,
    input  rsp_user_t rsp_tuser_i,

    // Slot allocation
    input  pool_alloc_t alloc_i,
    output logic        slot_free_o,

    // Registers
    input  tenant_t       tenant_i,
    output pool_err_evt_t rsp_err_o,
    output pool_err_evt_t row_err_o,

    // Drain to mac, output credits from out
    output pool_drain_t drain_o,
    input  logic        out_free_i
);

  `include "bzt_assert.svh"

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned RecordW = $bits(pool_cmd_t);
  localparam int unsigned OutCreditW = $clog2(OutQueueBeats + 1);
  localparam beat_t LastBeat = beat_t'(BeatsPerRow - 1);

  typedef logic [SlotIdxW-1:0] slot_idx_t;

  // Fields of the draining slot, held for its four beats
  typedef struct packed {
    logic       has_data;
    fp32_t      weight;
    format_e    format;
    direction_e direction;
    logic       first;
    logic       last;
    bag_id_t    bag_id;
    status_e    status;
  } drain_info_t;

  // Worse of two statuses, DECERR over POISON over OKAY
  function automatic status_e worst(status_e left, status_e right);
    worst = (left > right) ? left : right;
  endfunction

  // Response status, with the unused code taken as DECERR
  function automatic status_e response_status(status_e status);
    response_status = (status > ST_DECERR) ? ST_DECERR : status;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic      ready_q;
  logic      in_valid_q;
  data_t     in_data_q;
  tenant_t   in_tid_q;
  logic      in_last_q;
  rsp_user_t in_user_q;

  // Accept every beat from the second cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      in_valid_q <= rsp_tvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_tvalid_i && ready_q) begin
      in_data_q <= rsp_tdata_i;
      in_tid_q  <= rsp_tid_i;
      in_last_q <= rsp_tlast_i;
      in_user_q <= rsp_tuser_i;
    end
  end

  assign rsp_tready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Response checks
  // ---------------------------------------------------------------------------

  slot_status_t [NumSlots-1:0] slot_d, slot_q;
  logic [NumSlots-1:0] taken_d, taken_q;

  logic busy_d, busy_q;
  logic drop_d, drop_q;
  tenant_t tenant_q;
  logic tenant_cut;
  logic busy;
  logic drop;
  beat_t beat_d, beat_q;
  slot_idx_t current_slot_d, current_slot_q;

  logic        own;
  slot_idx_t   in_slot;
  logic        tag_in_range;
  slot_state_e in_state;
  entry_kind_e in_kind;
  logic        waiting;
  logic        opcode_ok;
  status_e     rsp_status;

  logic        write_valid;
  beat_t       write_beat;
  slot_idx_t   write_slot;
  logic        lookup_done;
  logic        update_done;
  pool_err_evt_t rsp_err_d, rsp_err_q;

  assign own = in_valid_q && (in_tid_q == tenant_i);

  // A change of tenant ends the response being followed, so that a stray
  // response of the old tenant cut short cannot swallow the first response
  // of the new one
  assign tenant_cut = (tenant_i != tenant_q);
  assign busy = busy_q && !tenant_cut;
  assign drop = drop_q && !tenant_cut;
  assign in_slot = in_user_q.tag[SlotIdxW-1:0];
  assign in_state = slot_q[in_slot].state;
  assign in_kind = slot_q[in_slot].kind;
  assign rsp_status = response_status(in_user_q.status);

  if (NumSlots == MaxSlots) begin : g_full_tags
    assign tag_in_range = 1'b1;
  end else begin : g_part_tags
    assign tag_in_range = (in_user_q.tag[SlotW-1:SlotIdxW] == '0);
  end

  // A response is taken once, by a slot whose request went out
  assign waiting   = tag_in_range && (in_state == SLOT_ISSUED) && !taken_q[in_slot];
  assign opcode_ok = (in_user_q.opcode == OP_UPDATE) == (in_kind == KIND_UPDATE);

  // Follow each response beat by beat
  always_comb begin
    busy_d         = busy;
    drop_d         = drop;
    beat_d         = beat_q;
    current_slot_d = current_slot_q;
    write_valid    = 1'b0;
    write_beat     = beat_q;
    write_slot     = current_slot_q;
    lookup_done    = 1'b0;
    update_done    = 1'b0;
    rsp_err_d      = '0;

    if (own) begin
      if (drop) begin
        drop_d = !in_last_q;
      end else if (busy) begin
        rsp_err_d.tag = SlotW'(current_slot_q);
        if (in_last_q != (beat_q == LastBeat)) begin
          rsp_err_d.valid = 1'b1;
          rsp_err_d.code  = POOL_ERR_RSP_LENGTH;
          busy_d          = 1'b0;
          drop_d          = !in_last_q;
        end else begin
          write_valid = 1'b1;
          beat_d      = beat_q + 1'b1;
          busy_d      = !in_last_q;
          lookup_done = in_last_q;
        end
      end else begin
        rsp_err_d.tag = in_user_q.tag;
        if (!waiting || !opcode_ok) begin
          rsp_err_d.valid = 1'b1;
          rsp_err_d.code  = waiting ? POOL_ERR_RSP_OPCODE : POOL_ERR_RSP_TAG;
          drop_d          = !in_last_q;
        end else if (in_kind == KIND_UPDATE) begin
          if (in_last_q) begin
            update_done = 1'b1;
          end else begin
            rsp_err_d.valid = 1'b1;
            rsp_err_d.code  = POOL_ERR_RSP_LENGTH;
            drop_d          = 1'b1;
          end
        end else if (in_last_q) begin
          rsp_err_d.valid = 1'b1;
          rsp_err_d.code  = POOL_ERR_RSP_LENGTH;
        end else begin
          write_valid    = 1'b1;
          write_beat     = '0;
          write_slot     = in_slot;
          beat_d         = beat_t'(1);
          busy_d         = 1'b1;
          current_slot_d = in_slot;
        end
      end
    end
    if (!rsp_err_d.valid) begin
      rsp_err_d.tag = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      drop_q         <= 1'b0;
      tenant_q       <= '0;
      beat_q         <= '0;
      current_slot_q <= '0;
      rsp_err_q      <= '0;
    end else begin
      busy_q         <= busy_d;
      drop_q         <= drop_d;
      tenant_q       <= tenant_i;
      beat_q         <= beat_d;
      current_slot_q <= current_slot_d;
      rsp_err_q      <= rsp_err_d;
    end
  end

  assign rsp_err_o = rsp_err_q;

  // ---------------------------------------------------------------------------
  // Beat banks
  // ---------------------------------------------------------------------------

  logic      [BeatsPerRow-1:0] bank_read;
  slot_idx_t [BeatsPerRow-1:0] bank_read_slot;
  logic      [BeatsPerRow-1:0] bank_write;
  logic      [BeatsPerRow-1:0] bank_written;
  slot_idx_t [BeatsPerRow-1:0] bank_written_slot;
  data_t     [BeatsPerRow-1:0] bank_rdata;
  logic                        beat3_written;
  slot_idx_t                   beat3_slot;

  // Drain reads take the bank, and a response write that meets one waits in
  // the bank's queue
  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_banks
    assign bank_write[bank] = write_valid && (write_beat == beat_t'(bank));

    bzt_queued_bank #(
        .Depth     (NumSlots),
        .Width     (DataW),
        .QueueDepth(BankQueueDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_req_i      (bank_read[bank]),
        .rd_addr_i     (bank_read_slot[bank]),
        .rd_data_o     (bank_rdata[bank]),
        .wr_req_i      (bank_write[bank]),
        .wr_addr_i     (write_slot),
        .wr_data_i     (in_data_q),
        .wr_done_o     (bank_written[bank]),
        .wr_done_addr_o(bank_written_slot[bank])
    );
  end

  // A lookup is complete once its beat 3 is in its bank
  assign beat3_written = bank_written[LastBeat];
  assign beat3_slot = bank_written_slot[LastBeat];

  // ---------------------------------------------------------------------------
  // Slot records
  // ---------------------------------------------------------------------------

  localparam int unsigned RecordDepth = NumSlots / 2;

  slot_idx_t                       head_q;
  slot_idx_t                       head_next_q;
  slot_idx_t                       head_d;
  logic                            start;

  logic                            rec_valid_q;
  pool_cmd_t                       rec_q;
  logic                            read_wait_q;
  logic                            read_data_q;
  slot_idx_t                       read_slot_q;
  logic                            read_go;
  logic                            rec_free;
  logic                            read_idle;
  logic                            want_allocated;
  logic                            read_decide;
  logic                            bypass;
  slot_idx_t                       alloc_slot;

  logic      [1:0]                 record_write;
  logic      [1:0]                 record_req;
  logic      [1:0][SlotIdxW-2:0]   record_addr;
  logic      [1:0][ RecordW-1:0]   record_rdata;

  assign alloc_slot = alloc_i.slot[SlotIdxW-1:0];
  assign head_d = start ? head_next_q : head_q;

  // Fetch the next head's record while the current slot drains. A record
  // allocated while rob waits for it is taken from the allocation itself.
  assign rec_free = !rec_valid_q || start;
  assign read_idle = !read_wait_q && !read_data_q;
  assign want_allocated = start ? (slot_q[head_next_q].state != SLOT_FREE) :
                                  (slot_q[head_q].state != SLOT_FREE);
  assign read_decide = rec_free && read_idle && want_allocated;
  assign bypass = rec_free && read_idle && !want_allocated && alloc_i.valid &&
                  (alloc_slot == head_d);

  // Records of even and odd slots are kept in two banks. An allocation takes
  // its bank in any cycle, and a read that meets it waits one cycle, because
  // the allocation after it names the next slot, which is in the other bank.
  assign read_go = read_wait_q && !record_write[read_slot_q[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      read_data_q <= 1'b0;
      read_slot_q <= '0;
      rec_valid_q <= 1'b0;
    end else begin
      read_wait_q <= read_decide || (read_wait_q && !read_go);
      read_data_q <= read_go;
      if (read_decide) begin
        read_slot_q <= head_d;
      end
      if (read_data_q || bypass) begin
        rec_valid_q <= 1'b1;
      end else if (start) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_data_q) begin
      rec_q <= pool_cmd_t'(record_rdata[read_slot_q[0]]);
    end else if (bypass) begin
      rec_q <= alloc_i.entry;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_records
    assign record_write[bank] = alloc_i.valid && (alloc_slot[0] == 1'(bank));
    assign record_req[bank] = record_write[bank] || (read_wait_q && (read_slot_q[0] == 1'(bank)));
    assign record_addr[bank] = record_write[bank] ? alloc_slot[SlotIdxW-1:1] :
                                                    read_slot_q[SlotIdxW-1:1];

    bzt_ram_sp #(
        .Depth(RecordDepth),
        .Width(RecordW)
    ) u_records (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (record_req[bank]),
        .we_i   (record_write[bank]),
        .addr_i (record_addr[bank]),
        .wdata_i(alloc_i.entry),
        .rdata_o(record_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  logic                           drain_valid_q;
  beat_t                          drain_beat_q;
  slot_idx_t                      drain_slot_q;
  drain_info_t                    drain_info_q;
  status_e                        bag_status_q;
  status_e                        slot_status;
  status_e                        bag_status;
  logic          [OutCreditW-1:0] credits_q;
  logic          [OutCreditW-1:0] credits_need;
  logic                           credits_ok;
  logic                           drain_busy;
  logic                           slot_free_q;
  logic                           free_now;
  pool_err_evt_t                  row_err_q;

  assign drain_busy = drain_valid_q && (drain_beat_q != LastBeat);
  assign credits_need = (rec_q.direction == DIR_FORWARD) ? OutCreditW'(BeatsPerRow) :
                                                           OutCreditW'(1);
  assign credits_ok = !rec_q.last || (credits_q >= credits_need);
  assign start = rec_valid_q && (slot_q[head_q].state == SLOT_COMPLETE) && !drain_busy &&
                 credits_ok;

  // Carry the worst status of the bag so far in drain order
  assign slot_status = slot_q[head_q].status;
  assign bag_status = rec_q.first ? slot_status : worst(bag_status_q, slot_status);

  // Read bank 0 in the start cycle and bank k in the k-th cycle after it
  always_comb begin
    for (int bank = 0; bank < BeatsPerRow; bank++) begin
      bank_read[bank] = drain_valid_q && drain_info_q.has_data &&
                        (drain_beat_q == beat_t'(bank - 1));
      bank_read_slot[bank] = drain_slot_q;
    end
    bank_read[0] = start && (rec_q.kind == KIND_LOOKUP);
    bank_read_slot[0] = head_q;
  end

  assign free_now = drain_valid_q && (drain_beat_q == beat_t'(BeatsPerRow - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_beat_q  <= '0;
      drain_slot_q  <= '0;
      head_q        <= '0;
      head_next_q   <= slot_idx_t'(1);
      bag_status_q  <= ST_OKAY;
      credits_q     <= OutCreditW'(OutQueueBeats);
      slot_free_q   <= 1'b0;
      row_err_q     <= '0;
    end else begin
      if (start) begin
        drain_valid_q <= 1'b1;
        drain_beat_q  <= '0;
        drain_slot_q  <= head_q;
        head_q        <= head_next_q;
        head_next_q   <= head_next_q + 1'b1;
        bag_status_q  <= bag_status;
      end else if (drain_valid_q) begin
        drain_valid_q <= (drain_beat_q != LastBeat);
        drain_beat_q  <= drain_beat_q + 1'b1;
      end
      credits_q   <= credits_q - ((start && rec_q.last) ? credits_need : '0) +
                     OutCreditW'(out_free_i);
      slot_free_q <= free_now;

      // Report a row error of the slot starting now
      row_err_q <= '0;
      if (start && (rec_q.kind != KIND_NONE) && (slot_status != ST_OKAY)) begin
        row_err_q.valid <= 1'b1;
        row_err_q.code <= (slot_status == ST_POISON) ? POOL_ERR_ROW_POISON : POOL_ERR_ROW_DECERR;
        row_err_q.tag <= SlotW'(head_q);
        row_err_q.table_id <= rec_q.table_id;
        row_err_q.row <= rec_q.row;
        row_err_q.bag_id <= rec_q.bag_id;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      drain_info_q <= '{
          has_data: rec_q.kind == KIND_LOOKUP,
          weight: rec_q.weight,
          format: rec_q.format,
          direction: rec_q.direction,
          first: rec_q.first,
          last: rec_q.last,
          bag_id: rec_q.bag_id,
          status: bag_status
      };
    end
  end

  always_comb begin
    drain_o           = '0;
    drain_o.valid     = drain_valid_q;
    drain_o.beat      = drain_beat_q;
    drain_o.has_data  = drain_info_q.has_data;
    drain_o.data      = bank_rdata[drain_beat_q];
    drain_o.weight    = drain_info_q.weight;
    drain_o.format    = drain_info_q.format;
    drain_o.direction = drain_info_q.direction;
    drain_o.first     = drain_info_q.first;
    drain_o.last      = drain_info_q.last;
    drain_o.bag_id    = drain_info_q.bag_id;
    drain_o.status    = drain_info_q.status;
  end

  assign slot_free_o = slot_free_q;
  assign row_err_o   = row_err_q;

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------

  always_comb begin
    slot_d  = slot_q;
    taken_d = taken_q;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (alloc_i.valid && (alloc_slot == slot_idx_t'(slot))) begin
        slot_d[slot].state  = (alloc_i.entry.kind == KIND_NONE) ? SLOT_COMPLETE : SLOT_ISSUED;
        slot_d[slot].kind   = alloc_i.entry.kind;
        slot_d[slot].status = alloc_i.entry.status;
        taken_d[slot]       = 1'b0;
      end
      if (lookup_done && (current_slot_q == slot_idx_t'(slot))) begin
        slot_d[slot].status = worst(slot_q[slot].status, rsp_status);
        taken_d[slot]       = 1'b1;
      end
      if (update_done && (in_slot == slot_idx_t'(slot))) begin
        slot_d[slot].state  = SLOT_COMPLETE;
        slot_d[slot].status = worst(slot_q[slot].status, rsp_status);
      end
      if (beat3_written && (beat3_slot == slot_idx_t'(slot))) begin
        slot_d[slot].state = SLOT_COMPLETE;
      end
      if (free_now && (drain_slot_q == slot_idx_t'(slot))) begin
        slot_d[slot].state = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_q[slot] <= '{state: SLOT_FREE, kind: KIND_NONE, status: ST_OKAY};
      end
      taken_q <= '0;
    end else begin
      slot_q  <= slot_d;
      taken_q <= taken_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reference copies of the ring tail and of every record written
  slot_idx_t tail_q;
  pool_cmd_t shadow_q[NumSlots];
  logic [SlotIdxW:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      held_q <= '0;
    end else begin
      if (alloc_i.valid) begin
        tail_q <= tail_q + 1'b1;
      end
      held_q <= held_q + (SlotIdxW + 1)'(alloc_i.valid) - (SlotIdxW + 1)'(slot_free_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i.valid) begin
      shadow_q[alloc_slot] <= alloc_i.entry;
    end
  end

  // Slots are taken in ring order, each only while free
  `BZT_ASSERT(AllocInOrder, alloc_i.valid |-> alloc_slot == tail_q)
  `BZT_ASSERT(AllocSlotInRange, alloc_i.valid |-> 32'(alloc_i.slot) < NumSlots)
  `BZT_ASSERT(AllocOnlyFree, alloc_i.valid |-> slot_q[alloc_slot].state == SLOT_FREE)
  `BZT_ASSERT(AllocKindKnown,
              alloc_i.valid |-> alloc_i.entry.kind inside {KIND_NONE, KIND_LOOKUP, KIND_UPDATE})
  `BZT_ASSERT(AllocNoneStatus,
              alloc_i.valid && alloc_i.entry.kind != KIND_NONE |-> alloc_i.entry.status == ST_OKAY)
  `BZT_ASSERT(RingNotOverfilled, held_q <= (SlotIdxW + 1)'(NumSlots))

  // A record read never meets a record write of its bank and waits at most
  // one cycle, and the record register always holds the head's record
  `BZT_ASSERT(RecordPortFree, read_go |-> !record_write[read_slot_q[0]])
  `BZT_ASSERT(ReadWaitsOnce, read_wait_q && !read_go |=> read_go)
  `BZT_ASSERT(RecordIsHead, rec_valid_q |-> rec_q == shadow_q[head_q])
  `BZT_ASSERT(RecordAllocated, rec_valid_q |-> slot_q[head_q].state != SLOT_FREE)
  `BZT_ASSERT(StatusCoversRecord, rec_valid_q |-> slot_q[head_q].status >= rec_q.status)
  `BZT_ASSERT(ReadForHead, (read_wait_q || read_data_q) |-> !rec_valid_q && (read_slot_q == head_q))

  // Responses complete only slots that wait for them
  `BZT_ASSERT(CompleteOnlyIssued, beat3_written |-> slot_q[beat3_slot].state == SLOT_ISSUED)
  `BZT_ASSERT(UpdateOnlyIssued, update_done |-> in_state == SLOT_ISSUED)
  `BZT_ASSERT(FreeOnlyComplete, free_now |-> slot_q[drain_slot_q].state == SLOT_COMPLETE)
  `BZT_ASSERT(StartOnlyHeld, start |-> held_q != '0)

  // A drain read of a beat finds its write already made. The bank checks
  // that no queued write names the slot.
  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_read_checks
    `BZT_ASSERT(ReadNotWritten,
                bank_read[bank] && write_valid && (write_beat == beat_t'(bank)) |->
                                write_slot != bank_read_slot[bank])
  end

  // Drain beats come four in a row, in order
  `BZT_ASSERT(
      DrainBeatsInRow,
      drain_o.valid && (drain_o.beat != LastBeat) |=> drain_o.valid && (drain_o.beat == $past
      (drain_o.beat) + 1'b1))
  `BZT_ASSERT(DrainStartsAtZero, drain_o.valid && !$past(drain_o.valid) |-> drain_o.beat == '0)
  `BZT_ASSERT(DrainDataKnown, drain_o.valid && drain_o.has_data |-> !$isunknown(drain_o.data))
  `BZT_ASSERT(FreeAfterDrain, slot_free_o |-> $past(drain_o.valid) && ($past(drain_o.beat) == 2))

  // Output credits stay between zero and their start value
  `BZT_ASSERT(CreditsInRange, credits_q <= OutCreditW'(OutQueueBeats))
  `BZT_ASSERT(CreditReturnHasSpend, out_free_i |-> credits_q < OutCreditW'(OutQueueBeats))
  `BZT_ASSERT(SpendCovered, start && rec_q.last |-> credits_q >= credits_need)

  // The response port never waits once out of reset
  `BZT_ASSERT(ReadyStays, rsp_tready_o |=> rsp_tready_o)
  `BZT_ASSERT(TenantCutNotInResponse, tenant_cut |-> !busy_q)
  `BZT_ASSERT(OneResponseEvent, $onehot0({lookup_done, update_done, rsp_err_d.valid}))

  `BZT_ASSERT_KNOWN(RspValidKnown, rsp_tvalid_i)
  `BZT_ASSERT_KNOWN(AllocValidKnown, alloc_i.valid)
  `BZT_ASSERT_KNOWN(OutFreeKnown, out_free_i)
  `BZT_ASSERT(RspFieldsKnown, rsp_tvalid_i |-> !$isunknown({rsp_tid_i, rsp_tlast_i, rsp_tuser_i}))
  `BZT_ASSERT(AllocKnown, alloc_i.valid |-> !$isunknown(alloc_i))
  `BZT_ASSERT_KNOWN(OutputsKnown, {rsp_tready_o, slot_free_o, rsp_err_o.valid, row_err_o.valid,
                                   drain_o.valid})

  `BZT_COVER(Bypassed, bypass)
  `BZT_COVER(ReadWaited, read_wait_q && !read_go)
  `BZT_COVER(BackToBack, start && drain_valid_q)
  `BZT_COVER(TenantCutDrop, tenant_cut && drop_q)
  `BZT_COVER(CreditWait, rec_valid_q && rec_q.last && !credits_ok)

  `BZT_ASSERT_INIT(SlotsPowerOfTwo,
                   NumSlots >= 4 && NumSlots <= MaxSlots && (NumSlots & (NumSlots - 1)) == 0)
`endif

endmodule

// Pooling slot allocation and request issue

module bzt_pool_issue
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter  bit          Training   = 1'b1,
    parameter  int unsigned NumSlots   = MaxSlots,
    parameter  int unsigned NumTenants = MaxTenants,
    parameter  int unsigned ReqCredits = DefaultReqCredits,
    parameter  int unsigned PayCredits = DefaultPayCredits,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Framed entries from cmd
    input  logic      cmd_valid_i,
    input  pool_cmd_t cmd_i,
    output logic      cmd_ready_o,

    // Csr
    input  tenant_t      tenant_i,
    input  logic         tenant_hold_i,
    output pool_status_t status_o,
    output logic         ctr_row_o,
    output logic         ctr_update_o,
    output logic         ctr_stall_o,
    output pool_err_evt_t credit_err_o,

    // Rob
    output pool_alloc_t alloc_o,
    input  logic        slot_free_i,

    // Gradient buffer and scale
    input  logic          grad_present_i,
    output pool_grad_rd_t grad_rd_o,
    output logic          grad_release_o,
    output pool_scale_t   scale_o,
    input  pool_beat_t    scale_beat_i,

    // Row requests
    output logic                     req_valid_o,
    input  logic                     req_ready_i,
    output tenant_t                  req_tenant_o,
    output table_t                   req_table_o,
    output row_t                     req_row_o,
    output tag_t                     req_tag_o,
    output logic                     req_opcode_o,
    input  logic    [NumTenants-1:0] req_credit_i,

    // Row payloads
    output logic                     pay_tvalid_o,
    input  logic                     pay_tready_i,
    output data_t                    pay_tdata_o,
    output tenant_t                  pay_tid_o,
    output logic                     pay_tlast_o,
    input  logic    [NumTenants-1:0] pay_credit_i,

    // Response credits
    output logic [NumTenants-1:0] rsp_credit_o
);

  `include "bzt_assert.svh"

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned ReserveW = $clog2(PayQueueBeats + 1);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(BeatsPerRow - 1);

  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [CreditCountW-1:0] credit_t;

  // ---------------------------------------------------------------------------
  // Credit inputs and the engine's tenant
  // ---------------------------------------------------------------------------

  logic [NumTenants-1:0] req_credit_q;
  logic [NumTenants-1:0] pay_credit_q;
  logic [TenantIdxW-1:0] tenant_idx;
  logic [NumTenants-1:0] tenant_onehot;
  logic                  req_return;
  logic                  pay_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q <= '0;
      pay_credit_q <= '0;
    end else begin
      req_credit_q <= req_credit_i;
      pay_credit_q <= Training ? pay_credit_i : '0;
    end
  end

  assign tenant_idx = TenantIdxW'(tenant_i);

  always_comb begin
    tenant_onehot = '0;
    tenant_onehot[tenant_idx] = 1'b1;
  end

  assign req_return = req_credit_q[tenant_idx];
  assign pay_return = pay_credit_q[tenant_idx];

  // ---------------------------------------------------------------------------
  // Entry take decision
  // ---------------------------------------------------------------------------

  logic [SlotCountW-1:0] slots_d, slots_q;
  credit_t req_credits_d, req_credits_q;
  credit_t pay_credits_d, pay_credits_q;
  logic [ReserveW-1:0] reserved_d, reserved_q;
  slot_idx_t tail_q;

  logic      req_room;
  logic      is_request;
  logic      is_update;
  logic      is_backward;
  logic      slot_ok;
  logic      grad_ok;
  logic      req_ok;
  logic      pay_ok;
  logic      read_ok;
  logic      read_pending;
  logic      take;
  logic      take_request;
  logic      take_update;
  logic      take_close;

  assign is_request = (cmd_i.kind != KIND_NONE);
  assign is_update = Training && (cmd_i.kind == KIND_UPDATE);
  assign is_backward = Training && (cmd_i.direction == DIR_BACKWARD);

  assign slot_ok = (slots_q != SlotCountW'(NumSlots));
  assign grad_ok = !is_backward || grad_present_i;
  assign req_ok = !is_request || ((req_credits_q != '0) && req_room);
  assign pay_ok = !is_update || ((pay_credits_q != '0) &&
                                 (reserved_q <= ReserveW'(PayQueueBeats - BeatsPerRow)));
  assign read_ok = !is_update || !read_pending;

  // Ready does not depend on the entry's fields while no entry is offered
  assign cmd_ready_o = slot_ok && !tenant_hold_i &&
                       (!cmd_valid_i || (grad_ok && req_ok && pay_ok && read_ok));
  assign take = cmd_valid_i && cmd_ready_o;
  assign take_request = take && is_request;
  assign take_update = take && is_update;
  assign take_close = take && is_backward && cmd_i.last;

  // Count the waits of the specification's stall list, not the pacing ones
  logic stall_d;

  assign stall_d = cmd_valid_i && !take &&
                   (!slot_ok || (is_backward && !grad_present_i) ||
                    (is_request && ((req_credits_q == '0) || !req_room)) ||
                    (is_update && ((pay_credits_q == '0) ||
                                   (reserved_q > ReserveW'(PayQueueBeats - BeatsPerRow)))));

  // ---------------------------------------------------------------------------
  // Slot ring and credit counts
  // ---------------------------------------------------------------------------

  logic pay_leave_q;
  logic idle_d, idle_q;

  // Form each count for both outcomes of the take from the registers, so
  // that the take decision only selects
  logic [SlotCountW-1:0] slots_kept;
  logic [SlotCountW-1:0] slots_taken;
  credit_t req_kept;
  credit_t pay_kept;
  logic [ReserveW-1:0] reserved_kept;
  logic req_add;
  logic pay_add;

  // A return counts only below the start value. At the start value no
  // credit is out, so the return is a surplus, also in a cycle with a take.
  assign req_add = req_return && (req_credits_q != credit_t'(ReqCredits));
  assign pay_add = pay_return && (pay_credits_q != credit_t'(PayCredits));

  always_comb begin
    slots_kept  = slots_q - SlotCountW'(slot_free_i);
    slots_taken = slots_q + SlotCountW'(!slot_free_i);
    slots_d     = take ? slots_taken : slots_kept;

    req_kept    = req_credits_q;
    if (req_add) begin
      req_kept = req_credits_q + 1'b1;
    end
    req_credits_d = take_request ? (req_credits_q - credit_t'(!req_add)) : req_kept;

    pay_kept = pay_credits_q;
    if (pay_add) begin
      pay_kept = pay_credits_q + 1'b1;
    end
    pay_credits_d = take_update ? (pay_credits_q - credit_t'(!pay_add)) : pay_kept;

    reserved_kept = reserved_q - ReserveW'(pay_leave_q);
    reserved_d    = take_update ? (reserved_kept + ReserveW'(BeatsPerRow)) : reserved_kept;
  end

  // Idle in the next cycle, formed from the registers so that the take
  // decision meets only the last gate. No slot is left only without a take.
  logic slots_clear;
  logic req_full;
  logic pay_full;

  assign slots_clear = (slots_q == '0) || ((slots_q == SlotCountW'(1)) && slot_free_i);
  assign req_full = (req_credits_q == credit_t'(ReqCredits)) ||
                    ((req_credits_q == credit_t'(ReqCredits - 1)) && req_return);
  assign pay_full = !Training || (pay_credits_q == credit_t'(PayCredits)) ||
                    ((pay_credits_q == credit_t'(PayCredits - 1)) && pay_return);
  assign idle_d = !take && slots_clear && req_full && pay_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q       <= '0;
      tail_q        <= '0;
      req_credits_q <= credit_t'(ReqCredits);
      pay_credits_q <= Training ? credit_t'(PayCredits) : '0;
      reserved_q    <= '0;
      idle_q        <= 1'b1;
      ctr_stall_o   <= 1'b0;
    end else begin
      slots_q <= slots_d;
      tail_q <= tail_q + SlotIdxW'(take);
      req_credits_q <= req_credits_d;
      if (Training) begin
        pay_credits_q <= pay_credits_d;
        reserved_q    <= reserved_d;
      end
      idle_q      <= idle_d;
      ctr_stall_o <= stall_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit surplus
  // ---------------------------------------------------------------------------

  // A return that finds its count at the start value returns a credit that
  // was never spent. It is not counted, and one error event goes to csr from
  // a register.
  logic req_surplus;
  logic pay_surplus;
  logic surplus_q;

  assign req_surplus = req_return && (req_credits_q == credit_t'(ReqCredits));
  assign pay_surplus = Training && pay_return && (pay_credits_q == credit_t'(PayCredits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      surplus_q <= 1'b0;
    end else begin
      surplus_q <= req_surplus || pay_surplus;
    end
  end

  always_comb begin
    credit_err_o       = '0;
    credit_err_o.valid = surplus_q;
    credit_err_o.code  = POOL_ERR_CREDIT_SURPLUS;
  end

  always_comb begin
    status_o             = '0;
    status_o.idle        = idle_q;
    status_o.slots       = slots_q;
    status_o.req_credits = req_credits_q;
    status_o.pay_credits = pay_credits_q;
  end

  // ---------------------------------------------------------------------------
  // Slot record to rob
  // ---------------------------------------------------------------------------

  logic      alloc_valid_q;
  slot_idx_t alloc_slot_q;
  pool_cmd_t alloc_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      alloc_slot_q  <= tail_q;
      alloc_entry_q <= cmd_i;
    end
  end

  always_comb begin
    alloc_o       = '0;
    alloc_o.valid = alloc_valid_q;
    alloc_o.slot  = slot_id_t'(alloc_slot_q);
    alloc_o.entry = alloc_entry_q;
  end

  // ---------------------------------------------------------------------------
  // Request output register
  // ---------------------------------------------------------------------------

  req_t req_in;
  req_t req_out;
  logic req_presented_d;
  logic req_accept;
  logic [NumTenants-1:0] rsp_credit_q;
  logic ctr_row_q;
  logic ctr_update_q;

  always_comb begin
    req_in          = '0;
    req_in.tenant   = tenant_i;
    req_in.table_id = cmd_i.table_id;
    req_in.row      = cmd_i.row;
    req_in.tag      = tag_t'(tail_q);
    req_in.opcode   = is_update ? OP_UPDATE : OP_LOOKUP;
  end

  bzt_reg_slice #(
      .Width($bits(req_t))
  ) u_req_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_request),
      .in_ready_o (req_room),
      .in_data_i  (req_in),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (req_out)
  );

  assign req_tenant_o = req_out.tenant;
  assign req_table_o  = req_out.table_id;
  assign req_row_o    = req_out.row;
  assign req_tag_o    = req_out.tag;
  assign req_opcode_o = (req_out.opcode == OP_UPDATE);

  // A request enters the slice's output entry from the skid entry, which is
  // full exactly when the room flag is low, or straight from the input. The
  // response credit is granted in its first presented cycle.
  assign req_presented_d = (!req_valid_o || req_ready_i) && (!req_room || take_request);
  assign req_accept = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
      ctr_row_q    <= 1'b0;
      ctr_update_q <= 1'b0;
    end else begin
      rsp_credit_q <= req_presented_d ? tenant_onehot : '0;
      ctr_row_q    <= req_accept && (req_out.opcode == OP_LOOKUP);
      ctr_update_q <= req_accept && (req_out.opcode == OP_UPDATE);
    end
  end

  assign rsp_credit_o = rsp_credit_q;
  assign ctr_row_o    = ctr_row_q;
  assign ctr_update_o = ctr_update_q;

  // ---------------------------------------------------------------------------
  // Gradient reads and row release
  // ---------------------------------------------------------------------------

  logic                read_valid_q;
  logic    [BeatW-1:0] read_beat_q;
  fp32_t               read_weight_q;
  format_e             read_format_q;
  logic                read_release_q;
  logic                read_close;
  logic                none_close;
  logic                release_d;
  logic                release_q;
  logic                owed_d;
  logic                owed_q;

  // An update may start its reads in the cycle of the previous update's
  // last read
  assign read_pending = read_valid_q && (read_beat_q != LastBeat);

  // Close a backward bag after the last read of its last update, or at once
  // when its last entry is empty or refused
  assign read_close = read_valid_q && (read_beat_q == LastBeat) && read_release_q;
  assign none_close = take_close && !is_update;

  // Send one release for every bag. When both closes fall in one cycle, one
  // release is owed to the next cycle. Two closes cannot meet again before
  // it has left, because the next read close belongs to an update taken in
  // a cycle in which neither close falls.
  assign release_d = read_close || none_close || owed_q;
  assign owed_d = (read_close && none_close) || (owed_q && (read_close || none_close));

  if (Training) begin : g_reads
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q   <= 1'b0;
        read_beat_q    <= '0;
        read_release_q <= 1'b0;
        release_q      <= 1'b0;
        owed_q         <= 1'b0;
      end else begin
        if (take_update) begin
          read_valid_q   <= 1'b1;
          read_beat_q    <= '0;
          read_release_q <= cmd_i.last;
        end else if (read_valid_q) begin
          read_valid_q <= read_pending;
          read_beat_q  <= read_beat_q + 1'b1;
        end

        release_q <= release_d;
        owed_q    <= owed_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_update) begin
        read_weight_q <= cmd_i.weight;
        read_format_q <= cmd_i.format;
      end
    end
  end else begin : g_no_reads
    assign read_valid_q   = 1'b0;
    assign read_beat_q    = '0;
    assign read_weight_q  = '0;
    assign read_format_q  = FMT_FP32;
    assign read_release_q = 1'b0;
    assign release_q      = 1'b0;
    assign owed_q         = 1'b0;
  end

  always_comb begin
    grad_rd_o       = '0;
    grad_rd_o.valid = read_valid_q;
    grad_rd_o.beat  = read_beat_q;

    scale_o         = '0;
    scale_o.valid   = read_valid_q;
    scale_o.beat    = read_beat_q;
    scale_o.weight  = read_weight_q;
    scale_o.format  = read_format_q;
  end

  assign grad_release_o = release_q;

  // ---------------------------------------------------------------------------
  // Payload queue
  // ---------------------------------------------------------------------------

  // The queue is a flop FIFO in front of the port's two-entry slice, so the
  // port is driven from registers and the slice counts toward the places.
  localparam int unsigned FifoDepth = PayQueueBeats - 2;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned StartCountW = $clog2(PayQueueBeats / BeatsPerRow + 1);

  typedef struct packed {
    tenant_t tid;
    logic    last;
    data_t   data;
  } pay_slice_t;

  if (Training) begin : g_payload
    logic       [  FifoDepth-1:0][BeatW-1:0] fifo_beat_q;
    data_t      [  FifoDepth-1:0]            fifo_data_q;
    logic       [  FifoDepth-1:0]            fifo_wr_q;
    logic       [  FifoDepth-1:0]            fifo_rd_q;
    logic       [      BeatW-1:0]            head_beat;
    data_t                                   head_data;
    logic       [ FifoCountW-1:0]            fifo_count_q;
    logic       [StartCountW-1:0]            starts_q;
    logic       [StartCountW-1:0]            starts_now;
    logic                                    fifo_push;
    logic                                    fifo_pop;
    logic                                    head_first;
    logic                                    head_ok;
    logic                                    slice_room;
    pay_slice_t                              slice_in;
    pay_slice_t                              slice_out;

    // Updates accepted on the request port whose payload has not started,
    // counting the acceptance registered in the cycle before
    assign starts_now = starts_q + StartCountW'(ctr_update_q);
    // Select the head with the one-hot read pointer
    always_comb begin
      head_beat = '0;
      head_data = '0;
      for (int entry = 0; entry < FifoDepth; entry++) begin
        head_beat = head_beat | (fifo_beat_q[entry] & {BeatW{fifo_rd_q[entry]}});
        head_data = head_data | (fifo_data_q[entry] & {DataW{fifo_rd_q[entry]}});
      end
    end

    assign head_first = (head_beat == '0);
    assign head_ok    = (fifo_count_q != '0) && (!head_first || (starts_now != '0));
    assign fifo_push  = scale_beat_i.valid;
    assign fifo_pop   = head_ok && slice_room;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fifo_wr_q    <= FifoDepth'(1);
        fifo_rd_q    <= FifoDepth'(1);
        fifo_count_q <= '0;
        starts_q     <= '0;
        pay_leave_q  <= 1'b0;
      end else begin
        if (fifo_push) begin
          fifo_wr_q <= {fifo_wr_q[FifoDepth-2:0], fifo_wr_q[FifoDepth-1]};
        end
        if (fifo_pop) begin
          fifo_rd_q <= {fifo_rd_q[FifoDepth-2:0], fifo_rd_q[FifoDepth-1]};
        end
        fifo_count_q <= fifo_count_q + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
        starts_q     <= starts_now - StartCountW'(fifo_pop && head_first);
        pay_leave_q  <= pay_tvalid_o && pay_tready_i;
      end
    end

    for (genvar entry = 0; entry < FifoDepth; entry++) begin : g_fifo
      always_ff @(posedge clk_i) begin
        if (fifo_push && fifo_wr_q[entry]) begin
          fifo_beat_q[entry] <= scale_beat_i.beat;
          fifo_data_q[entry] <= scale_beat_i.data;
        end
      end
    end

    always_comb begin
      slice_in      = '0;
      slice_in.tid  = tenant_i;
      slice_in.last = (head_beat == LastBeat);
      slice_in.data = head_data;
    end

    bzt_reg_slice #(
        .Width($bits(pay_slice_t))
    ) u_pay_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (head_ok),
        .in_ready_o (slice_room),
        .in_data_i  (slice_in),
        .out_valid_o(pay_tvalid_o),
        .out_ready_i(pay_tready_i),
        .out_data_o (slice_out)
    );

    assign pay_tdata_o = slice_out.data;
    assign pay_tid_o   = slice_out.tid;
    assign pay_tlast_o = slice_out.last;

    // Queue assertions
    logic [BeatW-1:0] push_beat_q;
    logic [BeatW-1:0] pop_beat_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_beat_q <= '0;
        pop_beat_q  <= '0;
      end else begin
        if (fifo_push) push_beat_q <= push_beat_q + 1'b1;
        if (fifo_pop) pop_beat_q <= pop_beat_q + 1'b1;
      end
    end

    `BZT_ASSERT(FifoNoOverflow, fifo_push |-> (fifo_count_q != FifoCountW'(FifoDepth)) || fifo_pop)
    `BZT_ASSERT(FifoNoUnderflow, fifo_pop |-> (fifo_count_q != '0))
    `BZT_ASSERT(ScaledBeatsInOrder, fifo_push |-> (scale_beat_i.beat == push_beat_q))
    `BZT_ASSERT(PayloadBeatsInOrder, fifo_pop |-> (head_beat == pop_beat_q))
    `BZT_ASSERT_ONEHOT0(FifoWriteOneHot, fifo_wr_q)
    `BZT_ASSERT_ONEHOT0(FifoReadOneHot, fifo_rd_q)
    `BZT_ASSERT(FifoPointersSet, (fifo_wr_q != '0) && (fifo_rd_q != '0))
    `BZT_ASSERT(ScaledBeatReserved, fifo_push |-> (reserved_q != '0))
    `BZT_ASSERT(HeldWithinReserve,
                32'(fifo_count_q) + 32'(pay_tvalid_o) + 32'(!slice_room) <= 32'(reserved_q))
    `BZT_ASSERT(StartsNoOverflow, ctr_update_q |-> (starts_q != '1))
    `BZT_ASSERT_KNOWN(PayValidKnown, pay_tvalid_o)
  end else begin : g_no_payload
    logic unused_payload;

    assign pay_tvalid_o = 1'b0;
    assign pay_tdata_o = '0;
    assign pay_tid_o = '0;
    assign pay_tlast_o = 1'b0;
    assign pay_leave_q = 1'b0;
    assign unused_payload = ^{pay_tready_i, pay_credit_i, grad_present_i, scale_beat_i,
                              is_backward, release_d, owed_d, read_weight_q};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Backward bags closed and not yet released, each held in exactly one of
  // the release stages
  logic [3:0] unreleased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q <= '0;
    end else begin
      unreleased_q <= unreleased_q + 4'(take_close) - 4'(release_q);
    end
  end

  `BZT_ASSERT(
      OneReleasePerBag,
      32'(unreleased_q) == 32'(release_q) + 32'(owed_q) + 32'(read_valid_q && read_release_q))

  `BZT_ASSERT(SlotsBounded, slots_q <= SlotCountW'(NumSlots))
  `BZT_ASSERT(SlotFreedWhileHeld, slot_free_i |-> (slots_q != '0) || take)
  `BZT_ASSERT(ReqCreditsBounded, req_credits_q <= credit_t'(ReqCredits))
  `BZT_ASSERT(PayCreditsBounded, pay_credits_q <= credit_t'(Training ? PayCredits : 0))
  `BZT_ASSERT(ReqSurplusLogged, req_surplus |=> credit_err_o.valid)
  `BZT_ASSERT(PaySurplusLogged, pay_surplus |=> credit_err_o.valid)
  `BZT_ASSERT(SurplusOnlyLogged, credit_err_o.valid |-> $past(req_surplus || pay_surplus))
  `BZT_ASSERT(ReqSurplusHeld,
              req_surplus |=> req_credits_q == credit_t'(ReqCredits) - credit_t'($past(take_request)))
  `BZT_ASSERT(PaySurplusHeld,
              pay_surplus |=> pay_credits_q == credit_t'(PayCredits) - credit_t'($past(take_update)))
  `BZT_ASSERT(
      IdleMatchesCounts,
      idle_q == ((slots_q == '0) && (req_credits_q == credit_t'(ReqCredits)) && (!Training || (pay_credits_q == credit_t'(PayCredits)))))
  `BZT_ASSERT(ReserveBounded, reserved_q <= ReserveW'(PayQueueBeats))
  `BZT_ASSERT(NoTakeWhenHeld, tenant_hold_i |-> !take)
  `BZT_ASSERT(CmdHeldUntilTaken, (cmd_valid_i && !cmd_ready_o) |=> cmd_valid_i && $stable(cmd_i))
  `BZT_ASSERT(NoUpdateInInference, cmd_valid_i |-> Training || (cmd_i.kind != KIND_UPDATE))
  `BZT_ASSERT(NoBackwardInInference, cmd_valid_i |-> Training || (cmd_i.direction == DIR_FORWARD))
  `BZT_ASSERT(UpdateInBackwardBag, take_update |-> is_backward)
  `BZT_ASSERT(ReadRun, read_pending |=> read_valid_q && (read_beat_q == $past(read_beat_q) + 1'b1))
  `BZT_ASSERT(OwedReleaseLeaves, owed_q |-> !(read_close && none_close))
  `BZT_ASSERT(AllocFollowsTake, take |=> alloc_o.valid && (alloc_o.slot == slot_id_t'($past(tail_q)
                                )))
  `BZT_ASSERT(RspCreditTenantOnly, (rsp_credit_o & ~tenant_onehot) == '0)
  `BZT_ASSERT(RequestFieldsKnown, take_request |-> !$isunknown(req_in))
  `BZT_ASSERT_ONEHOT0(RspCreditOneHot, rsp_credit_o)
  `BZT_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i)
  `BZT_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `BZT_ASSERT_KNOWN(AllocValidKnown, alloc_o.valid)
  `BZT_ASSERT_KNOWN(ReadValidKnown, grad_rd_o.valid)
  `BZT_ASSERT_KNOWN(ReleaseKnown, grad_release_o)
  `BZT_ASSERT(CmdKnown, cmd_valid_i |-> !$isunknown(cmd_i))
  `BZT_ASSERT_INIT(SlotsPowerOfTwo,
                   (NumSlots >= 4) && (NumSlots <= MaxSlots) && ((NumSlots & (NumSlots - 1)) == 0))
  `BZT_ASSERT_INIT(CreditLimits,
                   (ReqCredits <= 255) && (PayCredits <= 15) && (NumTenants <= MaxTenants))

  `BZT_COVER(RingFull, cmd_valid_i && !slot_ok)
  `BZT_COVER(UpdateBackToBack, take_update && read_valid_q && (read_beat_q == LastBeat))
  `BZT_COVER(CloseDuringReads, take_close && !is_update && read_pending)
  `BZT_COVER(ReleasesBackToBack, release_q && release_d)
  `BZT_COVER(ReleaseOwed, owed_q)
  `BZT_COVER(ReqCreditSurplus, req_surplus)
  `BZT_COVER(PayCreditSurplus, pay_surplus)
  `BZT_COVER(BothCreditsSurplus, req_surplus && pay_surplus)
  `BZT_COVER(ReqSurplusWithTake, req_surplus && take_request)
  `BZT_COVER(PaySurplusWithTake, pay_surplus && take_update)
`endif

endmodule

// Data array egress stream and update path

module bzt_dataarr_egress
  import bzt_pkg::*;
#(
    parameter bit Training = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input slot_t slot_i,

    // Stream granted now
    input  logic    start_i,
    input  logic    update_i,
    input  logic    forward_i,
    input  rid_t    rid_i,
    input  tenant_t tenant_i,
    input  logic    epoch_i,
    input  key_t    key_i,
    input  format_e format_i,
    output logic    place_o,
    output logic    slip_o,
    output logic    slip_hold_o,

    // Decoded egress read
    input logic  eg_rd_valid_i,
    input beat_t eg_rd_beat_i,
    input data_t eg_dec_data_i,
    input logic  eg_dec_uncorr_i,

    // Egress and gradacc
    output rsp_beat_t rsp_beat_o,
    output pay_rd_t   pay_rd_o,
    input  data_t     pay_data_i,
    output acc_in_t   acc_o,
    input  acc_out_t  acc_i,

    // Update write data for the bank
    output logic  [BankDataW-1:0] upd_wdata_o,
    output logic                  upd_wr_en_o,
    output logic                  commit_valid_o,
    output beat_t                 commit_beat_o,

    // Completions and errors
    output rsp_done_t lookup_done_o,
    output effect_t   lookup_effect_o,
    output rsp_done_t upd_done_o,
    output effect_t   upd_effect_o,
    output err_evt_t  err_o
);

  `include "bzt_assert.svh"

  localparam beat_t LastBeat = BeatW'(BeatsPerRow - 1);

  typedef logic [BankDataW-1:0] bank_data_t;

  typedef struct packed {
    logic    update;
    logic    forward;
    rid_t    rid;
    tenant_t tenant;
    logic    epoch;
    key_t    key;
    format_e format;
  } eg_rec_t;

  // Update waiting for its results and write
  typedef struct packed {
    rid_t    rid;
    tenant_t tenant;
    logic    epoch;
  } upd_rec_t;

  // Keep each decoded egress beat one more cycle for a slipped stream
  logic  skid_valid_q;
  beat_t skid_beat_q;
  logic  skid_uncorr_q;
  data_t skid_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q  <= 1'b0;
      skid_beat_q   <= '0;
      skid_uncorr_q <= 1'b0;
    end else begin
      skid_valid_q  <= eg_rd_valid_i;
      skid_beat_q   <= eg_rd_beat_i;
      skid_uncorr_q <= eg_dec_uncorr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    skid_data_q <= eg_dec_data_i;
  end

  // An egress access must not start in S+1 of an update slot, because
  // ingress then writes the payload into egress's beat banks in S+1 to S+4.
  // The stream is decided in S, so it slips by one cycle.
  logic          pend_valid_q;
  logic    [1:0] pend_age_q;
  eg_rec_t       pend_q;
  logic          pend_decide;
  logic          slip;
  logic          slip_hold;

  assign pend_decide = pend_valid_q && (pend_age_q == 2'd1);
  assign slip = Training && slot_i.valid && slot_i.req_valid && (slot_i.issue.opcode == OP_UPDATE);
  assign slip_hold = pend_decide && slip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_age_q   <= '0;
    end else if (start_i) begin
      pend_valid_q <= 1'b1;
      pend_age_q   <= '0;
    end else if (pend_valid_q) begin
      pend_valid_q <= (pend_age_q == '0) || slip_hold;
      pend_age_q   <= pend_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      pend_q <= '{
          update: Training && update_i,
          forward: forward_i,
          rid: rid_i,
          tenant: tenant_i,
          epoch: epoch_i,
          key: key_i,
          format: format_i
      };
    end
  end

  // Place the update's write once the slip is known
  assign place_o     = pend_decide && pend_q.update;
  assign slip_o      = slip;
  assign slip_hold_o = slip_hold;

  // Emit one beat a cycle. The beat's outputs are registered in this cycle
  // and seen by egress in the next.
  logic    emit_start;
  logic    emit_start_slip;
  logic    emit_valid_q;
  beat_t   emit_beat_q;
  logic    emit_slip_q;
  eg_rec_t emit_rec_q;
  logic    cur_valid;
  beat_t   cur_beat;
  logic    cur_slip;
  eg_rec_t cur_rec;
  logic    cur_last;
  logic    cur_src_valid;
  beat_t   cur_src_beat;
  logic    cur_src_uncorr;
  data_t   cur_src_data;
  logic    cur_poison;
  logic    eg_poison_q;

  assign emit_start = pend_valid_q && ((pend_decide && !slip) || (pend_age_q == 2'd2));
  assign emit_start_slip = (pend_age_q == 2'd2);
  assign cur_valid = emit_start || emit_valid_q;
  assign cur_beat = emit_start ? '0 : emit_beat_q;
  assign cur_slip = emit_start ? emit_start_slip : emit_slip_q;
  assign cur_rec = emit_start ? pend_q : emit_rec_q;
  assign cur_last = cur_valid && (cur_beat == LastBeat);
  assign cur_src_valid = cur_slip ? skid_valid_q : eg_rd_valid_i;
  assign cur_src_beat = cur_slip ? skid_beat_q : eg_rd_beat_i;
  assign cur_src_uncorr = cur_slip ? skid_uncorr_q : eg_dec_uncorr_i;
  assign cur_src_data = cur_slip ? skid_data_q : eg_dec_data_i;
  assign cur_poison = ((cur_beat != '0) && eg_poison_q) || (!cur_rec.forward && cur_src_uncorr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
      emit_beat_q  <= '0;
      emit_slip_q  <= 1'b0;
      eg_poison_q  <= 1'b0;
    end else begin
      emit_valid_q <= cur_valid && !cur_last;
      emit_beat_q  <= cur_beat + 1'b1;
      emit_slip_q  <= cur_slip;
      eg_poison_q  <= cur_poison;
    end
  end

  always_ff @(posedge clk_i) begin
    emit_rec_q <= cur_rec;
  end

  // Register the response beat or the payload read
  logic    rsp_valid_q;
  rid_t    rsp_rid_q;
  beat_t   rsp_beat_q;
  logic    rsp_poison_q;
  data_t   rsp_data_q;
  pay_rd_t pay_rd_q;
  format_e pay_format_q;
  logic    pay_forward_q;
  logic    pay_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      rsp_rid_q     <= '0;
      rsp_beat_q    <= '0;
      rsp_poison_q  <= 1'b0;
    end else begin
      rsp_valid_q   <= cur_valid && !cur_rec.update;
      rsp_rid_q     <= cur_rec.rid;
      rsp_beat_q    <= cur_beat;
      rsp_poison_q  <= cur_poison;
    end
  end

  // Read payloads only where updates exist
  if (Training) begin : g_pay_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pay_rd_q      <= '0;
        pay_format_q  <= FMT_FP32;
        pay_forward_q <= 1'b0;
        pay_poison_q  <= 1'b0;
      end else begin
        pay_rd_q      <= '{valid: cur_valid && cur_rec.update, rid: cur_rec.rid, beat: cur_beat};
        pay_format_q  <= cur_rec.format;
        pay_forward_q <= cur_rec.forward;
        pay_poison_q  <= cur_poison;
      end
    end
  end else begin : g_no_pay_read
    assign pay_rd_q      = '0;
    assign pay_format_q  = FMT_FP32;
    assign pay_forward_q = 1'b0;
    assign pay_poison_q  = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q <= cur_src_data;
  end

  assign rsp_beat_o = '{
          valid: rsp_valid_q,
          rid: rsp_rid_q,
          beat: rsp_beat_q,
          data: rsp_data_q,
          poison: rsp_poison_q
      };

  logic     upd_push;
  logic     lookup_last;
  upd_rec_t upd_head;
  logic     upd_pop;
  logic     upd_empty;
  logic     res_last;
  logic     res_poison_q;
  logic     res_poison;
  logic     commit_valid_q;
  beat_t    commit_beat_q;
  logic     commit_poison_q;
  upd_rec_t commit_rec_q;
  logic     commit_done;
  acc_in_t  acc_q;
  logic     res_fire;

  if (Training) begin : g_update
    // Pair the row beat with its payload beat, which arrives a cycle later
    logic    acc_row_valid_q;
    beat_t   acc_row_beat_q;
    rid_t    acc_row_rid_q;
    format_e acc_row_format_q;
    logic    acc_row_forward_q;
    logic    acc_row_poison_q;
    data_t   acc_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_row_valid_q   <= 1'b0;
        acc_row_beat_q    <= '0;
        acc_row_rid_q     <= '0;
        acc_row_format_q  <= FMT_FP32;
        acc_row_forward_q <= 1'b0;
        acc_row_poison_q  <= 1'b0;
        acc_q             <= '0;
      end else begin
        acc_row_valid_q <= pay_rd_q.valid;
        acc_row_beat_q <= pay_rd_q.beat;
        acc_row_rid_q <= pay_rd_q.rid;
        acc_row_format_q <= pay_format_q;
        acc_row_forward_q <= pay_forward_q;
        acc_row_poison_q <= pay_poison_q;
        acc_q <= '{
            valid: acc_row_valid_q,
            src: ACC_SRC_DATAARR,
            format: acc_row_format_q,
            forward: acc_row_forward_q,
            beat: acc_row_beat_q,
            row: acc_row_forward_q ? '0 : acc_row_q,
            grad: acc_row_valid_q ? pay_data_i : '0,
            poison: acc_row_poison_q,
            mshr_id: '0,
            rid: acc_row_rid_q
        };
      end
    end

    always_ff @(posedge clk_i) begin
      acc_row_q <= rsp_data_q;
    end

    // Encode each result beat, and write the row only after all four
    // results are back, so that poison on any beat stops the whole write
    bank_data_t [BeatsPerRow-1:0] upd_code_q;
    bank_data_t                   res_code;

    for (genvar word = 0; word < WordsPerBeat; word++) begin : g_enc
      bzt_secded_enc u_enc (
          .data_i(acc_i.data[word*WordW+:WordW]),
          .code_o(res_code[word*CodeW+:CodeW])
      );
    end

    always_ff @(posedge clk_i) begin
      if (res_fire) begin
        upd_code_q[acc_i.beat] <= res_code;
      end
    end

    assign upd_wdata_o = upd_code_q[commit_beat_q];
  end else begin : g_no_update
    // Tie off the update path of the inference build
    logic unused_update;

    assign unused_update = ^{pay_data_i, acc_i, pay_format_q, pay_forward_q, pay_poison_q};
    assign acc_q         = '0;
    assign upd_wdata_o   = '0;
  end

  assign acc_o    = acc_q;
  assign pay_rd_o = Training ? pay_rd_q : '0;

  // Hold each update's completion fields until its results return
  assign upd_push = Training && cur_last && cur_rec.update;

  bzt_dataarr_fifo #(
      .Depth(2),
      .Width($bits(upd_rec_t))
  ) u_upd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (upd_push),
      .data_i ({cur_rec.rid, cur_rec.tenant, cur_rec.epoch}),
      .pop_i  (upd_pop),
      .data_o (upd_head),
      .empty_o(upd_empty)
  );

  assign res_fire   = Training && acc_i.valid && (acc_i.src == ACC_SRC_DATAARR);
  assign res_last   = res_fire && (acc_i.beat == LastBeat);
  assign res_poison = ((acc_i.beat != '0) && res_poison_q) || acc_i.poison;
  assign upd_pop    = res_last;

  // Write the four beats in the four cycles after the last result
  assign commit_done = commit_valid_q && (commit_beat_q == LastBeat);
  assign upd_wr_en_o = commit_valid_q && !commit_poison_q;

  if (Training) begin : g_commit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        res_poison_q    <= 1'b0;
        commit_valid_q  <= 1'b0;
        commit_beat_q   <= '0;
        commit_poison_q <= 1'b0;
        commit_rec_q    <= '0;
      end else begin
        if (res_fire) begin
          res_poison_q <= res_poison;
        end
        if (res_last) begin
          commit_valid_q  <= 1'b1;
          commit_beat_q   <= '0;
          commit_poison_q <= res_poison;
          commit_rec_q    <= upd_head;
        end else if (commit_valid_q) begin
          commit_valid_q <= !commit_done;
          commit_beat_q  <= commit_beat_q + 1'b1;
        end
      end
    end
  end else begin : g_no_commit
    logic unused_commit;

    assign res_poison_q    = 1'b0;
    assign commit_valid_q  = 1'b0;
    assign commit_beat_q   = '0;
    assign commit_poison_q = 1'b0;
    assign commit_rec_q    = '0;
    assign unused_commit   = ^{res_poison, upd_head, commit_done};
  end


  // Report completions and the uncorrectable-word event
  assign lookup_last = cur_last && !cur_rec.update;

  assign lookup_done_o = '{
          valid: lookup_last,
          rid: cur_rec.rid,
          status: cur_poison ? ST_POISON : ST_OKAY
      };
  assign lookup_effect_o = '{
          valid: lookup_last,
          tenant: cur_rec.tenant,
          epoch: cur_rec.epoch,
          count: (RidW + 1)'(1)
      };
  assign upd_done_o = '{
          valid: commit_done,
          rid: commit_rec_q.rid,
          status: commit_poison_q ? ST_POISON : ST_OKAY
      };
  assign upd_effect_o = '{
          valid: commit_done,
          tenant: commit_rec_q.tenant,
          epoch: commit_rec_q.epoch,
          count: (RidW + 1)'(1)
      };
  assign err_o = '{
          valid: cur_last && cur_poison && !cur_rec.forward,
          code: ERR_ECC_UNCORR,
          tenant: cur_rec.tenant,
          key: cur_rec.key
      };
  assign commit_valid_o = commit_valid_q;
  assign commit_beat_o = commit_beat_q;

  // Leave the fields this unit does not use
  logic unused_slot;

  assign unused_slot = ^{slot_i.maint_valid, slot_i.issue.tenant, slot_i.issue.key,
                         slot_i.issue.tag, slot_i.issue.rid, slot_i.issue.epoch, acc_i.mshr_id};

  logic [AccLatency-1:0] acc_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sent_q <= '0;
    end else begin
      acc_sent_q <= {acc_sent_q[AccLatency-2:0], acc_q.valid};
    end
  end

  `BZT_ASSERT(EgressOneAccess, !(rsp_beat_o.valid && pay_rd_o.valid))
  `BZT_ASSERT(
      EgressBeatsInOrder,
      (rsp_beat_o.valid || pay_rd_o.valid) && (rsp_beat_o.valid ? rsp_beat_o.beat : pay_rd_o.beat) != LastBeat |=> (rsp_beat_o.valid || pay_rd_o.valid) && ((rsp_beat_o.valid ? rsp_beat_o.beat : pay_rd_o.beat) == $past
      (rsp_beat_o.valid ? rsp_beat_o.beat : pay_rd_o.beat) + 1'b1))
  `BZT_ASSERT(
      NoStreamInPayloadMove,
      (rsp_beat_o.valid || pay_rd_o.valid) && ((rsp_beat_o.valid ? rsp_beat_o.beat : pay_rd_o.beat) == '0) |-> !$past
      (Training && slot_i.valid && slot_i.req_valid && (slot_i.issue.opcode == OP_UPDATE)))
  `BZT_ASSERT(EgressSourceRead,
              cur_valid && !cur_rec.forward |-> cur_src_valid && (cur_src_beat == cur_beat))
  `BZT_ASSERT(NoStartWhilePending, start_i |-> !pend_valid_q)
  `BZT_ASSERT(ResultLatency, res_fire |-> acc_sent_q[AccLatency-1])
  `BZT_ASSERT(ResultHasRecord, res_last |-> !upd_empty)
  `BZT_ASSERT(ResultRid, res_last |-> acc_i.rid == upd_head.rid)
  `BZT_ASSERT(CommitNotOverrun, res_last |-> !commit_valid_q || commit_done)
  `BZT_ASSERT_KNOWN(RspValidKnown, rsp_beat_o.valid)
  `BZT_ASSERT_KNOWN(AccValidKnown, acc_o.valid)
  `BZT_ASSERT(RspKnown, rsp_beat_o.valid |-> !$isunknown(rsp_beat_o.rid))

endmodule

// Data array with four banks and SECDED

module bzt_dataarr
  import bzt_pkg::*;
#(
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter bit Training = 1'b1,
    parameter int unsigned QueueDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot of cycle S, for the payload move of an update
    input slot_t slot_i,

    // Operations from tagpipe in cycle S+3
    input  da_op_t       req_i,
    input  da_op_t [1:0] ret_i,
    input  da_op_t       maint_i,
    output logic         bank_room_o,

    // Egress: response beats, completions and payload reads
    output rsp_beat_t rsp_beat_o,
    output rsp_done_t done_o,
    output pay_rd_t   pay_rd_o,
    input  data_t     pay_data_i,

    // Gradacc
    output acc_in_t  acc_o,
    input  acc_out_t acc_i,

    // Mshr fill buffers
    input  logic     [NumMshrs-1:0] fill_final_i,
    output fill_rd_t                fill_rd_o,
    input  data_t                   fill_data_i,

    // Wbuf
    output wb_beat_t wb_beat_o,

    // Csr and maint
    output err_evt_t                 err_o,
    output logic     [EccCountW-1:0] corrected_o,
    output effect_t                  effect_o
);

  `include "bzt_assert.svh"

  localparam int unsigned EnqPorts = 4;
  localparam int unsigned IdxW = $clog2(QueueDepth);
  localparam int unsigned CountW = IdxW + 1;
  localparam int unsigned SetIdxW = $clog2(NumSets / NumBanks);
  localparam int unsigned RowIdxW = SetIdxW + WayW;
  localparam int unsigned EntriesPerSlot = 3;
  localparam int unsigned StreamWaitW = 2;
  localparam logic [StreamWaitW-1:0] StreamGap = StreamWaitW'(BeatsPerRow - 1);
  localparam beat_t LastBeat = BeatW'(BeatsPerRow - 1);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RowIdxW-1:0] row_idx_t;
  typedef logic [BankDataW-1:0] bank_data_t;

  // Egress stream: a lookup or an update, from grant to its last beat
  typedef struct packed {
    logic     update;
    logic     forward;
    idx_t     idx;
    row_idx_t row;
    rid_t     rid;
    tenant_t  tenant;
    logic     epoch;
    key_t     key;
    format_e  format;
  } eg_rec_t;

  // Write-back stream
  typedef struct packed {
    wb_id_t  wb_id;
    tenant_t tenant;
    key_t    key;
  } wb_rec_t;

  // Completion towards egress and maint
  typedef struct packed {
    rid_t    rid;
    status_e status;
    tenant_t tenant;
    logic    epoch;
  } done_rec_t;

  typedef struct packed {
    tenant_t tenant;
    key_t    key;
  } err_rec_t;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  da_op_t     [EnqPorts-1:0]               in_op;
  da_op_t     [NumBanks-1:0][EnqPorts-1:0] enq;
  logic       [NumBanks-1:0][  CountW-1:0] bank_free;
  logic       [NumBanks-1:0]               cand_valid;
  da_port_e   [NumBanks-1:0]               cand_port;
  da_op_t     [NumBanks-1:0]               cand_op;
  logic       [NumBanks-1:0]               cand_forward;
  idx_t       [NumBanks-1:0]               cand_idx;
  logic       [NumBanks-1:0]               grant;
  logic       [NumBanks-1:0]               fwd_valid;
  logic       [NumBanks-1:0]               upd_ins;
  logic       [NumBanks-1:0]               upd_wr;
  beat_t      [NumBanks-1:0]               upd_wr_beat;
  logic       [NumBanks-1:0]               hold_done;
  idx_t       [NumBanks-1:0]               hold_done_idx;
  logic       [NumBanks-1:0]               rd_valid;
  da_cmd_e    [NumBanks-1:0]               rd_cmd;
  beat_t      [NumBanks-1:0]               rd_beat;
  bank_data_t [NumBanks-1:0]               rdata;

  logic                                    upd_ins_slip;
  row_idx_t                                upd_ins_row;
  idx_t                                    upd_ins_idx;
  bank_data_t                              fill_wdata_q;
  bank_data_t                              upd_wdata;
  logic                                    upd_wr_en;
  logic                                    last_acc_valid_q;
  bank_t                                   last_acc_bank_q;
  idx_t                                    last_acc_idx_q;

  // Queue a slot's retirement before its request, so that a request hitting
  // the row just retired is read after the fill write
  assign in_op = {maint_i, req_i, ret_i[1], ret_i[0]};

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int port = 0; port < EnqPorts; port++) begin
        enq[bank][port]       = in_op[port];
        enq[bank][port].valid = in_op[port].valid && (in_op[port].set[BankW-1:0] == BankW'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign fwd_valid[bank] = last_acc_valid_q && (last_acc_bank_q == BankW'(bank));

    bzt_dataarr_bank #(
        .NumSets   (NumSets),
        .NumMshrs  (NumMshrs),
        .QueueDepth(QueueDepth),
        .Training  (Training)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enq_i          (enq[bank]),
        .free_o         (bank_free[bank]),
        .fill_final_i   (fill_final_i),
        .fwd_valid_i    (fwd_valid[bank]),
        .fwd_idx_i      (last_acc_idx_q),
        .cand_valid_o   (cand_valid[bank]),
        .cand_port_o    (cand_port[bank]),
        .cand_op_o      (cand_op[bank]),
        .cand_forward_o (cand_forward[bank]),
        .cand_idx_o     (cand_idx[bank]),
        .grant_i        (grant[bank]),
        .upd_ins_i      (upd_ins[bank]),
        .upd_ins_slip_i (upd_ins_slip),
        .upd_ins_row_i  (upd_ins_row),
        .upd_ins_idx_i  (upd_ins_idx),
        .fill_wdata_i   (fill_wdata_q),
        .upd_wdata_i    (upd_wdata),
        .upd_wr_en_i    (upd_wr_en),
        .upd_wr_o       (upd_wr[bank]),
        .upd_wr_beat_o  (upd_wr_beat[bank]),
        .hold_done_o    (hold_done[bank]),
        .hold_done_idx_o(hold_done_idx[bank]),
        .rd_valid_o     (rd_valid[bank]),
        .rd_cmd_o       (rd_cmd[bank]),
        .rd_beat_o      (rd_beat[bank]),
        .rdata_o        (rdata[bank])
    );
  end

  // Keep room for this slot's operations and for those of a slot seen in
  // the last three cycles whose operations have not arrived yet
  logic [1:0] slot_seen_q;
  logic       slot_pending;
  logic       bank_room_d;
  logic       bank_room_q;

  assign slot_pending = slot_i.valid || (slot_seen_q != '0);

  always_comb begin
    bank_room_d = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank_free[bank] < CountW'(EntriesPerSlot * (slot_pending ? 2 : 1))) begin
        bank_room_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_q <= '0;
      bank_room_q <= 1'b0;
    end else begin
      slot_seen_q <= {slot_seen_q[0], slot_i.valid};
      bank_room_q <= bank_room_d;
    end
  end

  assign bank_room_o = bank_room_q;

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------

  // Start at most one stream per shared port, rotating among the banks
  function automatic logic [NumBanks-1:0] pick(input logic [NumBanks-1:0] request,
                                               input bank_t start);
    logic [NumBanks-1:0] one;
    one = '0;
    for (int offset = NumBanks - 1; offset >= 0; offset--) begin
      if (request[start+BankW'(offset)]) begin
        one = '0;
        one[start+BankW'(offset)] = 1'b1;
      end
    end
    return one;
  endfunction

  function automatic bank_t bank_of(input logic [NumBanks-1:0] one);
    bank_t index;
    index = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (one[bank]) index = BankW'(bank);
    end
    return index;
  endfunction

  logic [StreamWaitW-1:0] eg_wait_d, eg_wait_q;
  logic  [StreamWaitW-1:0] wb_wait_q;
  logic  [StreamWaitW-1:0] fill_wait_q;
  bank_t                   eg_next_q;
  bank_t                   wb_next_q;
  bank_t                   fill_next_q;
  logic  [   NumBanks-1:0] eg_request;
  logic  [   NumBanks-1:0] wb_request;
  logic  [   NumBanks-1:0] fill_request;
  logic  [   NumBanks-1:0] eg_grant;
  logic  [   NumBanks-1:0] wb_grant;
  logic  [   NumBanks-1:0] fill_grant;
  bank_t                   eg_bank;
  bank_t                   wb_bank;
  bank_t                   fill_bank;
  logic                    eg_start;
  logic                    wb_start;
  logic                    fill_start;
  logic                    slip_hold;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      eg_request[bank]   = cand_valid[bank] && (cand_port[bank] == DA_PORT_EGRESS) &&
                           (eg_wait_q == '0);
      wb_request[bank] = Training && cand_valid[bank] && (cand_port[bank] == DA_PORT_WBUF) &&
                         (wb_wait_q == '0);
      fill_request[bank] = cand_valid[bank] && (cand_port[bank] == DA_PORT_FILL) &&
                           (fill_wait_q == '0);
    end
  end

  assign eg_grant   = pick(eg_request, eg_next_q);
  assign wb_grant   = pick(wb_request, wb_next_q);
  assign fill_grant = pick(fill_request, fill_next_q);
  assign grant      = eg_grant | wb_grant | fill_grant;
  assign eg_bank    = bank_of(eg_grant);
  assign wb_bank    = bank_of(wb_grant);
  assign fill_bank  = bank_of(fill_grant);
  assign eg_start   = (eg_grant != '0);
  assign wb_start   = (wb_grant != '0);
  assign fill_start = (fill_grant != '0);

  // Hold the egress gap one cycle longer when the stream slips
  always_comb begin
    if (eg_start) begin
      eg_wait_d = StreamGap;
    end else if (slip_hold) begin
      eg_wait_d = eg_wait_q;
    end else if (eg_wait_q != '0) begin
      eg_wait_d = eg_wait_q - 1'b1;
    end else begin
      eg_wait_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_wait_q   <= '0;
      fill_wait_q <= '0;
      eg_next_q   <= '0;
      fill_next_q <= '0;
    end else begin
      eg_wait_q   <= eg_wait_d;
      fill_wait_q <= fill_start ? StreamGap : fill_wait_q - StreamWaitW'(fill_wait_q != '0);
      if (eg_start) eg_next_q <= eg_bank + 1'b1;
      if (fill_start) fill_next_q <= fill_bank + 1'b1;
    end
  end

  // Pace the write-back port only where rows are written back
  if (Training) begin : g_write_back_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_wait_q <= '0;
        wb_next_q <= '0;
      end else begin
        wb_wait_q <= wb_start ? StreamGap : wb_wait_q - StreamWaitW'(wb_wait_q != '0);
        if (wb_start) wb_next_q <= wb_bank + 1'b1;
      end
    end
  end else begin : g_no_write_back_port
    assign wb_wait_q = '0;
    assign wb_next_q = '0;
  end

  // Remember the update that used gradacc last, for forwarding
  eg_rec_t eg_new;

  always_comb begin
    eg_new = '{
        update: Training && (cand_op[eg_bank].op == DA_UPDATE),
        forward: cand_forward[eg_bank],
        idx: cand_idx[eg_bank],
        row: {cand_op[eg_bank].set[BankW+:SetIdxW], cand_op[eg_bank].way},
        rid: cand_op[eg_bank].rid,
        tenant: cand_op[eg_bank].tenant,
        epoch: cand_op[eg_bank].epoch,
        key: cand_op[eg_bank].key,
        format: cand_op[eg_bank].format
    };
  end

  if (Training) begin : g_last_acc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_acc_valid_q <= 1'b0;
        last_acc_bank_q  <= '0;
        last_acc_idx_q   <= '0;
      end else if (eg_start && eg_new.update) begin
        last_acc_valid_q <= 1'b1;
        last_acc_bank_q  <= eg_bank;
        last_acc_idx_q   <= eg_new.idx;
      end else if (hold_done[last_acc_bank_q] &&
                   (hold_done_idx[last_acc_bank_q] == last_acc_idx_q)) begin
        last_acc_valid_q <= 1'b0;
      end
    end
  end else begin : g_no_last_acc
    logic unused_last_acc;

    assign last_acc_valid_q = 1'b0;
    assign last_acc_bank_q  = '0;
    assign last_acc_idx_q   = '0;
    assign unused_last_acc  = ^{hold_done, hold_done_idx};
  end

  // ---------------------------------------------------------------------------
  // SECDED decode of the egress and write-back reads
  // ---------------------------------------------------------------------------

  logic       eg_rd_valid;
  logic       wb_rd_valid;
  beat_t      eg_rd_beat;
  beat_t      wb_rd_beat;
  bank_data_t eg_rd_code;
  bank_data_t wb_rd_code;

  always_comb begin
    eg_rd_valid = 1'b0;
    wb_rd_valid = 1'b0;
    eg_rd_beat  = '0;
    wb_rd_beat  = '0;
    eg_rd_code  = '0;
    wb_rd_code  = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (rd_valid[bank] && (rd_cmd[bank] == DA_CMD_READ_EGRESS)) begin
        eg_rd_valid = 1'b1;
        eg_rd_beat  = eg_rd_beat | rd_beat[bank];
        eg_rd_code  = eg_rd_code | rdata[bank];
      end
      if (rd_valid[bank] && (rd_cmd[bank] == DA_CMD_READ_WBUF)) begin
        wb_rd_valid = 1'b1;
        wb_rd_beat  = wb_rd_beat | rd_beat[bank];
        wb_rd_code  = wb_rd_code | rdata[bank];
      end
    end
  end

  data_t                    eg_dec_data;
  data_t                    wb_dec_data;
  logic  [WordsPerBeat-1:0] eg_dec_corrected;
  logic  [WordsPerBeat-1:0] wb_dec_corrected;
  logic  [WordsPerBeat-1:0] eg_dec_uncorr;
  logic  [WordsPerBeat-1:0] wb_dec_uncorr;

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_dec
    bzt_secded_dec u_eg_dec (
        .code_i         (eg_rd_code[word*CodeW+:CodeW]),
        .data_o         (eg_dec_data[word*WordW+:WordW]),
        .corrected_o    (eg_dec_corrected[word]),
        .uncorrectable_o(eg_dec_uncorr[word])
    );

    bzt_secded_dec u_wb_dec (
        .code_i         (wb_rd_code[word*CodeW+:CodeW]),
        .data_o         (wb_dec_data[word*WordW+:WordW]),
        .corrected_o    (wb_dec_corrected[word]),
        .uncorrectable_o(wb_dec_uncorr[word])
    );
  end

  // Register the corrected flags of both reads, then count them. The count
  // reaches csr one cycle later, which moves no other event, and keeps the
  // adder off the path from the RAM through the decoders.
  logic [1:0][WordsPerBeat-1:0] corrected_flags_d;
  logic [1:0][WordsPerBeat-1:0] corrected_flags_q;
  logic [     EccCountW-1:0]    corrected_d;
  logic [     EccCountW-1:0]    corrected_q;

  assign corrected_flags_d[0] = eg_rd_valid ? eg_dec_corrected : '0;
  assign corrected_flags_d[1] = wb_rd_valid ? wb_dec_corrected : '0;

  always_comb begin
    corrected_d = '0;
    for (int word = 0; word < WordsPerBeat; word++) begin
      corrected_d += EccCountW'(corrected_flags_q[0][word]);
      corrected_d += EccCountW'(corrected_flags_q[1][word]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_flags_q <= '0;
      corrected_q       <= '0;
    end else begin
      corrected_flags_q <= corrected_flags_d;
      corrected_q       <= corrected_d;
    end
  end

  assign corrected_o = corrected_q;

  // Stream lookups and updates to egress and gradacc
  logic      eg_place;
  logic      eg_slip;
  rsp_done_t lookup_done;
  effect_t   lookup_effect;
  rsp_done_t upd_done;
  effect_t   upd_effect;
  err_evt_t  eg_err;
  logic      commit_valid;
  beat_t     commit_beat;

  bzt_dataarr_egress #(
      .Training(Training)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_i         (slot_i),
      .start_i        (eg_start),
      .update_i       (eg_new.update),
      .forward_i      (eg_new.forward),
      .rid_i          (eg_new.rid),
      .tenant_i       (eg_new.tenant),
      .epoch_i        (eg_new.epoch),
      .key_i          (eg_new.key),
      .format_i       (eg_new.format),
      .place_o        (eg_place),
      .slip_o         (eg_slip),
      .slip_hold_o    (slip_hold),
      .eg_rd_valid_i  (eg_rd_valid),
      .eg_rd_beat_i   (eg_rd_beat),
      .eg_dec_data_i  (eg_dec_data),
      .eg_dec_uncorr_i(eg_dec_uncorr != '0),
      .rsp_beat_o     (rsp_beat_o),
      .pay_rd_o       (pay_rd_o),
      .pay_data_i     (pay_data_i),
      .acc_o          (acc_o),
      .acc_i          (acc_i),
      .upd_wdata_o    (upd_wdata),
      .upd_wr_en_o    (upd_wr_en),
      .commit_valid_o (commit_valid),
      .commit_beat_o  (commit_beat),
      .lookup_done_o  (lookup_done),
      .lookup_effect_o(lookup_effect),
      .upd_done_o     (upd_done),
      .upd_effect_o   (upd_effect),
      .err_o          (eg_err)
  );

  // Hold the bank, row and placeholder of the stream until its write is placed
  bank_t    place_bank_q;
  row_idx_t place_row_q;
  idx_t     place_idx_q;

  if (Training) begin : g_place
    always_ff @(posedge clk_i) begin
      if (eg_start) begin
        place_bank_q <= eg_bank;
        place_row_q  <= eg_new.row;
        place_idx_q  <= eg_new.idx;
      end
    end
  end else begin : g_no_place
    logic unused_place;

    assign unused_place = ^{eg_new.row, eg_new.idx};
    assign place_bank_q = '0;
    assign place_row_q  = '0;
    assign place_idx_q  = '0;
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      upd_ins[bank] = eg_place && (place_bank_q == BankW'(bank));
    end
  end

  assign upd_ins_slip = eg_slip;
  assign upd_ins_row  = place_row_q;
  assign upd_ins_idx  = place_idx_q;

  // ---------------------------------------------------------------------------
  // Write-back stream
  // ---------------------------------------------------------------------------

  logic     wb_pend_valid_q;
  logic     wb_pend_age_q;
  wb_rec_t  wb_pend_q;
  logic     wb_emit_start;
  logic     wb_emit_valid_q;
  beat_t    wb_emit_beat_q;
  wb_rec_t  wb_emit_rec_q;
  logic     wb_cur_valid;
  beat_t    wb_cur_beat;
  wb_rec_t  wb_cur_rec;
  logic     wb_cur_last;
  logic     wb_cur_poison;
  logic     wb_poison_q;
  wb_beat_t wb_beat_q;

  assign wb_emit_start = wb_pend_valid_q && wb_pend_age_q;
  assign wb_cur_valid  = wb_emit_start || wb_emit_valid_q;
  assign wb_cur_beat   = wb_emit_start ? '0 : wb_emit_beat_q;
  assign wb_cur_rec    = wb_emit_start ? wb_pend_q : wb_emit_rec_q;
  assign wb_cur_last   = wb_cur_valid && (wb_cur_beat == LastBeat);
  assign wb_cur_poison = ((wb_cur_beat != '0) && wb_poison_q) || (wb_dec_uncorr != '0);

  // Stream victim rows only where rows are written back
  if (Training) begin : g_write_back
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_pend_valid_q <= 1'b0;
        wb_pend_age_q   <= 1'b0;
        wb_emit_valid_q <= 1'b0;
        wb_emit_beat_q  <= '0;
        wb_poison_q     <= 1'b0;
        wb_beat_q       <= '0;
      end else begin
        wb_pend_valid_q <= wb_start || (wb_pend_valid_q && !wb_pend_age_q);
        wb_pend_age_q <= !wb_start && wb_pend_valid_q && !wb_pend_age_q;
        wb_emit_valid_q <= wb_cur_valid && !wb_cur_last;
        wb_emit_beat_q <= wb_cur_beat + 1'b1;
        wb_poison_q <= wb_cur_poison;
        wb_beat_q <= '{
            valid: wb_cur_valid,
            wb_id: wb_cur_rec.wb_id,
            beat: wb_cur_beat,
            data: wb_dec_data,
            poison: wb_cur_poison
        };
      end
    end

    always_ff @(posedge clk_i) begin
      if (wb_start) begin
        wb_pend_q <= '{
            wb_id: cand_op[wb_bank].wb_id,
            tenant: cand_op[wb_bank].tenant,
            key: cand_op[wb_bank].key
        };
      end
      wb_emit_rec_q <= wb_cur_rec;
    end
  end else begin : g_no_write_back
    logic unused_write_back;

    assign wb_pend_valid_q   = 1'b0;
    assign wb_pend_age_q     = 1'b0;
    assign wb_emit_valid_q   = 1'b0;
    assign wb_emit_beat_q    = '0;
    assign wb_poison_q       = 1'b0;
    assign wb_beat_q         = '0;
    assign wb_pend_q         = '0;
    assign wb_emit_rec_q     = '0;
    assign unused_write_back = ^{wb_start, wb_bank, wb_dec_data};
  end

  assign wb_beat_o = wb_beat_q;

  // ---------------------------------------------------------------------------
  // Fill stream
  // ---------------------------------------------------------------------------

  fill_rd_t fill_rd_q;
  logic     fill_more;

  assign fill_more = fill_rd_q.valid && (fill_rd_q.beat != LastBeat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_rd_q <= '0;
    end else if (fill_start) begin
      fill_rd_q <= '{valid: 1'b1, mshr_id: cand_op[fill_bank].mshr_id, beat: '0};
    end else begin
      fill_rd_q.valid <= fill_more;
      fill_rd_q.beat  <= fill_rd_q.beat + BeatW'(fill_more);
    end
  end

  assign fill_rd_o = fill_rd_q;

  // Encode the fill beat for the bank write in the next cycle
  bank_data_t fill_code;

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_fill_enc
    bzt_secded_enc u_enc (
        .data_i(fill_data_i[word*WordW+:WordW]),
        .code_o(fill_code[word*CodeW+:CodeW])
    );
  end

  always_ff @(posedge clk_i) begin
    fill_wdata_q <= fill_code;
  end

  // ---------------------------------------------------------------------------
  // Completions, effects and errors
  // ---------------------------------------------------------------------------

  // A lookup completes with its last beat. An update completes with its
  // last write and waits in the FIFO while a lookup takes the cycle.
  done_rec_t done_push_rec;
  done_rec_t done_head;
  logic      done_empty;
  logic      done_pop;
  rsp_done_t done_q;
  effect_t   effect_q;

  assign done_push_rec = '{
          rid: upd_done.rid,
          status: upd_done.status,
          tenant: upd_effect.tenant,
          epoch: upd_effect.epoch
      };
  assign done_pop = !lookup_done.valid && !done_empty;

  bzt_dataarr_fifo #(
      .Depth(2),
      .Width($bits(done_rec_t))
  ) u_done_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (upd_done.valid),
      .data_i (done_push_rec),
      .pop_i  (done_pop),
      .data_o (done_head),
      .empty_o(done_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= '0;
      effect_q <= '0;
    end else if (lookup_done.valid) begin
      done_q   <= lookup_done;
      effect_q <= lookup_effect;
    end else if (done_pop) begin
      done_q <= '{valid: 1'b1, rid: done_head.rid, status: done_head.status};
      effect_q <= '{
          valid: 1'b1,
          tenant: done_head.tenant,
          epoch: done_head.epoch,
          count: (RidW + 1)'(1)
      };
    end else begin
      done_q.valid   <= 1'b0;
      effect_q.valid <= 1'b0;
    end
  end

  assign done_o   = done_q;
  assign effect_o = effect_q;

  // Log an uncorrectable word once per row operation that read it
  logic     wb_err;
  logic     wb_err_q;
  logic     eg_err_q;
  err_rec_t wb_err_rec_q;
  err_rec_t eg_err_rec_q;
  err_rec_t err_head;
  logic     err_empty;
  err_evt_t err_q;

  assign wb_err = wb_cur_last && wb_cur_poison;

  // Register both pushes before the log FIFO. The write-back push comes from
  // the SECDED decode late in the cycle, and its FIFO count update missed the
  // clock after layout. Both are delayed alike to keep their order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_err_q <= 1'b0;
    end else begin
      eg_err_q <= eg_err.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    eg_err_rec_q <= '{tenant: eg_err.tenant, key: eg_err.key};
  end

  // Log write-back reads only where rows are written back
  localparam int unsigned ErrPorts = Training ? 2 : 1;

  logic     [ErrPorts-1:0] err_push;
  err_rec_t [ErrPorts-1:0] err_push_rec;

  if (Training) begin : g_write_back_err
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_err_q <= 1'b0;
      end else begin
        wb_err_q <= wb_err;
      end
    end

    always_ff @(posedge clk_i) begin
      wb_err_rec_q <= '{tenant: wb_cur_rec.tenant, key: wb_cur_rec.key};
    end

    assign err_push     = {wb_err_q, eg_err_q};
    assign err_push_rec = {wb_err_rec_q, eg_err_rec_q};
  end else begin : g_no_write_back_err
    logic unused_write_back_err;

    assign wb_err_q              = 1'b0;
    assign wb_err_rec_q          = '0;
    assign err_push              = eg_err_q;
    assign err_push_rec          = eg_err_rec_q;
    assign unused_write_back_err = ^{wb_err, wb_err_q, wb_err_rec_q, wb_cur_rec};
  end

  bzt_dataarr_fifo #(
      .Depth    (4),
      .Width    ($bits(err_rec_t)),
      .PushPorts(ErrPorts)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (err_push),
      .data_i (err_push_rec),
      .pop_i  (!err_empty),
      .data_o (err_head),
      .empty_o(err_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '{
          valid: !err_empty,
          code: ERR_ECC_UNCORR,
          tenant: err_head.tenant,
          key: err_head.key
      };
    end
  end

  assign err_o = err_q;

  // Leave the fields this unit does not use
  logic unused_fields;

  assign unused_fields = ^{eg_err.code, upd_effect.valid, upd_effect.count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [MaxMshrs-1:0] fill_final_any;

  assign fill_final_any = MaxMshrs'(fill_final_i);

  `BZT_ASSERT(ReqOps,
              req_i.valid |-> (req_i.op == DA_LOOKUP) || (Training && (req_i.op == DA_UPDATE)))
  `BZT_ASSERT(RetVictimOp,
              ret_i[0].valid |-> (ret_i[0].op == DA_VICTIM) || (ret_i[0].op == DA_FILL))
  `BZT_ASSERT(RetFillOp, ret_i[1].valid |-> (ret_i[1].op == DA_FILL))
  `BZT_ASSERT(MaintOp, maint_i.valid |-> (maint_i.op == DA_VICTIM) || (maint_i.op == DA_WB_ROW))
  `BZT_ASSERT(MaintTakesRequestPlace, !(req_i.valid && maint_i.valid))
  `BZT_ASSERT_ONEHOT0(OneEgressGrant, eg_grant)
  `BZT_ASSERT_ONEHOT0(OneWbufGrant, wb_grant)
  `BZT_ASSERT_ONEHOT0(OneFillGrant, fill_grant)
  `BZT_ASSERT_ONEHOT0(
      OneEgressRead,
      rd_valid & {rd_cmd[3] == DA_CMD_READ_EGRESS, rd_cmd[2] == DA_CMD_READ_EGRESS, rd_cmd[1] == DA_CMD_READ_EGRESS, rd_cmd[0] == DA_CMD_READ_EGRESS})
  `BZT_ASSERT_ONEHOT0(
      OneWbufRead,
      rd_valid & {rd_cmd[3] == DA_CMD_READ_WBUF, rd_cmd[2] == DA_CMD_READ_WBUF, rd_cmd[1] == DA_CMD_READ_WBUF, rd_cmd[0] == DA_CMD_READ_WBUF})
  `BZT_ASSERT_ONEHOT0(OneUpdateWrite, upd_wr)
  `BZT_ASSERT(WbufSourceRead, wb_cur_valid |-> wb_rd_valid && (wb_rd_beat == wb_cur_beat))
  `BZT_ASSERT(WriteMatchesCommit, (upd_wr != '0) == commit_valid)
  `BZT_ASSERT(WriteBeatMatchesCommit, commit_valid |-> upd_wr_beat[bank_of(upd_wr)] == commit_beat)
  `BZT_ASSERT(FillReadFinal, fill_rd_o.valid |-> fill_final_any[fill_rd_o.mshr_id])
  `BZT_ASSERT_KNOWN(DoneValidKnown, done_o.valid)
  `BZT_ASSERT(WbKnown, wb_beat_o.valid |-> !$isunknown(wb_beat_o.poison))
  `BZT_ASSERT_INIT(SlotFitsPlaceholderGap, SlotCycles == BeatsPerRow)

endmodule

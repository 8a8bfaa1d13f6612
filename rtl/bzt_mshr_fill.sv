// MSHR fill path

module bzt_mshr_fill
  import bzt_pkg::*;
#(
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter bit Training = 1'b1,
    localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Allocation and merge by the command
    input  logic                       alloc_i,
    input  logic        [     IdW-1:0] alloc_id_i,
    input  logic                       alloc_wait_write_i,
    input  logic                       alloc_from_wb_i,
    input  trk_id_t                    alloc_trk_i,
    input  logic                       append_i,
    input  mshr_id_t                   append_id_i,
    input  rid_t                       append_rid_i,
    input  opcode_e                    append_opcode_i,
    // Entry state
    input  logic        [NumMshrs-1:0] valid_i,
    input  logic        [NumMshrs-1:0] hold_i,
    input  tenant_t     [NumMshrs-1:0] tenant_i,
    input  addr_t       [NumMshrs-1:0] addr_i,
    input  key_t        [NumMshrs-1:0] key_i,
    input  format_e     [NumMshrs-1:0] format_i,
    output logic        [NumMshrs-1:0] fill_done_o,
    output logic        [NumMshrs-1:0] error_o,
    output logic        [NumMshrs-1:0] err_pending_o,
    output logic        [NumMshrs-1:0] busy_o,
    // Writes, AR and R
    input  write_done_t                write_done_i,
    output fill_req_t                  fill_req_o,
    input  logic                       fill_ready_i,
    input  fill_beat_t                 fill_beat_i,
    input  fwd_beat_t                  fwd_beat_i,
    output err_evt_t                   err_o,
    // Copy into a way or a write-back entry
    input  fill_rd_t                   fill_rd_i,
    output data_t                      fill_data_o,
    input  logic                       copy_start_i,
    input  mshr_id_t                   copy_id_i,
    input  wb_id_t                     copy_wb_id_i,
    output logic                       copy_idle_o,
    output logic                       copy_done_o,
    output mshr_id_t                   copy_done_id_o,
    output wb_copy_t                   wb_copy_o,
    // Egress and gradacc
    output rsp_beat_t                  rsp_beat_o,
    input  logic                       rsp_beat_ready_i,
    output pay_rd_t                    pay_rd_o,
    input  logic                       pay_rd_ready_i,
    input  data_t                      pay_data_i,
    output acc_in_t                    acc_o,
    input  logic                       acc_ready_i,
    input  acc_out_t                   acc_i,
    output rsp_done_t                  done_o
);

  `include "bzt_assert.svh"

  localparam int unsigned HistoryDepth = 3;
  localparam int unsigned PoolSlots = 8;
  localparam int unsigned PoolCountW = $clog2(PoolSlots + 1);

  // ---------------------------------------------------------------------------
  // Fill state of each entry
  // ---------------------------------------------------------------------------

  logic    [NumMshrs-1:0] from_wb_q;
  trk_id_t [NumMshrs-1:0] trk_q;
  logic [NumMshrs-1:0] wait_q, wait_d;
  logic [NumMshrs-1:0] ar_q, ar_d;
  logic [NumMshrs-1:0] error_q, error_d;
  logic [NumMshrs-1:0][NumBanks-1:0] settled_q, settled_d;
  logic [NumMshrs-1:0] err_pending_q, err_pending_d;

  // ---------------------------------------------------------------------------
  // Writes completed before the allocation
  // ---------------------------------------------------------------------------

  // Write completions from the slot cycle on may precede the allocation
  // that waits for them, so keep the last three
  logic    [HistoryDepth-1:0] history_valid_q;
  trk_id_t [HistoryDepth-1:0] history_trk_q;
  logic    [HistoryDepth-1:0] history_error_q;
  logic                       early_done;
  logic                       early_error;
  logic                       waits_for_write;

  // Let an entry copied from a write-back entry wait for no write, because
  // its data is that entry's own. An error of that write taken after the
  // retirement was offered would leave the entry neither final nor failed.
  assign waits_for_write = alloc_wait_write_i && !alloc_from_wb_i;

  always_comb begin
    early_done  = write_done_i.valid && (write_done_i.trk_id == alloc_trk_i);
    early_error = early_done && write_done_i.error;
    for (int age = 0; age < HistoryDepth; age++) begin
      if (history_valid_q[age] && (history_trk_q[age] == alloc_trk_i)) begin
        early_done  = 1'b1;
        early_error = early_error || history_error_q[age];
      end
    end
    early_done  = early_done && waits_for_write;
    early_error = early_error && waits_for_write;
  end

  if (Training) begin : g_history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_valid_q <= '0;
        history_trk_q   <= '0;
        history_error_q <= '0;
      end else begin
        history_valid_q <= {history_valid_q[HistoryDepth-2:0], write_done_i.valid};
        history_trk_q   <= {history_trk_q[HistoryDepth-2:0], write_done_i.trk_id};
        history_error_q <= {history_error_q[HistoryDepth-2:0], write_done_i.error};
      end
    end
  end else begin : g_no_history
    assign history_valid_q = '0;
    assign history_trk_q   = '0;
    assign history_error_q = '0;
  end

  // ---------------------------------------------------------------------------
  // Fill requests to axim
  // ---------------------------------------------------------------------------

  fill_req_t           fill_req_q;
  logic      [IdW-1:0] fill_start_q;
  logic                fill_load;
  logic                fill_pick_valid;
  logic      [IdW-1:0] fill_pick;

  assign fill_load = !fill_req_q.valid || fill_ready_i;

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_fill_rr (
      .req_i  (valid_i & ar_q & ~wait_q & ~hold_i & ~error_q),
      .start_i(fill_start_q),
      .valid_o(fill_pick_valid),
      .index_o(fill_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_req_q   <= '0;
      fill_start_q <= '0;
    end else if (fill_load) begin
      fill_req_q <= '{
          valid: fill_pick_valid,
          mshr_id: mshr_id_t'(fill_pick),
          tenant: tenant_i[fill_pick],
          addr: addr_i[fill_pick]
      };
      if (fill_pick_valid) fill_start_q <= fill_pick + 1'b1;
    end
  end

  assign fill_req_o = fill_req_q;

  // ---------------------------------------------------------------------------
  // Fill error events, one a cycle
  // ---------------------------------------------------------------------------

  err_evt_t           err_q;
  logic               err_pick_valid;
  logic     [IdW-1:0] err_pick;

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_err_pick (
      .req_i  (err_pending_q),
      .start_i('0),
      .valid_o(err_pick_valid),
      .index_o(err_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '{
          valid: err_pick_valid,
          code: ERR_FILL,
          tenant: tenant_i[err_pick],
          key: key_i[err_pick]
      };
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Next fill state
  // ---------------------------------------------------------------------------

  logic     [NumBanks-1:0] wrote;
  mshr_id_t [NumBanks-1:0] wrote_id;

  always_comb begin
    wait_d        = wait_q;
    ar_d          = ar_q;
    error_d       = error_q;
    settled_d     = settled_q;
    err_pending_d = err_pending_q;

    // Release fills held behind a write, or fail them on its error. The
    // write's own event logs the error, since the fill is never sent.
    if (write_done_i.valid) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (valid_i[entry] && wait_q[entry] && (trk_q[entry] == write_done_i.trk_id)) begin
          wait_d[entry] = 1'b0;
          if (write_done_i.error) begin
            ar_d[entry]      = 1'b0;
            error_d[entry]   = 1'b1;
            settled_d[entry] = '1;
          end
        end
      end
    end

    // Take the AR
    if (fill_load && fill_pick_valid) ar_d[fill_pick] = 1'b0;

    // R beats: an error beat settles without a write
    if (fill_beat_i.valid && fill_beat_i.error) begin
      settled_d[IdW'(fill_beat_i.mshr_id)][fill_beat_i.beat] = 1'b1;
      error_d[IdW'(fill_beat_i.mshr_id)] = 1'b1;
      if (!error_q[IdW'(fill_beat_i.mshr_id)]) err_pending_d[IdW'(fill_beat_i.mshr_id)] = 1'b1;
    end
    if (fwd_beat_i.valid && fwd_beat_i.poison) begin
      settled_d[IdW'(fwd_beat_i.mshr_id)][fwd_beat_i.beat] = 1'b1;
      error_d[IdW'(fwd_beat_i.mshr_id)] = 1'b1;
      if (!error_q[IdW'(fwd_beat_i.mshr_id)] &&
          !(fill_beat_i.valid && fill_beat_i.error && (fill_beat_i.mshr_id == fwd_beat_i.mshr_id))) begin
        err_pending_d[IdW'(fwd_beat_i.mshr_id)] = 1'b1;
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wrote[bank]) settled_d[IdW'(wrote_id[bank])][bank] = 1'b1;
    end

    // Clear the error event sent
    if (err_pick_valid) err_pending_d[err_pick] = 1'b0;

    // Start the fill of the allocated entry
    if (alloc_i) begin
      wait_d[alloc_id_i]        = waits_for_write && !early_done;
      ar_d[alloc_id_i]          = !alloc_from_wb_i && !early_error;
      error_d[alloc_id_i]       = early_error;
      settled_d[alloc_id_i]     = early_error ? '1 : '0;
      err_pending_d[alloc_id_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q          <= '0;
      error_q       <= '0;
      settled_q     <= '0;
      err_pending_q <= '0;
    end else begin
      ar_q          <= ar_d;
      error_q       <= error_d;
      settled_q     <= settled_d;
      err_pending_q <= err_pending_d;
    end
  end

  // Wait for writes and copy from write-back entries only where rows are
  // written back
  if (Training) begin : g_write_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_d;
      end
    end

    // Fields written once at allocation
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        from_wb_q <= '0;
        trk_q     <= '0;
      end else if (alloc_i) begin
        from_wb_q[alloc_id_i] <= alloc_from_wb_i;
        trk_q[alloc_id_i]     <= alloc_trk_i;
      end
    end
  end else begin : g_no_write_wait
    logic unused_write_wait;

    assign wait_q            = '0;
    assign from_wb_q         = '0;
    assign trk_q             = '0;
    assign unused_write_wait = ^{wait_d, alloc_trk_i};
  end

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      fill_done_o[entry] = settled_q[entry] == '1;
    end
  end

  assign error_o       = error_q;
  assign err_pending_o = err_pending_q;

  // ---------------------------------------------------------------------------
  // Fill buffer and replay
  // ---------------------------------------------------------------------------

  fill_beat_t [           2:0] buffer_write;
  fill_beat_t                  replay_result;
  logic                        fill_take;
  fill_rd_t                    replay_rd;
  logic                        replay_grant;
  logic       [  NumBanks-1:0] replay_free;
  data_t                       replay_data;
  logic       [PoolCountW-1:0] pool_free;

  always_comb begin
    buffer_write[0] = fill_beat_i;
    buffer_write[0].valid = fill_beat_i.valid && !fill_beat_i.error && !fill_take;
    buffer_write[1] = '{
        valid: fwd_beat_i.valid && !fwd_beat_i.poison,
        mshr_id: fwd_beat_i.mshr_id,
        beat: fwd_beat_i.beat,
        data: fwd_beat_i.data,
        error: 1'b0
    };
    buffer_write[2] = replay_result;
  end

  bzt_mshr_buffer #(
      .NumMshrs (NumMshrs),
      .PoolSlots(PoolSlots)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (buffer_write),
      .wrote_o       (wrote),
      .wrote_id_o    (wrote_id),
      .pool_free_o   (pool_free),
      .fill_rd_i     (fill_rd_i),
      .fill_data_o   (fill_data_o),
      .replay_rd_i   (replay_rd),
      .replay_grant_o(replay_grant),
      .replay_free_o (replay_free),
      .replay_data_o (replay_data),
      .copy_start_i  (copy_start_i),
      .copy_id_i     (copy_id_i),
      .copy_wb_id_i  (copy_wb_id_i),
      .copy_idle_o   (copy_idle_o),
      .copy_done_o   (copy_done_o),
      .copy_done_id_o(copy_done_id_o),
      .wb_copy_o     (wb_copy_o)
  );

  // Replay no waiter of an entry held behind an older MSHR of its key. A copy
  // from a write-back entry completes without an AR, so its fill can be done
  // while the older MSHR still has waiters to answer.
  bzt_mshr_replay #(
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (Training),
      .PoolSlots  (PoolSlots)
  ) u_replay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .append_i        (append_i),
      .append_new_i    (alloc_i),
      .append_id_i     (append_id_i),
      .append_rid_i    (append_rid_i),
      .append_opcode_i (append_opcode_i),
      .ready_i         (valid_i & fill_done_o & ~error_q & ~hold_i),
      .failed_i        (valid_i & error_q & ~hold_i),
      .format_i        (format_i),
      .tenant_i        (tenant_i),
      .busy_o          (busy_o),
      .fill_beat_i     (fill_beat_i),
      .fill_take_o     (fill_take),
      .rd_o            (replay_rd),
      .rd_grant_i      (replay_grant),
      .rd_free_i       (replay_free),
      .rd_data_i       (replay_data),
      .result_o        (replay_result),
      .wrote_i         (wrote),
      .wrote_id_i      (wrote_id),
      .pool_free_i     (pool_free),
      .rsp_beat_o      (rsp_beat_o),
      .rsp_beat_ready_i(rsp_beat_ready_i),
      .pay_rd_o        (pay_rd_o),
      .pay_rd_ready_i  (pay_rd_ready_i),
      .pay_data_i      (pay_data_i),
      .acc_o           (acc_o),
      .acc_ready_i     (acc_ready_i),
      .acc_i           (acc_i),
      .done_o          (done_o)
  );

  // Read only by the checks
  logic unused_fields;
  assign unused_fields = ^from_wb_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `BZT_ASSERT(
      BeatForFillSent,
      fill_beat_i.valid |-> valid_i[IdW'(fill_beat_i.mshr_id)] && !from_wb_q[IdW'(fill_beat_i.mshr_id)] && !ar_q[IdW'(fill_beat_i.mshr_id)] && !wait_q[IdW'(fill_beat_i.mshr_id)])
  `BZT_ASSERT(BeatOnce,
              fill_beat_i.valid |-> !settled_q[IdW'(fill_beat_i.mshr_id)][fill_beat_i.beat])
  `BZT_ASSERT(
      ForwardForCopy,
      fwd_beat_i.valid |-> valid_i[IdW'(fwd_beat_i.mshr_id)] && from_wb_q[IdW'(fwd_beat_i.mshr_id)] && !settled_q[IdW'(fwd_beat_i.mshr_id)][fwd_beat_i.beat])
  `BZT_ASSERT(CopyWaitsForNoWrite, (wait_q & from_wb_q) == '0)
  `BZT_ASSERT(FillReqStable, fill_req_o.valid && !fill_ready_i |=> $stable(fill_req_o))

endmodule

// Adagrad response path

module bzt_ada_rsp
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input  ada_fwd_t     fwd_i,
    input  ada_own_rsp_t own_i,
    output logic         own_ready_o,
    output logic         drained_o,

    // Csr
    input  tenant_t      tenant_i,
    output ada_err_evt_t err_o,
    output logic         ctr_row_error_o,
    output logic         rsp_idle_o,

    // Row responses
    input  logic      row_rsp_tvalid_i,
    output logic      row_rsp_tready_o,
    input  data_t     row_rsp_tdata_i,
    input  tenant_t   row_rsp_tid_i,
    input  logic      row_rsp_tlast_i,
    input  rsp_user_t row_rsp_tuser_i,

    // Host responses
    output logic      host_rsp_tvalid_o,
    input  logic      host_rsp_tready_i,
    output data_t     host_rsp_tdata_o,
    output tenant_t   host_rsp_tid_o,
    output logic      host_rsp_tlast_o,
    output rsp_user_t host_rsp_tuser_o
);

  `include "bzt_assert.svh"

  localparam int unsigned NumTags = 2 ** TagW;

  typedef logic [OutstandingW-1:0] owed_t;

  typedef struct packed {
    tenant_t   tid;
    logic      last;
    rsp_user_t user;
    data_t     data;
  } beat_slice_t;

  // ---------------------------------------------------------------------------
  // Row response input slice
  // ---------------------------------------------------------------------------

  // Open the port one cycle after reset
  logic        open_q;
  logic        in_room;
  logic        in_valid;
  logic        in_take;
  beat_slice_t row_in;
  beat_slice_t in_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign row_in = '{
          tid: row_rsp_tid_i,
          last: row_rsp_tlast_i,
          user: row_rsp_tuser_i,
          data: row_rsp_tdata_i
      };

  bzt_reg_slice #(
      .Width($bits(beat_slice_t))
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_rsp_tvalid_i && open_q),
      .in_ready_o (in_room),
      .in_data_i  (row_in),
      .out_valid_o(in_valid),
      .out_ready_i(in_take),
      .out_data_o (in_beat)
  );

  assign row_rsp_tready_o = open_q && in_room;

  // ---------------------------------------------------------------------------
  // Own response register
  // ---------------------------------------------------------------------------

  logic        own_valid_q;
  tag_t        own_tag_q;
  status_e     own_status_q;
  logic        own_first;
  logic        own_select;
  beat_slice_t own_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
    end else if (own_i.valid) begin
      own_valid_q <= 1'b1;
    end else if (own_select) begin
      own_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_i.valid) begin
      own_tag_q    <= own_i.tag;
      own_status_q <= own_i.status;
    end
  end

  always_comb begin
    own_beat             = '0;
    own_beat.tid         = tenant_i;
    own_beat.last        = 1'b1;
    own_beat.user.tag    = own_tag_q;
    own_beat.user.opcode = OP_UPDATE;
    own_beat.user.status = own_status_q;
  end

  // ---------------------------------------------------------------------------
  // Merge into the host response slice
  // ---------------------------------------------------------------------------

  // An own response goes out between two responses, ahead of any beat that
  // waits in the input slice. Issue sends it only once every forwarded
  // request has had its response, so such a beat belongs to a later request
  // or is a stray.
  //
  // A response whose first beat leaves the input slice while nothing is
  // owed is a stray. No upstream credit pays for it, so all its beats are
  // dropped. A request counts as owed from the cycle of its fwd_i, in which
  // it is already on the row request port.
  owed_t       owed_q;
  logic        ours;
  logic        inside_q;
  logic        stray_q;
  logic        stray_beat;
  logic        out_room;
  logic        pass;
  logic        drop;
  beat_slice_t out_in;
  beat_slice_t out_beat;

  assign ours       = (in_beat.tid == tenant_i);
  assign stray_beat = stray_q || (!inside_q && (owed_q == '0) && !fwd_i.valid);
  assign own_first  = own_valid_q && !inside_q;
  assign own_select = own_first && out_room;
  assign drop       = in_valid && ours && stray_beat;
  assign pass       = in_valid && ours && !stray_beat && out_room && !own_first;
  assign in_take    = in_valid && (!ours || drop || pass);
  assign out_in     = own_first ? own_beat : in_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
      stray_q  <= 1'b0;
    end else begin
      if (pass) begin
        inside_q <= !in_beat.last;
      end
      if (drop) begin
        stray_q <= !in_beat.last;
      end
    end
  end

  bzt_reg_slice #(
      .Width($bits(beat_slice_t))
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (own_select || pass),
      .in_ready_o (out_room),
      .in_data_i  (out_in),
      .out_valid_o(host_rsp_tvalid_o),
      .out_ready_i(host_rsp_tready_i),
      .out_data_o (out_beat)
  );

  assign host_rsp_tdata_o = out_beat.data;
  assign host_rsp_tid_o   = out_beat.tid;
  assign host_rsp_tlast_o = out_beat.last;
  assign host_rsp_tuser_o = out_beat.user;

  // ---------------------------------------------------------------------------
  // Responses owed and errors of stepped updates
  // ---------------------------------------------------------------------------

  // A response passed settles at its last beat, and a stray is logged at
  // its last beat. The last request forwarded with a tag decides whether
  // the response counts as one of a stepped update, and a forward in the
  // cycle of the last beat is the last one. A response that settles the
  // request forwarded in its own cycle, with nothing else owed, takes that
  // request's flag whatever its tag.
  logic         [NumTags-1:0] stepped_q;
  logic                       stepped;
  logic                       settle;
  logic                       stray;
  logic                       row_error;
  ada_err_evt_t               err_d;
  ada_err_evt_t               err_q;
  logic                       ctr_row_error_q;

  assign settle = pass && in_beat.last;
  assign stray = drop && in_beat.last;
  assign stepped = (fwd_i.valid && ((owed_q == '0) || (fwd_i.tag == in_beat.user.tag))) ?
      fwd_i.stepped : stepped_q[in_beat.user.tag];
  assign row_error = settle && (in_beat.user.status != ST_OKAY) && stepped;

  // Status 3 is logged as DECERR
  always_comb begin
    err_d       = '0;
    err_d.valid = stray || row_error;
    err_d.tag   = in_beat.user.tag;
    if (stray) begin
      err_d.code = ADA_ERR_RSP_STRAY;
    end else if (in_beat.user.status == ST_POISON) begin
      err_d.code = ADA_ERR_ROW_POISON;
    end else begin
      err_d.code = ADA_ERR_ROW_DECERR;
    end
    if (!err_d.valid) begin
      err_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q          <= '0;
      stepped_q       <= '0;
      err_q           <= '0;
      ctr_row_error_q <= 1'b0;
    end else begin
      owed_q <= owed_q + owed_t'(fwd_i.valid) - owed_t'(settle);
      if (fwd_i.valid) begin
        stepped_q[fwd_i.tag] <= fwd_i.stepped;
      end
      err_q           <= err_d;
      ctr_row_error_q <= row_error;
    end
  end

  assign err_o           = err_q;
  assign ctr_row_error_o = ctr_row_error_q;

  assign drained_o       = (owed_q == '0) && !fwd_i.valid;
  assign own_ready_o     = !own_valid_q;
  assign rsp_idle_o      = (owed_q == '0) && !own_valid_q && !stray_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned ModelW = 32;

  // Requests forwarded and responses settled since reset
  logic [ModelW-1:0] forwarded_q;
  logic [ModelW-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      settled_q   <= '0;
    end else begin
      forwarded_q <= forwarded_q + ModelW'(fwd_i.valid);
      settled_q   <= settled_q + ModelW'(settle);
    end
  end

  // Exactly one response passed up for every forwarded request
  `BZT_ASSERT(OwedIsForwardedLessSettled, ModelW'(owed_q) == forwarded_q - settled_q)
  `BZT_ASSERT(SettledWithinForwarded, settled_q <= forwarded_q)
  `BZT_ASSERT(OwedNoOverflow, fwd_i.valid |-> (owed_q != '1) || settle)
  `BZT_ASSERT(SettleOwed, settle |-> (owed_q != '0) || fwd_i.valid)

  // A stray is dropped whole and never reaches the host
  `BZT_ASSERT(StrayDropped, drop |-> !pass)
  `BZT_ASSERT(StrayStartsUnowed, (drop && !stray_q) |-> (owed_q == '0) && !fwd_i.valid && !inside_q)
  `BZT_ASSERT(StrayNotInside, !(stray_q && inside_q))
  `BZT_ASSERT(StrayKeepsOwed, stray |-> !settle)

  // Own responses behind the fence and ahead of later responses, whole
  `BZT_ASSERT(OwnIntoEmpty, own_i.valid |-> !own_valid_q)
  `BZT_ASSERT(OwnAfterDrain, own_i.valid |-> (owed_q == '0) && !fwd_i.valid)
  `BZT_ASSERT(OwnAheadOfLater, own_first |-> !pass)
  `BZT_ASSERT(OwnBetweenResponses, own_select |-> !inside_q)
  `BZT_ASSERT(OwnIsError, own_i.valid |-> (own_i.status != ST_OKAY))

  // Other tenants' beats are dropped, ours pass in order
  `BZT_ASSERT(DropOthers, (in_take && !ours) |-> !pass)
  `BZT_ASSERT(PassOurs, pass |-> ours)
  `BZT_ASSERT(HostTenant, host_rsp_tvalid_o |-> (host_rsp_tid_o == tenant_i))

  // Errors only at the end of a response
  `BZT_ASSERT(ErrorAtSettle, err_o.valid == $past(stray || row_error))
  `BZT_ASSERT(
      RowErrorLogged,
      ctr_row_error_o |-> err_o.valid && ((err_o.code == ADA_ERR_ROW_POISON) || (err_o.code == ADA_ERR_ROW_DECERR)))
  `BZT_ASSERT(
      ErrorCodes,
      err_o.valid |-> ((err_o.code == ADA_ERR_ROW_POISON) || (err_o.code == ADA_ERR_ROW_DECERR) || (err_o.code == ADA_ERR_RSP_STRAY)))
  `BZT_ASSERT(ErrorFieldsZero, err_o.valid |-> (err_o.table_id == '0) && (err_o.row == '0))

  // Ports: nothing taken in the first cycle after reset, stable output
  `BZT_ASSERT(ReadyLowAfterReset, !$past(rst_ni) |-> !row_rsp_tready_o)
  `BZT_ASSERT(HostStable, (host_rsp_tvalid_o && !host_rsp_tready_i) |=> host_rsp_tvalid_o && $stable
                          ({host_rsp_tdata_o, host_rsp_tid_o, host_rsp_tlast_o, host_rsp_tuser_o}))
  `BZT_ASSERT_KNOWN(RowValidKnown, row_rsp_tvalid_i)
  `BZT_ASSERT(RowBeatHeld, (row_rsp_tvalid_i && !row_rsp_tready_o && open_q) |=> row_rsp_tvalid_i && $stable
              ({row_rsp_tid_i, row_rsp_tlast_i, row_rsp_tuser_i, row_rsp_tdata_i}))
  `BZT_ASSERT(InSliceTakesBeat, in_take |-> in_valid)
  `BZT_ASSERT(OutSliceLoads, (own_select || pass) |-> out_room)
  `BZT_ASSERT(RowBeatKnown, (row_rsp_tvalid_i && row_rsp_tready_o) |-> !$isunknown
                            ({row_rsp_tid_i, row_rsp_tlast_i, row_rsp_tuser_i}))
  `BZT_ASSERT_KNOWN(HostReadyKnown, host_rsp_tready_i)
  `BZT_ASSERT_KNOWN(FwdValidKnown, fwd_i.valid)
  `BZT_ASSERT_KNOWN(OwnValidKnown, own_i.valid)
  `BZT_ASSERT(FwdKnown, fwd_i.valid |-> !$isunknown(fwd_i))
  `BZT_ASSERT(OwnKnown, own_i.valid |-> !$isunknown(own_i))

  `BZT_COVER(OwnWaitsInside, own_valid_q && inside_q)
  `BZT_COVER(OwnWaitsForRoom, own_valid_q && !inside_q && !out_room)
  `BZT_COVER(OwnAheadOfWaitingBeat, own_select && in_valid && ours)
  `BZT_COVER(StrayResponse, stray)
  `BZT_COVER(StrayLongDropped, drop && !in_beat.last)
  `BZT_COVER(StrayAcrossForward, stray_q && fwd_i.valid)
  `BZT_COVER(SettleInForwardCycle, settle && (owed_q == '0) && fwd_i.valid)
  `BZT_COVER(SettleTakesForwardStep, settle && fwd_i.valid && (fwd_i.tag == in_beat.user.tag) &&
                                     (fwd_i.stepped != stepped_q[in_beat.user.tag]))
  `BZT_COVER(RowErrorCounted, row_error)
  `BZT_COVER(OtherTenantDropped, in_take && !ours)
  `BZT_COVER(InputSliceFull, !in_room)
`endif

endmodule

// Adagrad intake gradient buffer

module bzt_ada_intake_buffer
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host payload port
    input  logic    host_pay_tvalid_i,
    output logic    host_pay_tready_o,
    input  data_t   host_pay_tdata_i,
    input  tenant_t host_pay_tid_i,
    input  logic    host_pay_tlast_i,

    input  tenant_t      tenant_i,
    output ada_err_evt_t pay_err_o,

    // Pairing and places, to admission
    output logic     row_ready_o,
    output logic     place_free_o,
    output buf_row_t admit_row_o,
    input  logic     take_i,
    input  logic     take_step_i,
    input  format_e  take_format_i,

    // Reads into norm
    output ada_norm_beat_t norm_beat_o,
    output data_t          norm_data_o,

    // Reads and releases of scale
    input  ada_grad_rd_t grad_rd_i,
    output data_t        grad_data_o,
    input  logic         release_i,

    output logic idle_o
);

  `include "bzt_assert.svh"

  localparam int unsigned PendingCountW = $clog2(AdaPendingRows + 1);
  localparam int unsigned LastRow = AdaBufferRows - 1;
  localparam int unsigned LastBeat = BeatsPerRow - 1;

  // Size each bank to every value of a buffer row index, so that no read
  // can pass the end of the array. The macro build already maps the 48 rows
  // to a 64-row macro, so only the flop model grows.
  localparam int unsigned BankRows = 2 ** BufRowW;

  // ---------------------------------------------------------------------------
  // Payload input register
  // ---------------------------------------------------------------------------

  logic    ready_q;
  logic    beat_valid_q;
  data_t   beat_data_q;
  tenant_t beat_tid_q;
  logic    beat_last_q;

  // Take beats from the second cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      ready_q      <= 1'b1;
      beat_valid_q <= host_pay_tvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_pay_tvalid_i && ready_q) begin
      beat_data_q <= host_pay_tdata_i;
      beat_tid_q  <= host_pay_tid_i;
      beat_last_q <= host_pay_tlast_i;
    end
  end

  assign host_pay_tready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Row framing
  // ---------------------------------------------------------------------------

  beat_t                        wr_beat_q;
  logic                         drop_q;
  logic     [PendingCountW-1:0] pending_q;
  logic     [PendingCountW-1:0] ready_rows_q;
  buf_row_t                     wr_row_q;
  buf_row_t                     admit_row_q;
  buf_row_t                     release_row_q;
  logic     [  PlaceCountW-1:0] places_q;

  logic                         own_beat;
  logic                         first_beat;
  logic                         start_ok;
  logic                         keep;
  logic                         refuse_row;
  logic                         row_written;

  // Count beats of the engine's tenant, and drop a row whose first beat finds
  // every pending row held
  assign own_beat   = beat_valid_q && (beat_tid_q == tenant_i);
  assign first_beat = (wr_beat_q == '0);
  assign start_ok   = (pending_q != PendingCountW'(AdaPendingRows));
  assign keep       = own_beat && (first_beat ? start_ok : !drop_q);
  assign refuse_row = own_beat && first_beat && !start_ok;

  function automatic buf_row_t next_row(input buf_row_t row);
    return (row == BufRowW'(LastRow)) ? '0 : row + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_beat_q     <= '0;
      drop_q        <= 1'b0;
      pending_q     <= '0;
      ready_rows_q  <= '0;
      wr_row_q      <= '0;
      admit_row_q   <= '0;
      release_row_q <= '0;
      places_q      <= PlaceCountW'(AdaAdmittedRows);
    end else begin
      if (own_beat) begin
        wr_beat_q <= wr_beat_q + 1'b1;
        if (first_beat) begin
          drop_q <= !start_ok;
        end
      end
      if (keep && (wr_beat_q == BeatW'(LastBeat))) begin
        wr_row_q <= next_row(wr_row_q);
      end
      // Form each count for both outcomes of the late take, and pick one last
      pending_q <= take_i ? pending_q + PendingCountW'(keep && first_beat) - 1'b1 :
          pending_q + PendingCountW'(keep && first_beat);
      ready_rows_q <= take_i ? ready_rows_q + PendingCountW'(row_written) - 1'b1 :
          ready_rows_q + PendingCountW'(row_written);
      if (take_i) begin
        admit_row_q <= next_row(admit_row_q);
      end
      if (release_i) begin
        release_row_q <= next_row(release_row_q);
      end
      places_q <= take_i ? places_q + PlaceCountW'(release_i) - 1'b1 :
          places_q + PlaceCountW'(release_i);
    end
  end

  assign row_ready_o  = (ready_rows_q != '0);
  assign place_free_o = (places_q != '0);
  assign admit_row_o  = admit_row_q;

  // ---------------------------------------------------------------------------
  // Norm read sequence
  // ---------------------------------------------------------------------------

  logic           norm_rd_valid_q;
  beat_t          norm_rd_beat_q;
  buf_row_t       norm_rd_row_q;
  format_e        norm_rd_format_q;
  ada_norm_beat_t norm_beat_q;

  // Read beat b of a stepped row from bank b in A + 1 + b
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_rd_valid_q <= 1'b0;
      norm_rd_beat_q  <= '0;
      norm_beat_q     <= '0;
    end else begin
      if (take_step_i) begin
        norm_rd_valid_q <= 1'b1;
        norm_rd_beat_q  <= '0;
      end else if (norm_rd_valid_q) begin
        norm_rd_valid_q <= (norm_rd_beat_q != BeatW'(LastBeat));
        norm_rd_beat_q  <= norm_rd_beat_q + 1'b1;
      end
      norm_beat_q <= '{valid: norm_rd_valid_q, beat: norm_rd_beat_q, format: norm_rd_format_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_step_i) begin
      norm_rd_row_q    <= admit_row_q;
      norm_rd_format_q <= take_format_i;
    end
  end

  assign norm_beat_o = norm_beat_q;

  // ---------------------------------------------------------------------------
  // Beat banks
  // ---------------------------------------------------------------------------

  beat_t grad_beat_q;
  logic [BeatsPerRow-1:0] norm_read;
  logic [BeatsPerRow-1:0] grad_read;
  logic [BeatsPerRow-1:0] bank_rd_req;
  buf_row_t [BeatsPerRow-1:0] bank_rd_addr;
  data_t [BeatsPerRow-1:0] bank_rd_data;
  logic [BeatsPerRow-1:0] bank_wr_req;
  logic [BeatsPerRow-1:0] bank_wr_done;
  buf_row_t [BeatsPerRow-1:0] bank_wr_done_row;

  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_banks
    assign norm_read[bank] = norm_rd_valid_q && (norm_rd_beat_q == BeatW'(bank));
    assign grad_read[bank] = grad_rd_i.valid && (grad_rd_i.beat == BeatW'(bank));
    assign bank_rd_req[bank] = norm_read[bank] || grad_read[bank];
    assign bank_rd_addr[bank] = norm_read[bank] ? norm_rd_row_q : grad_rd_i.buf_row;
    assign bank_wr_req[bank] = keep && (wr_beat_q == BeatW'(bank));

    bzt_queued_bank #(
        .Depth     (BankRows),
        .Width     (DataW),
        .QueueDepth(AdaBankQueueDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_req_i      (bank_rd_req[bank]),
        .rd_addr_i     (bank_rd_addr[bank]),
        .rd_data_o     (bank_rd_data[bank]),
        .wr_req_i      (bank_wr_req[bank]),
        .wr_addr_i     (wr_row_q),
        .wr_data_i     (beat_data_q),
        .wr_done_o     (bank_wr_done[bank]),
        .wr_done_addr_o(bank_wr_done_row[bank])
    );

    `BZT_ASSERT(OneReadPerBank, !(norm_read[bank] && grad_read[bank]))
  end

  // A row is whole once its beat 3 is in the bank, because the earlier beats
  // reach their banks no later
  assign row_written = bank_wr_done[LastBeat];

  // Return each beat from the bank it was read from
  always_ff @(posedge clk_i) begin
    if (grad_rd_i.valid) begin
      grad_beat_q <= grad_rd_i.beat;
    end
  end

  assign norm_data_o = bank_rd_data[norm_beat_q.beat];
  assign grad_data_o = bank_rd_data[grad_beat_q];

  // ---------------------------------------------------------------------------
  // Errors and status
  // ---------------------------------------------------------------------------

  ada_err_evt_t pay_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_err_q <= '0;
    end else begin
      pay_err_q <= '0;
      if (beat_valid_q && !own_beat) begin
        pay_err_q.valid <= 1'b1;
        pay_err_q.code  <= ADA_ERR_PAY_TENANT;
      end else if (refuse_row) begin
        pay_err_q.valid <= 1'b1;
        pay_err_q.code  <= ADA_ERR_NO_PAY_CREDIT;
      end
    end
  end

  assign pay_err_o = pay_err_q;

  // Hold nothing: no beat, no partial or pending row and no admitted row
  assign idle_o = !beat_valid_q && (wr_beat_q == '0) && (pending_q == '0) &&
                  (places_q == PlaceCountW'(AdaAdmittedRows));

  logic unused_done_row;
  assign unused_done_row = ^bank_wr_done_row;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT(PendingInRange, pending_q <= PendingCountW'(AdaPendingRows))
  `BZT_ASSERT(ReadyRowsHeld, ready_rows_q <= pending_q)
  `BZT_ASSERT(PlacesInRange, places_q <= PlaceCountW'(AdaAdmittedRows))
  `BZT_ASSERT(TakeHasRow, take_i |-> row_ready_o && place_free_o)
  `BZT_ASSERT(TakeStepIsTake, take_step_i |-> take_i)
  `BZT_ASSERT(ReleaseHasRow, release_i |-> (places_q != PlaceCountW'(AdaAdmittedRows)))
  `BZT_ASSERT(NormReadsSpaced,
              take_step_i |-> (!norm_rd_valid_q || (norm_rd_beat_q == BeatW'(LastBeat))))
  `BZT_ASSERT(BeatTakenWhenReady, beat_valid_q |-> $past(ready_q))
  `BZT_ASSERT(LastBeatMarked, own_beat |-> (beat_last_q == (wr_beat_q == BeatW'(LastBeat))))
  `BZT_ASSERT(
      PayErrorsFieldsZero,
      pay_err_o.valid |-> (pay_err_o.tag == '0) && (pay_err_o.table_id == '0) && (pay_err_o.row == '0))
  `BZT_ASSERT_KNOWN(ReadyKnown, host_pay_tready_o)
  `BZT_ASSERT_KNOWN(NormValidKnown, norm_beat_o.valid)
  `BZT_ASSERT_KNOWN(PayErrValidKnown, pay_err_o.valid)
  `BZT_ASSERT_KNOWN(GradReadKnown, grad_rd_i.valid)
  `BZT_ASSERT_KNOWN(ReleaseKnown, release_i)
  `BZT_ASSERT(GradRowInRange, grad_rd_i.valid |-> (32'(grad_rd_i.buf_row) < AdaBufferRows))
  `BZT_ASSERT(RowPointersInRange, (32'(wr_row_q) < AdaBufferRows) && (32'(admit_row_q) < AdaBufferRows) &&
                                  (32'(release_row_q) < AdaBufferRows))
  `BZT_ASSERT(NormRowInRange, norm_rd_valid_q |-> (32'(norm_rd_row_q) < AdaBufferRows))
  `BZT_ASSERT_INIT(BanksCoverRows, BankRows >= AdaBufferRows)

`ifndef SYNTHESIS
  // Reference state of every buffer row, from the payload, the admissions and
  // the releases
  typedef enum logic [1:0] {
    ROW_FREE,
    ROW_FILLING,
    ROW_WHOLE,
    ROW_ADMITTED
  } row_state_e;

  row_state_e row_state_q[AdaBufferRows];
  int unsigned beats_written_q[BeatsPerRow];
  int unsigned admitted_rows;
  int unsigned pending_rows;
  int unsigned whole_rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < AdaBufferRows; row++) begin
        row_state_q[row] <= ROW_FREE;
      end
      for (int bank = 0; bank < BeatsPerRow; bank++) begin
        beats_written_q[bank] <= 0;
      end
    end else begin
      if (keep && first_beat) begin
        row_state_q[wr_row_q] <= ROW_FILLING;
      end
      if (row_written) begin
        row_state_q[bank_wr_done_row[LastBeat]] <= ROW_WHOLE;
      end
      if (take_i) begin
        row_state_q[admit_row_q] <= ROW_ADMITTED;
      end
      if (release_i) begin
        row_state_q[release_row_q] <= ROW_FREE;
      end
      for (int bank = 0; bank < BeatsPerRow; bank++) begin
        beats_written_q[bank] <= beats_written_q[bank] + 32'(bank_wr_done[bank]);
      end
    end
  end

  always_comb begin
    admitted_rows = 0;
    pending_rows = 0;
    whole_rows = 0;
    for (int row = 0; row < AdaBufferRows; row++) begin
      admitted_rows += 32'(row_state_q[row] == ROW_ADMITTED);
      pending_rows += 32'(row_state_q[row] inside {ROW_FILLING, ROW_WHOLE});
      whole_rows += 32'(row_state_q[row] == ROW_WHOLE);
    end
  end

  // Each row is filled, admitted with one update and released in turn
  `BZT_ASSERT(FillFreeRow, (keep && first_beat) |-> (row_state_q[wr_row_q] == ROW_FREE))
  `BZT_ASSERT(WholeFilledRow,
              row_written |-> (row_state_q[bank_wr_done_row[LastBeat]] == ROW_FILLING))
  `BZT_ASSERT(TakeWholeRow, take_i |-> (row_state_q[admit_row_q] == ROW_WHOLE))
  `BZT_ASSERT(ReleaseAdmittedRow, release_i |-> (row_state_q[release_row_q] == ROW_ADMITTED))
  `BZT_ASSERT(PlacesMatchRows, 32'(places_q) + admitted_rows == AdaAdmittedRows)
  `BZT_ASSERT(PendingMatchesRows, 32'(pending_q) == pending_rows)
  `BZT_ASSERT(ReadyMatchesRows, 32'(ready_rows_q) == whole_rows)
  `BZT_ASSERT(NormReadsAdmitted, norm_rd_valid_q |-> (row_state_q[norm_rd_row_q] == ROW_ADMITTED))
  `BZT_ASSERT(GradReadsAdmitted,
              grad_rd_i.valid |-> (row_state_q[grad_rd_i.buf_row] == ROW_ADMITTED))

  // Beats 0 to 2 of a row are in their banks before its beat 3
  for (genvar bank = 0; bank < LastBeat; bank++) begin : g_order_checks
    `BZT_ASSERT(EarlierBeatsWritten,
                row_written |-> (beats_written_q[bank] > beats_written_q[LastBeat]))
  end
`endif

  `BZT_COVER(PayloadRowDropped, refuse_row)
  `BZT_COVER(BufferFull, (pending_q == PendingCountW'(AdaPendingRows)) && (places_q == '0))
  `BZT_COVER(NormAndScaleRead, norm_rd_valid_q && grad_rd_i.valid)

endmodule

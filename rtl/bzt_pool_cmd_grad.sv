// Pooling engine gradient row buffer

module bzt_pool_cmd_grad
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Gradient port
    input  logic  grad_tvalid_i,
    output logic  grad_tready_o,
    input  data_t grad_tdata_i,
    input  logic  grad_tlast_i,

    // An update, and a backward bag's last entry, went to issue
    input logic update_done_i,
    input logic bag_done_i,

    // Row reads and release
    output logic                              grad_present_o,
    input  pool_grad_rd_t                     grad_rd_i,
    output data_t                             grad_data_o,
    input  logic                              grad_release_i,
    output logic          [GradRowCountW-1:0] grad_rows_o
);

  `include "bzt_assert.svh"

  localparam int unsigned RowIdxW = $clog2(GradRows);
  localparam int unsigned BufferBeats = GradRows * BeatsPerRow;
  localparam int unsigned HeldW = $clog2(BufferBeats + 1);

  typedef logic [RowIdxW-1:0] grad_row_t;

  // ---------------------------------------------------------------------------
  // Gradient input register
  // ---------------------------------------------------------------------------

  logic  ready_q;
  logic  ready_d;
  logic  in_valid_q;
  data_t in_data_q;
  logic  in_last_q;
  logic  grad_take;

  assign grad_take = grad_tvalid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= grad_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grad_take) begin
      in_data_q <= grad_tdata_i;
      in_last_q <= grad_tlast_i;
    end
  end

  assign grad_tready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Row and beat tracking
  // ---------------------------------------------------------------------------

  beat_t                                          wr_beat_q;
  grad_row_t                                      wr_row_q;
  grad_row_t                                      head_q;
  grad_row_t                                      head_d;
  logic      [        HeldW-1:0]                  held_q;
  logic      [        HeldW-1:0]                  held_d;
  logic      [GradRowCountW-1:0]                  rows_q;
  logic      [GradRowCountW-1:0]                  rows_d;
  logic      [     GradRows-1:0][BeatsPerRow-1:0] written_q;
  logic      [     GradRows-1:0][BeatsPerRow-1:0] written_d;
  grad_row_t                                      next_row_q;
  grad_row_t                                      next_row_d;
  grad_row_t                                      read_row_q;
  logic      [GradRowCountW-1:0]                  open_bags_q;
  logic      [GradRowCountW-1:0]                  open_bags_d;
  logic                                           present_q;
  logic                                           present_d;
  logic                                           row_start;
  logic      [  BeatsPerRow-1:0]                  bank_write;
  grad_row_t [  BeatsPerRow-1:0]                  bank_write_row;

  logic                                           read_open_q;
  logic                                           read_open_d;
  logic      [GradRowCountW-1:0]                  releases_held_q;
  logic      [GradRowCountW-1:0]                  releases_held_d;
  logic                                           row_free;

  // Hold back a release while an update still has beats of the head row to
  // read. This happens when a backward bag ends in an empty or refused entry
  // right behind an update, or when a later bag's release comes first.
  always_comb begin
    read_open_d = read_open_q;
    if (grad_rd_i.valid) read_open_d = grad_rd_i.beat != BeatW'(BeatsPerRow - 1);
  end

  assign row_free = (grad_release_i || (releases_held_q != '0)) &&
      !(read_open_d && (read_row_q == head_q));
  assign releases_held_d = releases_held_q + GradRowCountW'(grad_release_i) -
      GradRowCountW'(row_free);

  assign row_start = in_valid_q && (wr_beat_q == '0);
  assign head_d = row_free ? head_q + 1'b1 : head_q;

  // Count beats from the input register to the release of their row
  assign held_d = held_q + HeldW'(in_valid_q) - (row_free ? HeldW'(BeatsPerRow) : '0);
  assign rows_d = rows_q + GradRowCountW'(row_start) - GradRowCountW'(row_free);

  // The ready output is a register, so keep room for one more beat beyond
  // those under way. The beat taken this cycle only selects between the two
  // precomputed answers, to keep the port's input off the compare.
  assign ready_d = grad_take ? (32'(held_d) + 2 <= BufferBeats) : (32'(held_d) + 1 <= BufferBeats);

  // Mark beats as their writes are made, and clear the head row on release
  always_comb begin
    written_d = written_q;
    if (row_free) written_d[head_q] = '0;
    for (int bank = 0; bank < int'(BeatsPerRow); bank++) begin
      if (bank_write[bank]) written_d[bank_write_row[bank]][bank] = 1'b1;
    end
  end

  // Show the row of the next backward entry, which after a bag's last entry
  // is the next row, so the next bag need not wait for the release. While
  // every row belongs to a bag waiting for its release, the next row has no
  // place yet.
  assign next_row_d  = bag_done_i ? next_row_q + 1'b1 : next_row_q;
  assign open_bags_d = open_bags_q + GradRowCountW'(bag_done_i) - GradRowCountW'(row_free);
  assign present_d   = (written_d[next_row_d] == '1) && (32'(open_bags_d) < GradRows);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      wr_beat_q <= '0;
      wr_row_q <= '0;
      head_q <= '0;
      held_q <= '0;
      rows_q <= '0;
      written_q <= '0;
      next_row_q <= '0;
      read_row_q <= '0;
      open_bags_q <= '0;
      present_q <= 1'b0;
      read_open_q <= 1'b0;
      releases_held_q <= '0;
    end else begin
      ready_q <= ready_d;
      head_q <= head_d;
      held_q <= held_d;
      rows_q <= rows_d;
      written_q <= written_d;
      next_row_q <= next_row_d;
      open_bags_q <= open_bags_d;
      present_q <= present_d;
      if (update_done_i) read_row_q <= next_row_q;
      read_open_q <= read_open_d;
      releases_held_q <= releases_held_d;
      if (in_valid_q) begin
        wr_beat_q <= wr_beat_q + 1'b1;
        if (wr_beat_q == BeatW'(BeatsPerRow - 1)) wr_row_q <= wr_row_q + 1'b1;
      end
    end
  end

  assign grad_present_o = present_q;
  assign grad_rows_o = rows_q;

  // ---------------------------------------------------------------------------
  // Beat banks
  // ---------------------------------------------------------------------------

  logic      [BeatsPerRow-1:0] bank_read;
  logic      [BeatsPerRow-1:0] bank_in;
  data_t     [BeatsPerRow-1:0] bank_rdata;
  beat_t                       rd_beat_q;

  // Give reads the bank; a write that meets one waits in the bank's queue
  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_banks
    assign bank_read[bank] = grad_rd_i.valid && (grad_rd_i.beat == BeatW'(bank));
    assign bank_in[bank]   = in_valid_q && (wr_beat_q == BeatW'(bank));

    bzt_queued_bank #(
        .Depth     (GradRows),
        .Width     (DataW),
        .QueueDepth(BankQueueDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_req_i      (bank_read[bank]),
        .rd_addr_i     (read_row_q),
        .rd_data_o     (bank_rdata[bank]),
        .wr_req_i      (bank_in[bank]),
        .wr_addr_i     (wr_row_q),
        .wr_data_i     (in_data_q),
        .wr_done_o     (bank_write[bank]),
        .wr_done_addr_o(bank_write_row[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q <= '0;
    end else begin
      if (grad_rd_i.valid) rd_beat_q <= grad_rd_i.beat;
    end
  end

  // Return the beat straight from its bank
  assign grad_data_o = bank_rdata[rd_beat_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(GradRowsPowerOfTwo, (GradRows & (GradRows - 1)) == 0)

  // Check the gradient source: a transfer is held until it is taken, and
  // the last beat of every row carries TLAST
  `BZT_ASSERT(GradHeldUntilTaken, grad_tvalid_i && !grad_tready_o |=> grad_tvalid_i && $stable
                                  (grad_tdata_i) && $stable(grad_tlast_i))
  `BZT_ASSERT(GradLastOnFourthBeat,
              in_valid_q |-> in_last_q == (wr_beat_q == BeatW'(BeatsPerRow - 1)))

  // Keep the buffer within its rows
  `BZT_ASSERT(HeldInRange, 32'(held_q) <= BufferBeats)
  `BZT_ASSERT(RowsInRange, 32'(rows_q) <= GradRows)
  `BZT_ASSERT(RoomForTaken, ready_q |-> 32'(held_q) + 32'(in_valid_q) + 1 <= BufferBeats)

  // Issue reads only written beats of its update's row, and releases each
  // row once, after its bag's last entry
  `BZT_ASSERT(ReadWrittenBeat, grad_rd_i.valid |-> written_q[read_row_q][grad_rd_i.beat])
  `BZT_ASSERT(ReadsInOrder, grad_rd_i.valid |-> grad_rd_i.beat == (read_open_q ? $past
                            (grad_rd_i.beat) + 1'b1 : '0))
  `BZT_ASSERT(ReadsBackToBack, read_open_q |-> grad_rd_i.valid)
  `BZT_ASSERT(ReadsAfterUpdate, grad_rd_i.valid && (grad_rd_i.beat == '0) |-> $past(update_done_i))
  `BZT_ASSERT(ReleaseAfterBag,
              grad_release_i |-> (open_bags_q > releases_held_q) && (written_q[head_q] == '1))
  `BZT_ASSERT(OpenBagsInRange, 32'(open_bags_q) <= GradRows)
  `BZT_ASSERT(NextRowFollowsHead, next_row_q == head_q + grad_row_t'(open_bags_q))
  `BZT_ASSERT(UpdateWithRow,
              update_done_i |-> (written_q[next_row_q] == '1) && (32'(open_bags_q) < GradRows))
  `BZT_ASSERT(BagDoneWithRow,
              bag_done_i |-> (written_q[next_row_q] == '1) && (32'(open_bags_q) < GradRows))
  `BZT_ASSERT(PresentIsComplete, grad_present_o |-> written_q[next_row_q] == '1)

  `BZT_ASSERT_KNOWN(KnownReady, grad_tready_o)
  `BZT_ASSERT_KNOWN(KnownPresent, grad_present_o)
  `BZT_ASSERT_KNOWN(KnownRead, grad_rd_i.valid)
  `BZT_ASSERT_KNOWN(KnownRelease, grad_release_i)
  `BZT_ASSERT_KNOWN(KnownValid, grad_tvalid_i)

  `BZT_COVER(ReleaseHeldBack, releases_held_q != '0)
  `BZT_COVER(TwoReleasesHeld, 32'(releases_held_q) > 1)
  `BZT_COVER(NextBagBeforeRelease, bag_done_i && (open_bags_q != '0))

endmodule

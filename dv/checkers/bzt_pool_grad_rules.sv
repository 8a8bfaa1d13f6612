// Gradient row buffer rules

module bzt_pool_grad_rules
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter int unsigned DataCheckW = DataW,
    parameter int unsigned ReleaseBound = 3,
    localparam int unsigned RowIdxW = $clog2(GradRows)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   grad_tvalid_i,
    input logic                                   grad_tready_o,
    input data_t                                  grad_tdata_i,
    input logic                                   update_done_i,
    input logic                                   bag_done_i,
    input logic                                   grad_present_o,
    input pool_grad_rd_t                          grad_rd_i,
    input data_t                                  grad_data_o,
    input logic                                   grad_release_i,
    input logic          [   GradRowCountW-1:0]   grad_rows_o,
    input logic                                   row_free,
    input logic          [         RowIdxW-1:0]   head_q
);

  `include "bzt_rules.svh"

  // Counts wrap twice as far as the buffer holds, so that full and empty
  // differ
  localparam int unsigned CountW = RowIdxW + 1;
  localparam int unsigned BeatCountW = CountW + BeatW;
  localparam int unsigned BufferBeats = GradRows * BeatsPerRow;
  localparam int unsigned WaitW = $clog2(ReleaseBound + 2);

  typedef logic [RowIdxW-1:0] row_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [BeatCountW-1:0] beat_count_t;
  typedef logic [DataCheckW-1:0] check_data_t;

  // ---------------------------------------------------------------------------
  // Beats taken on the port, backward bags done, releases and rows freed
  // ---------------------------------------------------------------------------

  beat_count_t port_beats_q;
  count_t      started_q;
  logic        start_pending_q;
  count_t      bags_q;
  count_t      releases_q;
  count_t      freed_q;
  logic        grad_take;
  row_idx_t    port_row;
  row_idx_t    freed_row;
  row_idx_t    bag_row;
  count_t      rows_full;
  check_data_t data_q [GradRows][BeatsPerRow];

  assign grad_take = grad_tvalid_i && grad_tready_o;
  assign port_row  = row_idx_t'(port_beats_q >> BeatW);
  assign freed_row = row_idx_t'(freed_q);
  assign bag_row   = row_idx_t'(bags_q);
  assign rows_full = count_t'(port_beats_q >> BeatW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_beats_q    <= '0;
      started_q       <= '0;
      start_pending_q <= 1'b0;
      bags_q          <= '0;
      releases_q      <= '0;
      freed_q         <= '0;
    end else begin
      start_pending_q <= grad_take && (beat_t'(port_beats_q) == '0);
      if (grad_take) begin
        port_beats_q <= port_beats_q + 1'b1;
        if (beat_t'(port_beats_q) == '0) started_q <= started_q + 1'b1;
      end
      if (bag_done_i) bags_q <= bags_q + 1'b1;
      if (grad_release_i) releases_q <= releases_q + 1'b1;
      if (row_free) freed_q <= freed_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grad_take) data_q[port_row][beat_t'(port_beats_q)] <= grad_tdata_i[DataCheckW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Payload reads of the last update
  // ---------------------------------------------------------------------------

  row_idx_t                read_row_q;
  logic [BeatsPerRow-1:0] read_beats_q;
  logic [BeatsPerRow-1:0] read_beats;
  logic                    read_valid_q;
  beat_t                   read_beat_q;
  row_idx_t                read_data_row_q;
  check_data_t             read_expect;

  assign read_expect = data_q[read_data_row_q][read_beat_q];

  always_comb begin
    read_beats = read_beats_q;
    if (grad_rd_i.valid) read_beats[grad_rd_i.beat] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q   <= '0;
      read_beats_q <= '1;
      read_valid_q    <= 1'b0;
      read_beat_q     <= '0;
      read_data_row_q <= '0;
    end else begin
      read_beats_q <= read_beats;
      if (update_done_i) begin
        read_row_q   <= bag_row;
        read_beats_q <= '0;
      end
      read_valid_q    <= grad_rd_i.valid;
      read_beat_q     <= grad_rd_i.beat;
      read_data_row_q <= read_row_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles a release waits for its row to be freed
  // ---------------------------------------------------------------------------

  count_t           releases_open;
  logic [WaitW-1:0] wait_q;

  assign releases_open = releases_q + count_t'(grad_release_i) - freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((releases_open != '0) && !row_free) begin
      if (wait_q <= WaitW'(ReleaseBound)) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // The buffer takes no beat beyond its rows and reports the rows begun
  `BZT_RULE(PoolGradRoom, 32'(beat_count_t'(port_beats_q - (beat_count_t'(freed_q) << BeatW))) <= BufferBeats)
  `BZT_RULE(PoolGradRowsReported,
            32'(grad_rows_o) == 32'(count_t'(started_q - count_t'(start_pending_q) - freed_q)))

  // A backward entry goes ahead only with its bag's row whole on the port
  `BZT_RULE(PoolGradPresentWhole, !grad_present_o ||
                                  ((rows_full != bags_q) && (32'(count_t'(bags_q - freed_q)) < GradRows)))
  `BZT_RULE(PoolGradTakenPresent, !(update_done_i || bag_done_i) || grad_present_o)
  `BZT_RULE(PoolGradReleaseForBag, !grad_release_i || (releases_q != bags_q))

  // Each row is freed once, in order, after a release, after its bag's last
  // entry and after the last payload read from it, and within the bound of a
  // release
  `BZT_RULE(PoolGradFreeInOrder, !row_free || (head_q == freed_row))
  `BZT_RULE(PoolGradFreeAfterRelease, !row_free || (releases_open != '0))
  `BZT_RULE(PoolGradFreeAfterBag, !row_free || (bags_q != freed_q))
  `BZT_RULE(PoolGradFreeAfterReads, !row_free ||
                                    (((read_row_q != freed_row) || (read_beats == '1)) &&
                                     !(update_done_i && (bag_row == freed_row))))
  `BZT_RULE(PoolGradFreeWithin, 32'(wait_q) <= ReleaseBound)

  // A payload read returns the beat that the port gave its row
  `BZT_RULE(PoolGradReadData, !read_valid_q || (grad_data_o[DataCheckW-1:0] == read_expect))

endmodule

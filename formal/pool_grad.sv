// Gradient row buffer proof harness

module bzt_pool_grad_formal
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  grad_valid_any,
    input data_t grad_data_any,
    input logic  update_any,
    input logic  bag_any,
    input logic  release_any
);

  localparam int unsigned RowIdxW = $clog2(GradRows);
  localparam int unsigned CountW = RowIdxW + 1;
  localparam int unsigned ReleaseBound = 3;

  typedef logic [RowIdxW-1:0] row_idx_t;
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
  // Gradient source: a beat is held until taken, TLAST on every fourth beat
  // ---------------------------------------------------------------------------

  logic     grad_ready;
  logic     grad_last;
  logic     source_wait_q;
  logic [1:0] source_data_q;
  beat_t    source_beat_q;

  assign grad_last = source_beat_q == beat_t'(BeatsPerRow - 1);

  always_comb begin
    if (source_wait_q) assume (grad_valid_any && (grad_data_any[1:0] == source_data_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_wait_q <= 1'b0;
      source_data_q <= '0;
      source_beat_q <= '0;
    end else begin
      source_wait_q <= grad_valid_any && !grad_ready;
      source_data_q <= grad_data_any[1:0];
      if (grad_valid_any && grad_ready) source_beat_q <= source_beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: backward entries only with the row present, four reads after each
  // update with the next update taken in the cycle of the last read at the
  // earliest, and a release only for a bag already done
  // ---------------------------------------------------------------------------

  logic          present;
  logic          update;
  logic          bag;
  logic          release_pulse;
  logic [2:0]    read_count_q;
  pool_grad_rd_t read;

  assign update        = update_any && !init_q;
  assign bag           = bag_any && !init_q;
  assign release_pulse = release_any && !init_q;

  always_comb begin
    read       = '0;
    read.valid = read_count_q != '0;
    read.beat  = beat_t'(3'd4 - read_count_q);
    if (update || bag) assume (present);
    if (update) assume (read_count_q <= 3'd1);
    if (release_pulse) assume (u_grad.u_rules.releases_q != u_grad.u_rules.bags_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
    end else if (update) begin
      read_count_q <= 3'd4;
    end else if (read_count_q != '0) begin
      read_count_q <= read_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  data_t                     grad_data;
  logic  [GradRowCountW-1:0] grad_rows;

  bzt_pool_cmd_grad u_grad (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grad_tvalid_i (grad_valid_any),
      .grad_tready_o (grad_ready),
      .grad_tdata_i  (grad_data_any),
      .grad_tlast_i  (grad_last),
      .update_done_i (update),
      .bag_done_i    (bag),
      .grad_present_o(present),
      .grad_rd_i     (read),
      .grad_data_o   (grad_data),
      .grad_release_i(release_pulse),
      .grad_rows_o   (grad_rows)
  );

  // ---------------------------------------------------------------------------
  // Harness invariants
  // ---------------------------------------------------------------------------

  logic [4:0] port_beats;
  count_t     freed;
  count_t     bags;
  count_t     releases;
  count_t     rows_full;
  count_t     started;
  row_idx_t   freed_row;
  row_idx_t   read_row;
  logic [4:0] in_buffer;
  logic [GradRows-1:0][BeatsPerRow-1:0] taken;
  logic [GradRows-1:0][BeatsPerRow-1:0] pending;
  logic [BeatsPerRow-1:0][1:0] queue_count;
  row_idx_t [BeatsPerRow-1:0] queue_row;
  logic [BeatsPerRow-1:0][1:0] queue_data;
  logic [1:0] bank_data [BeatsPerRow][GradRows];
  logic [1:0] bank_rdata [BeatsPerRow];
  logic [1:0] hold_left;

  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_bank_view
    for (genvar row = 0; row < GradRows; row++) begin : g_rows
      assign bank_data[bank][row] = u_grad.g_banks[bank].u_bank.u_ram.g_flops.mem_q[row][1:0];
    end
    assign bank_rdata[bank]  = u_grad.g_banks[bank].u_bank.u_ram.g_flops.rdata_q[1:0];
    assign queue_count[bank] = u_grad.g_banks[bank].u_bank.queue_count_q;
    assign queue_row[bank]   = u_grad.g_banks[bank].u_bank.queue_q[0].addr;
    assign queue_data[bank]  = u_grad.g_banks[bank].u_bank.queue_q[0].data[1:0];
  end

  // Beats of the rows not yet freed, taken on the port, and those still on
  // their way to their bank
  always_comb begin
    port_beats = u_grad.u_rules.port_beats_q;
    freed      = u_grad.u_rules.freed_q;
    bags       = u_grad.u_rules.bags_q;
    releases   = u_grad.u_rules.releases_q;
    rows_full  = count_t'(port_beats >> 2);
    started    = u_grad.u_rules.started_q;
    freed_row  = row_idx_t'(freed);
    read_row   = u_grad.u_rules.read_row_q;
    in_buffer  = port_beats - {freed, 2'b00};
    for (int row = 0; row < GradRows; row++) begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        taken[row][beat] = 5'({row_idx_t'(row_idx_t'(row) - freed_row), beat_t'(beat)}) < in_buffer;
        pending[row][beat] = (u_grad.in_valid_q && (u_grad.wr_row_q == row_idx_t'(row)) &&
                              (u_grad.wr_beat_q == beat_t'(beat))) ||
                             ((queue_count[beat] != '0) && (queue_row[beat] == row_idx_t'(row)));
      end
    end
    hold_left = ((read_row == freed_row) && (read_count_q >= 3'd2)) ? 2'(read_count_q - 3'd1) : 2'd0;
  end

  always_comb begin
    if (rst_ni) begin
      // Write position, head, counts and pointers follow the port, the bags
      // and the releases
      assert ({u_grad.wr_row_q, u_grad.wr_beat_q} + 4'(u_grad.in_valid_q) == port_beats[3:0]);
      assert (u_grad.head_q == freed_row);
      assert (u_grad.held_q == in_buffer - 5'(u_grad.in_valid_q));
      assert (in_buffer <= 5'd16);
      if (u_grad.ready_q) assert (32'(u_grad.held_q) + 32'(u_grad.in_valid_q) + 1 <= 16);
      assert (32'(count_t'(releases - freed)) + 32'(count_t'(bags - releases)) +
              32'(count_t'(rows_full - bags)) + 32'(count_t'(started - rows_full)) <= 4);
      assert (count_t'(started - rows_full) == count_t'(port_beats[1:0] != '0));
      assert (u_grad.open_bags_q == 3'(count_t'(bags - freed)));
      assert (u_grad.releases_held_q == 3'(count_t'(releases - freed)));
      assert (u_grad.next_row_q == row_idx_t'(bags));
      assert (u_grad.present_q == ((u_grad.written_q[u_grad.next_row_q] == '1) &&
                                   (32'(u_grad.open_bags_q) < GradRows)));

      // Reads follow the last update
      assert (u_grad.read_row_q == read_row);
      assert (u_grad.read_open_q == ((read_count_q != '0) && (read_count_q != 3'd4)));
      assert (read_count_q <= 3'd4);
      assert (u_grad.u_rules.read_beats_q == ((read_count_q == 3'd4) ? 4'b0000 :
                                              (read_count_q == 3'd3) ? 4'b0001 :
                                              (read_count_q == 3'd2) ? 4'b0011 :
                                              (read_count_q == 3'd1) ? 4'b0111 : 4'b1111));
      if (read_count_q != '0) begin
        assert (u_grad.written_q[read_row] == '1);
      end
      if (u_grad.u_rules.read_valid_q) begin
        assert (u_grad.rd_beat_q == u_grad.u_rules.read_beat_q);
        assert (bank_rdata[u_grad.u_rules.read_beat_q] == u_grad.u_rules.read_expect);
      end

      // A release waits only while an update reads the head row
      if (u_grad.u_rules.wait_q != '0) begin
        assert ((releases != freed) && (32'(u_grad.u_rules.wait_q) + 32'(hold_left) <= ReleaseBound));
      end

      // A write waits in a bank queue only in the cycle after a read of its
      // bank, and no write for the bank follows it
      for (int bank = 0; bank < BeatsPerRow; bank++) begin
        assert (queue_count[bank] <= 2'd1);
        if (queue_count[bank] != '0) begin
          assert (u_grad.u_rules.read_valid_q && (u_grad.u_rules.read_beat_q == beat_t'(bank)));
          assert (u_grad.wr_beat_q == beat_t'(bank + 1));
          assert (taken[queue_row[bank]][bank]);
          assert (queue_data[bank] == u_grad.u_rules.data_q[queue_row[bank]][bank]);
        end
      end
      if (u_grad.in_valid_q) begin
        assert (u_grad.in_data_q[1:0] == u_grad.u_rules.data_q[u_grad.wr_row_q][u_grad.wr_beat_q]);
      end

      // Every beat written holds the port's data, and a beat is marked written
      // exactly when it was taken and is no longer on its way
      for (int row = 0; row < GradRows; row++) begin
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          assert (u_grad.written_q[row][beat] == (taken[row][beat] && !pending[row][beat]));
          if (pending[row][beat]) assert (taken[row][beat]);
          if (u_grad.written_q[row][beat]) begin
            assert (bank_data[beat][row] == u_grad.u_rules.data_q[row][beat]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      cover (u_grad.row_free && (in_buffer == 5'd16));
      cover (u_grad.in_valid_q && (u_grad.wr_row_q == '0) && port_beats[4]);
      cover (u_grad.u_rules.wait_q == 2'(ReleaseBound));
      cover (queue_count != '0);
      cover (u_grad.releases_held_q > 3'd1);
      cover (bag && (u_grad.open_bags_q != '0));
    end
  end

endmodule

bind bzt_pool_cmd_grad bzt_pool_grad_rules #(
    .DataCheckW  (2),
    .ReleaseBound(3)
) u_rules (
    `include "bzt_pool_grad_ports.svh"
);

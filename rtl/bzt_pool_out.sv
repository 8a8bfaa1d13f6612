// Pooling output queue

module bzt_pool_out
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Results from mac, credits back to rob
    input  pool_result_t result_i,
    output logic         out_free_o,

    // Output port
    output logic           out_tvalid_o,
    input  logic           out_tready_i,
    output data_t          out_tdata_o,
    output logic           out_tlast_o,
    output pool_out_user_t out_tuser_o,

    // Bag counters
    output logic ctr_fwd_bag_o,
    output logic ctr_bwd_bag_o,
    output logic ctr_err_bag_o
);

  `include "bzt_assert.svh"

  // The output register holds the queue's oldest beat
  localparam int unsigned FifoDepth = OutQueueBeats - 1;
  localparam int unsigned FifoIdxW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef logic [FifoIdxW-1:0] fifo_idx_t;

  typedef struct packed {
    logic           last;
    pool_out_user_t user;
    data_t          data;
  } out_beat_t;

  // Round to the bag's format, or pass FP32 elements as they are
  data_t rounded;

  for (genvar lane = 0; lane < PoolLanes; lane++) begin : g_lane
    bf16_t narrow;

    bzt_fp_narrow u_narrow (
        .value_i(result_i.lanes[lane]),
        .value_o(narrow)
    );

    // Chunk k of the beat is BF16 element k, or half of FP32 element k / 2
    assign rounded[lane*Bf16W+:Bf16W] = (result_i.format == FMT_BF16) ? narrow :
                                        result_i.lanes[lane/2][(lane%2)*Bf16W+:Bf16W];
  end

  // Register the rounded beat
  logic      stage_valid_q;
  out_beat_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= result_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_i.valid) begin
      stage_q.last <= (result_i.direction == DIR_BACKWARD) ||
                      (result_i.beat == beat_t'(BeatsPerRow - 1));
      stage_q.user <= '{
          bag_id: result_i.bag_id,
          direction: result_i.direction,
          status: result_i.status
      };
      stage_q.data <= (result_i.direction == DIR_BACKWARD) ? '0 : rounded;
    end
  end

  // Queue behind the output register
  logic                       out_valid_q;
  out_beat_t                  out_q;
  out_beat_t [ FifoDepth-1:0] fifo_q;
  fifo_idx_t                  read_q;
  fifo_idx_t                  write_q;
  logic      [FifoCountW-1:0] count_q;
  logic                       give;
  logic                       out_load;
  logic                       pop;
  logic                       push;

  assign give     = out_valid_q && out_tready_i;
  assign out_load = !out_valid_q || out_tready_i;
  assign pop      = out_load && (count_q != '0);
  assign push     = stage_valid_q && !(out_load && (count_q == '0));

  // Select the oldest entry. The index never passes the last entry.
  out_beat_t fifo_head;

  always_comb begin
    fifo_head = '0;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (read_q == fifo_idx_t'(entry)) begin
        fifo_head = fifo_q[entry];
      end
    end
  end

  // Step a ring index, wrapping at the queue depth
  function automatic fifo_idx_t next_index(fifo_idx_t index);
    next_index = (index == fifo_idx_t'(FifoDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      read_q      <= '0;
      write_q     <= '0;
      count_q     <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= (count_q != '0) || stage_valid_q;
      end
      if (pop) begin
        read_q <= next_index(read_q);
      end
      if (push) begin
        write_q <= next_index(write_q);
      end
      count_q <= count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= (count_q != '0) ? fifo_head : stage_q;
    end
    if (push) begin
      fifo_q[write_q] <= stage_q;
    end
  end

  assign out_tvalid_o = out_valid_q;
  assign out_tdata_o  = out_q.data;
  assign out_tlast_o  = out_q.last;
  assign out_tuser_o  = out_q.user;

  // Return a credit and count a bag for every beat that leaves
  logic free_q;
  logic fwd_bag_q;
  logic bwd_bag_q;
  logic err_bag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= 1'b0;
      fwd_bag_q <= 1'b0;
      bwd_bag_q <= 1'b0;
      err_bag_q <= 1'b0;
    end else begin
      free_q    <= give;
      fwd_bag_q <= give && out_q.last && (out_q.user.direction == DIR_FORWARD);
      bwd_bag_q <= give && out_q.last && (out_q.user.direction == DIR_BACKWARD);
      err_bag_q <= give && out_q.last && (out_q.user.status != ST_OKAY);
    end
  end

  assign out_free_o    = free_q;
  assign ctr_fwd_bag_o = fwd_bag_q;
  assign ctr_bwd_bag_o = bwd_bag_q;
  assign ctr_err_bag_o = err_bag_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned HeldW = $clog2(OutQueueBeats + 2);

  logic      [HeldW-1:0] held;
  out_beat_t             out_port;
  logic                  backward_result;

  assign held = HeldW'(count_q) + HeldW'(out_valid_q) + HeldW'(stage_valid_q);
  assign out_port = '{last: out_tlast_o, user: out_tuser_o, data: out_tdata_o};
  assign backward_result = result_i.valid && (result_i.direction == DIR_BACKWARD);

  // Credits keep every beat in the queue, which never refuses one
  `BZT_ASSERT(QueueNoOverflow, !(push && !pop && (count_q == FifoCountW'(FifoDepth))))
  `BZT_ASSERT(HeldWithinCredits, held <= HeldW'(OutQueueBeats))
  `BZT_ASSERT(IndexInRange, (32'(read_q) < FifoDepth) && (32'(write_q) < FifoDepth))
  `BZT_ASSERT(CountMatchesPointers,
              (count_q == '0) == (read_q == write_q) || (count_q == FifoCountW'(FifoDepth)))

  // The presented beat stays until it is taken
  `BZT_ASSERT(OutHeld, out_tvalid_o && !out_tready_i |=> out_tvalid_o && $stable(out_port))

  // Backward bags give one beat of zero lanes
  `BZT_ASSERT(BackwardZero, backward_result |-> (result_i.lanes == '0) && (result_i.beat == '0))
  `BZT_ASSERT(FreeFollowsBeat, out_free_o == $past(give))

  `BZT_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `BZT_ASSERT(ResultKnown, result_i.valid |-> !$isunknown(result_i))
  `BZT_ASSERT_KNOWN(ReadyKnown, out_tready_i)
  `BZT_ASSERT_KNOWN(ValidKnown, out_tvalid_o)
  `BZT_ASSERT(OutKnown, out_tvalid_o |-> !$isunknown(out_port))

  `BZT_COVER(QueueFull, count_q == FifoCountW'(FifoDepth))
  `BZT_COVER(StallWithResult, out_tvalid_o && !out_tready_i && stage_valid_q)
`endif

endmodule

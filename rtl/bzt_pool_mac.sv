// Pooling multiply-accumulate

module bzt_pool_mac
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_pool_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  pool_drain_t  drain_i,
    output pool_result_t result_o
);

  `include "bzt_assert.svh"

  localparam int unsigned AddStages = 2;
  localparam int unsigned ManW = Fp32ManW;

  // Fields of a beat that travel beside the lanes
  typedef struct packed {
    beat_t      beat;
    logic       has_data;
    format_e    format;
    direction_e direction;
    logic       first;
    logic       last;
    bag_id_t    bag_id;
    status_e    status;
  } beat_info_t;

  beat_info_t drain_info;

  assign drain_info = '{
          beat: drain_i.beat,
          has_data: drain_i.has_data,
          format: drain_i.format,
          direction: drain_i.direction,
          first: drain_i.first,
          last: drain_i.last,
          bag_id: drain_i.bag_id,
          status: drain_i.status
      };

  // Carry the fields through the multiply and the two add stages
  localparam int unsigned PipeStages = MulLatency + AddStages;

  logic       [PipeStages:0] pipe_valid;
  beat_info_t [PipeStages:0] pipe_info;
  logic       [PipeStages:1] pipe_valid_q;
  beat_info_t [PipeStages:1] pipe_info_q;

  assign pipe_valid[0] = drain_i.valid;
  assign pipe_info[0]  = drain_info;

  for (genvar stage = 1; stage <= PipeStages; stage++) begin : g_pipe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_valid_q[stage] <= 1'b0;
      end else begin
        pipe_valid_q[stage] <= pipe_valid[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pipe_valid[stage-1]) begin
        pipe_info_q[stage] <= pipe_info[stage-1];
      end
    end

    assign pipe_valid[stage] = pipe_valid_q[stage];
    assign pipe_info[stage]  = pipe_info_q[stage];
  end

  // Stage names: operand pick, products and add operands, rounding add
  logic       pick_valid;
  beat_t      pick_beat;
  logic       pick_first;
  logic       add_valid;
  logic       add_has_data;
  logic       sum_valid;
  beat_info_t sum_info;

  assign pick_valid = pipe_valid[MulLatency-1];
  assign pick_beat = pipe_info[MulLatency-1].beat;
  assign pick_first = pipe_info[MulLatency-1].first;
  assign add_valid = pipe_valid[MulLatency];
  assign add_has_data = pipe_info[MulLatency].has_data;
  assign sum_valid = pipe_valid[PipeStages];
  assign sum_info = pipe_info[PipeStages];

  // Pick the other operand of each add a cycle ahead: +0.0 on the first slot
  // of a bag, accumulator k otherwise. The register keeps the wide select off
  // the first adder stage. Accumulator k was written at the end of the cycle
  // before, by the beat of the slot four cycles ahead.
  lanes_t                   partial_q;
  lanes_t [BeatsPerRow-1:0] acc_q;

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      partial_q <= pick_first ? '0 : acc_q[pick_beat];
    end
  end

  // Lanes: multiply by the weight, then add into accumulator k
  logic   [PoolLanes-1:0] mul_valid;
  lanes_t                 sums;

  for (genvar lane = 0; lane < PoolLanes; lane++) begin : g_lane
    fp32_t element;
    fp32_t product;

    // Widen BF16 elements exactly. Lanes above 15 carry BF16 elements only.
    if (lane < Fp32PerBeat) begin : g_both
      assign element = (drain_i.format == FMT_BF16) ?
                       {drain_i.data[lane*Bf16W+:Bf16W], {Bf16W{1'b0}}} :
                       drain_i.data[lane*Fp32W+:Fp32W];
    end else begin : g_bf16
      assign element = {drain_i.data[lane*Bf16W+:Bf16W], {Bf16W{1'b0}}};
    end

    // A beat without data has no product, and the lane gives -0.0 in its
    // place, which leaves any sum unchanged
    bzt_fp_mul u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (drain_i.valid && drain_i.has_data),
        .a_i      (element),
        .b_i      (drain_i.weight),
        .valid_o  (mul_valid[lane]),
        .product_o(product)
    );

    bzt_fp_add #(
        .ManW       (ManW),
        .NarrowRound(1'b0)
    ) u_add (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  ({pipe_valid[MulLatency+1], add_valid}),
        .narrow_i(1'b0),
        .a_i     (partial_q[lane]),
        .b_i     (product),
        .sum_o   (sums[lane])
    );
  end

  // Write accumulator k at the end of the rounding cycle
  always_ff @(posedge clk_i) begin
    if (sum_valid) begin
      acc_q[sum_info.beat] <= sums;
    end
  end

  // Hand the finished beats of a bag's last slot to out, one for a backward
  // bag with zero lanes
  logic         result_take;
  logic         result_valid_q;
  pool_result_t result_q;


  assign result_take = sum_valid && sum_info.last &&
                       ((sum_info.direction == DIR_FORWARD) || (sum_info.beat == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_take) begin
      result_q <= '{
          valid: 1'b1,
          beat: sum_info.beat,
          format: sum_info.format,
          direction: sum_info.direction,
          bag_id: sum_info.bag_id,
          status: sum_info.status,
          lanes: (sum_info.direction == DIR_FORWARD) ? sums : '0
      };
    end
  end

  always_comb begin
    result_o       = result_q;
    result_o.valid = result_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  beat_t             last_beat;
  beat_t             prev_beat_q;
  logic  [Fp32W+4:0] prev_fields_q;
  logic  [Fp32W+4:0] slot_fields;
  logic              beat_follows;
  logic              slot_steady;
  logic              add_ahead;
  logic              sum_ahead;
  logic              bag_result;
  logic              in_bag_q;

  assign last_beat = beat_t'(BeatsPerRow - 1);
  assign slot_fields = {
    drain_i.first, drain_i.last, drain_i.has_data, drain_i.weight, drain_i.format, drain_i.direction
  };

  always_ff @(posedge clk_i) begin
    prev_beat_q   <= drain_i.beat;
    prev_fields_q <= slot_fields;
  end

  assign beat_follows = drain_i.valid && (drain_i.beat == prev_beat_q + 1'b1);
  assign slot_steady = (slot_fields == prev_fields_q);
  assign add_ahead = add_valid && (pipe_info[MulLatency].beat == pick_beat) ||
                     pipe_valid[MulLatency+1] && (pipe_info[MulLatency+1].beat == pick_beat);
  assign sum_ahead = sum_valid && (sum_info.beat == pick_beat);
  assign bag_result = drain_i.valid && drain_i.last &&
                      ((drain_i.direction == DIR_FORWARD) || (drain_i.beat == '0));

  // Track bag framing: a slot is first exactly when the slot before was last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bag_q <= 1'b0;
    end else if (drain_i.valid && (drain_i.beat == '0)) begin
      in_bag_q <= !drain_i.last;
    end
  end

  // Drain beats come four in a row from beat 0, so that an add into an
  // accumulator always finds the previous sum written
  `BZT_ASSERT(BeatsInRow, drain_i.valid && (drain_i.beat != last_beat) |=> beat_follows)
  `BZT_ASSERT(SlotStartsAtZero, drain_i.valid && !$past(drain_i.valid) |-> drain_i.beat == '0)
  `BZT_ASSERT(SlotFieldsSteady, drain_i.valid && (drain_i.beat != '0) |-> slot_steady)
  `BZT_ASSERT(AccumulatorReady, pick_valid && !pick_first |-> !add_ahead && !sum_ahead)
  `BZT_ASSERT(BagFramed, drain_i.valid && (drain_i.beat == '0) |-> drain_i.first == !in_bag_q)

  // Every lane's product is valid exactly for a data beat, and an empty
  // first slot gives +0.0 in every lane
  `BZT_ASSERT(ProductValidMatches, mul_valid == {PoolLanes{add_valid && add_has_data}})
  `BZT_ASSERT(EmptyFirstIsZero, sum_valid && sum_info.first && !sum_info.has_data |-> sums == '0)

  `BZT_ASSERT_KNOWN(DrainValidKnown, drain_i.valid)
  `BZT_ASSERT(DrainFieldsKnown, drain_i.valid |-> !$isunknown({drain_info, drain_i.weight}))
  `BZT_ASSERT(DrainDataKnown, drain_i.valid && drain_i.has_data |-> !$isunknown(drain_i.data))
  `BZT_ASSERT_KNOWN(ResultValidKnown, result_o.valid)
  `BZT_ASSERT(ResultKnown, result_o.valid |-> !$isunknown(result_o))
  `BZT_ASSERT(ResultLatency, bag_result |-> ##MacLatency result_o.valid)
  `BZT_ASSERT_INIT(LatencyMatches, MacLatency == MulLatency + AddStages + 1)
  `BZT_ASSERT_INIT(LoopCloses, AddLatency == AddStages + 1 && AddLatency < SlotCycles)
`endif

endmodule

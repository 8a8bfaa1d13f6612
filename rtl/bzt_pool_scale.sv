// Backward payload scaling

module bzt_pool_scale
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  pool_scale_t scale_i,
    input  data_t       grad_data_i,
    output pool_beat_t  beat_o
);

  `include "bzt_assert.svh"

  typedef struct packed {
    beat_t   beat;
    format_e format;
  } meta_t;

  // Hold the command for the gradient beat, which comes one cycle later
  logic  op_valid_q;
  meta_t op_meta_q;
  fp32_t op_weight_q;
  logic  op_bf16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= scale_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_i.valid) begin
      op_meta_q   <= '{beat: scale_i.beat, format: scale_i.format};
      op_weight_q <= scale_i.weight;
    end
  end

  assign op_bf16 = (op_meta_q.format == FMT_BF16);

  // Carry the beat's fields beside the multiply lanes
  logic  [MulLatency-1:0] meta_valid_q;
  meta_t [MulLatency-1:0] meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[MulLatency-2:0], op_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      meta_q[0] <= op_meta_q;
    end
    for (int stage = 1; stage < MulLatency; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Multiply every element by the weight, BF16 elements widened exactly.
  // Lanes above the FP32 element count run only for BF16 beats.
  fp32_t [PoolLanes-1:0] product;
  bf16_t [PoolLanes-1:0] narrow;
  logic  [PoolLanes-1:0] lane_valid;

  for (genvar lane = 0; lane < PoolLanes; lane++) begin : g_lane
    fp32_t element;
    logic  lane_in_valid;

    if (lane < Fp32PerBeat) begin : g_shared
      assign element = op_bf16 ? {grad_data_i[lane*Bf16W+:Bf16W], {Bf16W{1'b0}}} :
                                 grad_data_i[lane*Fp32W+:Fp32W];
      assign lane_in_valid = op_valid_q;
    end else begin : g_bf16_only
      assign element = {grad_data_i[lane*Bf16W+:Bf16W], {Bf16W{1'b0}}};
      assign lane_in_valid = op_valid_q && op_bf16;
    end

    bzt_fp_mul u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (lane_in_valid),
        .a_i      (op_weight_q),
        .b_i      (element),
        .valid_o  (lane_valid[lane]),
        .product_o(product[lane])
    );

    bzt_fp_narrow u_narrow (
        .value_i(product[lane]),
        .value_o(narrow[lane])
    );
  end

  // Register the payload beat in the bag's format
  localparam int unsigned Last = MulLatency - 1;

  logic  out_valid_q;
  beat_t out_beat_q;
  data_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= meta_valid_q[Last];
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_valid_q[Last]) begin
      out_beat_q <= meta_q[Last].beat;
      out_data_q <= (meta_q[Last].format == FMT_BF16) ? data_t'(narrow) :
                                                        data_t'(product[Fp32PerBeat-1:0]);
    end
  end

  always_comb begin
    beat_o       = '0;
    beat_o.valid = out_valid_q;
    beat_o.beat  = out_beat_q;
    beat_o.data  = out_data_q;
  end

  `BZT_ASSERT_KNOWN(ScaleValidKnown, scale_i.valid)
  `BZT_ASSERT_KNOWN(BeatValidKnown, beat_o.valid)
  `BZT_ASSERT(ScaleFieldsKnown, scale_i.valid |-> !$isunknown(scale_i))
  `BZT_ASSERT(GradDataKnown, op_valid_q |-> !$isunknown(grad_data_i))
  `BZT_ASSERT(
      LanesInStep,
      meta_valid_q[Last] |-> (&lane_valid[Fp32PerBeat-1:0]) && ((meta_q[Last].format == FMT_BF16) == (&lane_valid[PoolLanes-1:Fp32PerBeat])))
  `BZT_ASSERT(LanesIdle, !meta_valid_q[Last] |-> (lane_valid == '0))
  `BZT_ASSERT(BeatLatency, scale_i.valid |-> ##ScaleLatency beat_o.valid)
  `BZT_ASSERT(NoBeatWithoutCommand, !scale_i.valid |-> ##ScaleLatency !beat_o.valid)
  `BZT_ASSERT_INIT(LatencySplit, ScaleLatency == MulLatency + 2 && MulLatency >= 2)

endmodule

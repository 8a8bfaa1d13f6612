// Adagrad gradient norm

module bzt_ada_norm
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  ada_norm_beat_t norm_beat_i,
    input  data_t          norm_data_i,
    output ada_g_t         g_o
);

  `include "bzt_assert.svh"

  localparam int unsigned ManW = Fp32ManW;
  localparam int unsigned NodeCount = 2 * AdaLanes - 1;
  localparam int unsigned RootNode = NodeCount - 1;
  localparam beat_t LastBeat = beat_t'(BeatsPerRow - 1);

  // Beat stages: squares, then the tree inside the beat
  localparam int unsigned BeatStages = AdaMulLatency + BeatTreeLevels * AdaAddLatency;

  // Row stages after a beat's sum, for the odd beats: the pair add, the final
  // add of beat 3, then the register that feeds the scale to G
  localparam int unsigned PairStage = 0;
  localparam int unsigned FinalStage = PairStage + AdaAddLatency;
  localparam int unsigned ScaleStage = FinalStage + AdaAddLatency;

  localparam int unsigned NormLatency = AdmitToG - AdmitToNormBeat;

  typedef struct packed {
    beat_t   beat;
    format_e format;
  } beat_info_t;

  // Carry the beat index and format beside the lanes
  logic       [BeatStages:0] pipe_valid;
  beat_info_t [BeatStages:0] pipe_info;
  logic       [BeatStages:1] pipe_valid_q;
  beat_info_t [BeatStages:1] pipe_info_q;

  assign pipe_valid[0] = norm_beat_i.valid;
  assign pipe_info[0]  = '{beat: norm_beat_i.beat, format: norm_beat_i.format};

  for (genvar stage = 1; stage <= BeatStages; stage++) begin : g_pipe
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

  // Tree nodes, level by level: the squares from 0, each level's sums after
  // the level below, the beat's sum last
  fp32_t [NodeCount-1:0] node;

  // Square every element, BF16 elements widened exactly. Lanes above the
  // FP32 element count run only for BF16 beats and give -0.0 otherwise,
  // which leaves every sum unchanged.
  logic in_bf16;
  logic [AdaLanes-1:0] square_valid;

  assign in_bf16 = (norm_beat_i.format == FMT_BF16);

  for (genvar lane = 0; lane < AdaLanes; lane++) begin : g_lane
    fp32_t element;
    logic  lane_valid;

    if (lane < AdaFp32PerBeat) begin : g_shared
      assign element = in_bf16 ? {norm_data_i[lane*AdaBf16W+:AdaBf16W], {AdaBf16W{1'b0}}} :
                                 norm_data_i[lane*AdaFp32W+:AdaFp32W];
      assign lane_valid = norm_beat_i.valid;
    end else begin : g_bf16_only
      assign element = {norm_data_i[lane*AdaBf16W+:AdaBf16W], {AdaBf16W{1'b0}}};
      assign lane_valid = norm_beat_i.valid && in_bf16;
    end

    bzt_fp_mul u_square (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (lane_valid),
        .a_i      (element),
        .b_i      (element),
        .valid_o  (square_valid[lane]),
        .product_o(node[lane])
    );
  end

  // Add adjacent pairs, five levels inside the beat, each sum registered
  for (genvar level = 1; level <= BeatTreeLevels; level++) begin : g_level
    localparam int unsigned Below = 2 * AdaLanes - ((2 * AdaLanes) >> (level - 1));
    localparam int unsigned Base = 2 * AdaLanes - ((2 * AdaLanes) >> level);
    localparam int unsigned Nodes = AdaLanes >> level;
    localparam int unsigned Stage = AdaMulLatency + (level - 1) * AdaAddLatency;

    for (genvar index = 0; index < Nodes; index++) begin : g_node
      fp32_t sum;
      fp32_t sum_q;

      bzt_fp_add #(
          .ManW       (ManW),
          .NarrowRound(1'b0)
      ) u_add (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .load_i  ({pipe_valid[Stage+1], pipe_valid[Stage]}),
          .narrow_i(1'b0),
          .a_i     (node[Below+2*index]),
          .b_i     (node[Below+2*index+1]),
          .sum_o   (sum)
      );

      always_ff @(posedge clk_i) begin
        if (pipe_valid[Stage+2]) begin
          sum_q <= sum;
        end
      end

      assign node[Base+index] = sum_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Across the beats
  // ---------------------------------------------------------------------------

  // An even beat's sum waits one cycle for the odd beat beside it. The pair
  // sums of beats 0 and 1 and of beats 2 and 3 are then added, and the row's
  // sum is scaled to G.
  typedef struct packed {
    logic    upper;
    format_e format;
  } pair_info_t;

  logic       beat_valid;
  beat_info_t beat_info;
  fp32_t      beat_sum;
  fp32_t      even_q;

  assign beat_valid = pipe_valid[BeatStages];
  assign beat_info  = pipe_info[BeatStages];
  assign beat_sum   = node[RootNode];

  always_ff @(posedge clk_i) begin
    if (beat_valid && !beat_info.beat[0]) begin
      even_q <= beat_sum;
    end
  end

  // Odd beats through the pair add, and beat 3 on through the final add
  logic       [ScaleStage:0] odd_valid;
  pair_info_t [ScaleStage:0] odd_info;
  logic       [ScaleStage:1] odd_valid_q;
  pair_info_t [ScaleStage:1] odd_info_q;

  assign odd_valid[0] = beat_valid && beat_info.beat[0];
  assign odd_info[0]  = '{upper: beat_info.beat[1], format: beat_info.format};

  for (genvar stage = 1; stage <= ScaleStage; stage++) begin : g_odd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        odd_valid_q[stage] <= 1'b0;
      end else begin
        odd_valid_q[stage] <= odd_valid[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (odd_valid[stage-1]) begin
        odd_info_q[stage] <= odd_info[stage-1];
      end
    end

    assign odd_valid[stage] = odd_valid_q[stage];
    assign odd_info[stage]  = odd_info_q[stage];
  end

  // Pair add
  fp32_t                pair_sum;
  fp32_t [         1:0] pair_q;
  logic  [ScaleStage:0] final_valid;

  bzt_fp_add #(
      .ManW       (ManW),
      .NarrowRound(1'b0)
  ) u_pair (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ({odd_valid[PairStage+1], odd_valid[PairStage]}),
      .narrow_i(1'b0),
      .a_i     (even_q),
      .b_i     (beat_sum),
      .sum_o   (pair_sum)
  );

  always_ff @(posedge clk_i) begin
    if (odd_valid[PairStage+2]) begin
      pair_q[odd_info[PairStage+2].upper] <= pair_sum;
    end
  end

  // Final add, in the stages of beat 3 only
  fp32_t total;
  fp32_t total_q;

  for (genvar stage = 0; stage <= ScaleStage; stage++) begin : g_final
    assign final_valid[stage] = odd_valid[stage] && odd_info[stage].upper;
  end

  bzt_fp_add #(
      .ManW       (ManW),
      .NarrowRound(1'b0)
  ) u_final (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ({final_valid[FinalStage+1], final_valid[FinalStage]}),
      .narrow_i(1'b0),
      .a_i     (pair_q[0]),
      .b_i     (pair_q[1]),
      .sum_o   (total)
  );

  always_ff @(posedge clk_i) begin
    if (final_valid[FinalStage+2]) begin
      total_q <= total;
    end
  end

  // Scale the sum to G: 2^-6 for 64 FP32 elements, 2^-7 for 128 BF16 elements
  fp32_t g_scale;
  logic  g_valid;
  fp32_t g_value;

  assign g_scale = (odd_info[ScaleStage].format == FMT_BF16) ? GScaleBf16 : GScaleFp32;

  bzt_fp_mul u_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (final_valid[ScaleStage]),
      .a_i      (total_q),
      .b_i      (g_scale),
      .valid_o  (g_valid),
      .product_o(g_value)
  );

  assign g_o = '{valid: g_valid, value: g_value};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic in_row_q;

  // Track the row: after beat 0 the next three cycles carry beats 1 to 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q <= 1'b0;
    end else if (norm_beat_i.valid) begin
      in_row_q <= (norm_beat_i.beat != LastBeat);
    end
  end

  `BZT_ASSERT_KNOWN(BeatValidKnown, norm_beat_i.valid)
  `BZT_ASSERT(BeatKnown, norm_beat_i.valid |-> !$isunknown({norm_beat_i, norm_data_i}))
  `BZT_ASSERT(RowStartsAtZero, norm_beat_i.valid && !in_row_q |-> norm_beat_i.beat == '0)
  `BZT_ASSERT(
      BeatsEveryCycle,
      norm_beat_i.valid && (norm_beat_i.beat != LastBeat) |=> norm_beat_i.valid && (norm_beat_i.beat == $past
      (norm_beat_i.beat) + 1'b1) && (norm_beat_i.format == $past(norm_beat_i.format)))
  `BZT_ASSERT(NoGapInRow, in_row_q |-> norm_beat_i.valid)

  // Lanes run in step, the upper half for BF16 beats only
  `BZT_ASSERT(SquaresInStep,
              square_valid[AdaFp32PerBeat-1:0] == {AdaFp32PerBeat{pipe_valid[AdaMulLatency]}})
  `BZT_ASSERT(
      UpperSquaresBf16,
      square_valid[AdaLanes-1:AdaFp32PerBeat] == {(AdaLanes - AdaFp32PerBeat) {pipe_valid[AdaMulLatency] && (pipe_info[AdaMulLatency].format == FMT_BF16)}})

  // The held even sum and the first pair sum are those of the same row
  `BZT_ASSERT(EvenBeforeOdd, odd_valid[PairStage] |-> $past(beat_valid && !beat_info.beat[0]))
  `BZT_ASSERT(PairsInOrder, final_valid[FinalStage] |-> $past
                            (odd_valid[FinalStage] && !odd_info[FinalStage].upper, 2))

  `BZT_ASSERT_KNOWN(GValidKnown, g_o.valid)
  `BZT_ASSERT(GKnown, g_o.valid |-> !$isunknown(g_o.value))
  `BZT_ASSERT(GLatency, norm_beat_i.valid && (norm_beat_i.beat == '0) |-> ##NormLatency g_o.valid)
  `BZT_ASSERT(NoGWithoutRow,
              !(norm_beat_i.valid && (norm_beat_i.beat == '0)) |-> ##NormLatency !g_o.valid)
  `BZT_ASSERT_INIT(LatencyMatches,
                   NormLatency == BeatStages + (BeatsPerRow - 1) + ScaleStage + AdaMulLatency)
  `BZT_ASSERT_INIT(TreeFitsRow, (AdaLanes == 2 ** BeatTreeLevels) && (RowTreeLevels == 2))
`endif

endmodule

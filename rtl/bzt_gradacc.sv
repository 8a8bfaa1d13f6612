// Gradient accumulator

module bzt_gradacc
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  acc_in_t  da_i,
    input  acc_in_t  mshr_i,
    output logic     mshr_ready_o,
    output acc_out_t acc_o
);

  `include "bzt_assert.svh"

  localparam int unsigned LaneW = DataW / FpLanes;
  localparam int unsigned HalfW = LaneW / 2;
  localparam int unsigned NarrowManW = Bf16ManW;
  localparam int unsigned WideManW = Fp32ManW;

  typedef struct packed {
    acc_src_e src;
    beat_t    beat;
    logic     poison;
    mshr_id_t mshr_id;
    rid_t     rid;
  } meta_t;

  // Accept mshr only in cycles that dataarr leaves free
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign mshr_ready_o = run_q && !da_i.valid;

  // Select the beat and its row operand
  logic                                 in_valid;
  logic                                 in_forward;
  format_e                              in_format;
  data_t                                in_row;
  data_t                                in_grad;
  meta_t                                in_meta;

  logic    [BeatsPerRow-1:0][DataW-1:0] store_data_q;
  logic    [BeatsPerRow-1:0]            store_poison_q;
  logic    [BeatsPerRow-1:0]            store_valid_q;

  assign in_valid   = da_i.valid || (mshr_i.valid && mshr_ready_o);
  assign in_forward = da_i.valid && da_i.forward;
  assign in_format  = da_i.valid ? da_i.format : mshr_i.format;
  assign in_grad    = da_i.valid ? da_i.grad : mshr_i.grad;

  always_comb begin
    if (in_forward) begin
      in_row = store_data_q[da_i.beat];
    end else if (da_i.valid) begin
      in_row = da_i.row;
    end else begin
      in_row = mshr_i.row;
    end
  end

  always_comb begin
    if (da_i.valid) begin
      in_meta.src     = ACC_SRC_DATAARR;
      in_meta.beat    = da_i.beat;
      in_meta.poison  = da_i.poison || (da_i.forward && store_poison_q[da_i.beat]);
      in_meta.mshr_id = da_i.mshr_id;
      in_meta.rid     = da_i.rid;
    end else begin
      in_meta.src     = ACC_SRC_MSHR;
      in_meta.beat    = mshr_i.beat;
      in_meta.poison  = mshr_i.poison;
      in_meta.mshr_id = mshr_i.mshr_id;
      in_meta.rid     = mshr_i.rid;
    end
  end

  // Carry the beat's own fields beside the adders
  logic    [1:0] valid_q;
  meta_t   [1:0] meta_q;
  format_e [1:0] format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      meta_q   <= '0;
      format_q <= {FMT_FP32, FMT_FP32};
    end else begin
      valid_q <= {valid_q[0], in_valid};
      if (in_valid) begin
        meta_q[0]   <= in_meta;
        format_q[0] <= in_format;
      end
      if (valid_q[0]) begin
        meta_q[1]   <= meta_q[0];
        format_q[1] <= format_q[0];
      end
    end
  end

  // Run each 32-bit lane as one FP32 or two BF16 elements
  logic  [1:0] wide_load;
  logic  [1:0] narrow_load;
  logic        in_bf16;
  data_t       result;

  assign in_bf16     = (in_format == FMT_BF16);
  assign wide_load   = {valid_q[0], in_valid};
  assign narrow_load = {valid_q[0] && (format_q[0] == FMT_BF16), in_valid && in_bf16};

  for (genvar lane = 0; lane < FpLanes; lane++) begin : g_lane
    logic [LaneW-1:0] row_word;
    logic [LaneW-1:0] grad_word;
    logic [LaneW-1:0] wide_row;
    logic [LaneW-1:0] wide_grad;
    logic [LaneW-1:0] wide_sum;
    logic [HalfW-1:0] narrow_sum;

    assign row_word  = in_row[lane*LaneW+:LaneW];
    assign grad_word = in_grad[lane*LaneW+:LaneW];

    // Widen the low BF16 element exactly, the wide adder rounds it back
    assign wide_row  = in_bf16 ? {row_word[HalfW-1:0], {HalfW{1'b0}}} : row_word;
    assign wide_grad = in_bf16 ? {grad_word[HalfW-1:0], {HalfW{1'b0}}} : grad_word;

    bzt_fp_add #(
        .ManW       (WideManW),
        .NarrowRound(1'b1),
        .NarrowManW (NarrowManW)
    ) u_wide (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (wide_load),
        .narrow_i(in_bf16),
        .a_i     (wide_row),
        .b_i     (wide_grad),
        .sum_o   (wide_sum)
    );

    bzt_fp_add #(
        .ManW       (NarrowManW),
        .NarrowRound(1'b0),
        .NarrowManW (NarrowManW)
    ) u_narrow (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (narrow_load),
        .narrow_i(1'b0),
        .a_i     (row_word[LaneW-1:HalfW]),
        .b_i     (grad_word[LaneW-1:HalfW]),
        .sum_o   (narrow_sum)
    );

    assign result[lane*LaneW+:LaneW] = (format_q[1] == FMT_BF16) ?
                                       {narrow_sum, wide_sum[LaneW-1:HalfW]} : wide_sum;
  end

  // Register the result
  logic  out_valid_q;
  meta_t out_meta_q;
  data_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_meta_q  <= '0;
    end else begin
      out_valid_q <= valid_q[1];
      if (valid_q[1]) begin
        out_meta_q <= meta_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      out_data_q <= result;
    end
  end

  always_comb begin
    acc_o         = '0;
    acc_o.valid   = out_valid_q;
    acc_o.src     = out_meta_q.src;
    acc_o.beat    = out_meta_q.beat;
    acc_o.data    = out_data_q;
    acc_o.poison  = out_meta_q.poison;
    acc_o.mshr_id = out_meta_q.mshr_id;
    acc_o.rid     = out_meta_q.rid;
  end

  // Keep the last dataarr result of each beat for forwarding
  logic store_write;

  assign store_write = out_valid_q && (out_meta_q.src == ACC_SRC_DATAARR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_poison_q <= '0;
      store_valid_q  <= '0;
    end else if (store_write) begin
      store_poison_q[out_meta_q.beat] <= out_meta_q.poison;
      store_valid_q[out_meta_q.beat]  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_write) begin
      store_data_q[out_meta_q.beat] <= out_data_q;
    end
  end

  // Mark the beat indices of dataarr beats still in the pipeline
  logic [BeatsPerRow-1:0] da_in_flight;

  always_comb begin
    da_in_flight = '0;
    if (valid_q[0] && (meta_q[0].src == ACC_SRC_DATAARR)) da_in_flight[meta_q[0].beat] = 1'b1;
    if (valid_q[1] && (meta_q[1].src == ACC_SRC_DATAARR)) da_in_flight[meta_q[1].beat] = 1'b1;
    if (store_write) da_in_flight[out_meta_q.beat] = 1'b1;
  end

  `BZT_ASSERT_KNOWN(DaValidKnown, da_i.valid)
  `BZT_ASSERT_KNOWN(MshrValidKnown, mshr_i.valid)
  `BZT_ASSERT_KNOWN(ResultValidKnown, acc_o.valid)
  `BZT_ASSERT(DaFieldsKnown, da_i.valid |-> !$isunknown({da_i.src, da_i.format, da_i.forward,
                                                         da_i.beat, da_i.grad, da_i.poison}))
  `BZT_ASSERT(DaRowKnown, da_i.valid && !da_i.forward |-> !$isunknown(da_i.row))
  `BZT_ASSERT(MshrFieldsKnown, mshr_i.valid |-> !$isunknown(mshr_i))
  `BZT_ASSERT(ResultKnown, acc_o.valid |-> !$isunknown(acc_o))
  `BZT_ASSERT(DaSource, da_i.valid |-> da_i.src == ACC_SRC_DATAARR)
  `BZT_ASSERT(MshrSource, mshr_i.valid |-> mshr_i.src == ACC_SRC_MSHR)
  `BZT_ASSERT(MshrHeldForDa, da_i.valid |-> !mshr_ready_o)
  `BZT_ASSERT(ForwardOnlyFromDataarr, mshr_i.valid |-> !mshr_i.forward)
  `BZT_ASSERT(ForwardHasResult, da_i.valid && da_i.forward |-> store_valid_q[da_i.beat])
  `BZT_ASSERT(ForwardNotInFlight, da_i.valid && da_i.forward |-> !da_in_flight[da_i.beat])
  `BZT_ASSERT(ResultLatency, in_valid |-> ##AccLatency acc_o.valid)
  `BZT_ASSERT(NoResultWithoutBeat, !in_valid |-> ##AccLatency !acc_o.valid)
  `BZT_ASSERT_INIT(LaneSplit, LaneW == 32 && DataW == FpLanes * LaneW)

endmodule

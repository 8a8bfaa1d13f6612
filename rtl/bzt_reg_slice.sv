// Full-throughput register slice

module bzt_reg_slice #(
    parameter int unsigned Width = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Producer side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,

    // Consumer side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  `include "bzt_assert.svh"

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic             in_ready_q;
  logic             in_take;
  logic             out_load;
  logic             skid_load;

  // Take an input while the skid entry is free. The output entry loads when
  // it is empty or being taken, from the skid entry if that holds one (the
  // older beat), else from the input. Otherwise an input goes to the skid.
  assign in_take   = in_valid_i && in_ready_q;
  assign out_load  = !out_valid_q || out_ready_i;
  assign skid_load = in_take && !out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || in_take;
      end
      if (out_load) begin
        skid_valid_q <= 1'b0;
        in_ready_q   <= 1'b1;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
        in_ready_q   <= 1'b0;
      end
    end
  end

  // Data without reset, qualified by the valids
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Depth = 2;
  localparam int unsigned ModelCountW = $clog2(Depth + 1);

  // Reference copy of the transfers held, oldest first, and counts of the
  // transfers taken in and given out
  logic [Depth-1:0][Width-1:0] model_q;
  logic [ModelCountW-1:0]      model_count_q;
  logic [31:0]                 taken_q;
  logic [31:0]                 given_q;
  logic                        out_give;

  assign out_give = out_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      taken_q       <= '0;
      given_q       <= '0;
    end else begin
      model_count_q <= model_count_q + ModelCountW'(in_take) - ModelCountW'(out_give);
      taken_q       <= taken_q + 32'(in_take);
      given_q       <= given_q + 32'(out_give);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_give) begin
      model_q[0] <= model_q[1];
    end
    if (in_take) begin
      model_q[32'(model_count_q) - 32'(out_give)] <= in_data_i;
    end
  end

  // No loss and no duplication: every transfer taken in is held until it
  // is given out, once, in order, and nothing else is given out
  `BZT_ASSERT(HeldMatchesTaken, (taken_q - given_q) == (32'(out_valid_q) + 32'(skid_valid_q)))
  `BZT_ASSERT(HeldMatchesModel, 32'(model_count_q) == (32'(out_valid_q) + 32'(skid_valid_q)))
  `BZT_ASSERT(GivenInOrder, out_valid_o |-> (out_data_o == model_q[0]))
  `BZT_ASSERT(SkidInOrder, skid_valid_q |-> (skid_data_q == model_q[1]))
  `BZT_ASSERT(SkidBehindOut, skid_valid_q |-> out_valid_q)
  `BZT_ASSERT(NoTakeWhenFull, in_take |-> !skid_valid_q)

  // Stable output while stalled, and a ready that follows the free entry
  `BZT_ASSERT(OutStable, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
  `BZT_ASSERT(ReadyIsRoom, in_ready_o == !skid_valid_q)

  // Full throughput: a taken output frees room for the next cycle
  `BZT_ASSERT(ReadyAfterTake, out_ready_i |=> in_ready_o)

  // Known controls
  `BZT_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `BZT_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `BZT_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `BZT_ASSERT_KNOWN(InReadyKnown, in_ready_o)

  `BZT_COVER(SkidUsed, skid_load)
  `BZT_COVER(StreamTaken, in_take && out_give && $past(in_take && out_give))
`endif

endmodule

// FP32 to BF16 rounding lane

module bzt_fp_narrow
  import bzt_fp_pkg::*;
(
    input  fp32_t value_i,
    output bf16_t value_o
);

  localparam int unsigned DropW = Fp32W - Bf16W;
  localparam logic [Fp32ExpW-1:0] ExpOnes = '1;

  logic             nan;
  logic             lsb;
  logic             round_bit;
  logic             sticky;
  logic [Bf16W-2:0] rounded;

  assign nan = (value_i[Fp32W-2-:8] == ExpOnes) && (value_i[Fp32W-10:0] != '0);

  // Round the magnitude to nearest even. A carry out of the fraction moves
  // a subnormal to the smallest normal and the largest value to infinity.
  assign lsb = value_i[DropW];
  assign round_bit = value_i[DropW-1];
  assign sticky = (value_i[DropW-2:0] != '0);
  assign rounded = value_i[Fp32W-2:DropW] + (Bf16W - 1)'(round_bit && (sticky || lsb));

  assign value_o = nan ? Bf16QuietNan : {value_i[Fp32W-1], rounded};

endmodule

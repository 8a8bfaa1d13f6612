// Floating-point types

package bzt_fp_pkg;

  localparam int unsigned Fp32W = 32;
  localparam int unsigned Bf16W = 16;

  typedef logic [Fp32W-1:0] fp32_t;
  typedef logic [Bf16W-1:0] bf16_t;

  localparam fp32_t Fp32QuietNan = 32'h7FC0_0000;

endpackage

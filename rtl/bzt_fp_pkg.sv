// Floating-point lane package

package bzt_fp_pkg;

  // Formats
  localparam int unsigned Fp32W = 32;
  localparam int unsigned Fp32ExpW = 8;
  localparam int unsigned Fp32ManW = 23;
  localparam int unsigned Bf16W = 16;
  localparam int unsigned Bf16ExpW = 8;
  localparam int unsigned Bf16ManW = 7;

  typedef logic [Fp32W-1:0] fp32_t;
  typedef logic [Bf16W-1:0] bf16_t;

  // Canonical values
  localparam fp32_t Fp32PosZero = 32'h0000_0000;
  localparam fp32_t Fp32NegZero = 32'h8000_0000;
  localparam fp32_t Fp32QuietNan = 32'h7FC0_0000;
  localparam bf16_t Bf16PosZero = 16'h0000;
  localparam bf16_t Bf16NegZero = 16'h8000;
  localparam bf16_t Bf16QuietNan = 16'h7FC0;

  // Multiply lane: operands in cycle t, product registered and valid in
  // t + MulLatency
  localparam int unsigned MulLatency = 4;

endpackage

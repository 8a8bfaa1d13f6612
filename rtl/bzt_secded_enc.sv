// SECDED encoder, 64 data bits

module bzt_secded_enc
  import bzt_pkg::*;
(
    input  logic [WordW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  `include "bzt_assert.svh"

  logic [EccW-1:0] check;

  // Take the parity of each check bit's data bits
  always_comb begin
    check = '0;
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      check ^= SecdedColumns[bit_index] & {EccW{data_i[bit_index]}};
    end
  end

  assign code_o = {check, data_i};

  `BZT_ASSERT_INIT(CodeWidth, CodeW == WordW + EccW)

endmodule

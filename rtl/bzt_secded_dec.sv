// SECDED decoder, 64 data bits

module bzt_secded_dec
  import bzt_pkg::*;
(
    input  logic [CodeW-1:0] code_i,
    output logic [WordW-1:0] data_o,
    output logic             corrected_o,
    output logic             uncorrectable_o
);

  `include "bzt_assert.svh"

  logic [WordW-1:0] data;
  logic [ EccW-1:0] check;
  logic [ EccW-1:0] syndrome;
  logic [WordW-1:0] flip;
  logic             data_error;
  logic             check_error;

  assign data  = code_i[WordW-1:0];
  assign check = code_i[CodeW-1:WordW];

  // Recompute the check bits and compare
  always_comb begin
    syndrome = check;
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      syndrome ^= SecdedColumns[bit_index] & {EccW{data[bit_index]}};
    end
  end

  // Locate a single data bit error by its column
  always_comb begin
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      flip[bit_index] = (syndrome == SecdedColumns[bit_index]);
    end
  end

  assign data_error      = |flip;
  assign check_error     = $onehot(syndrome);

  assign data_o          = data ^ flip;
  assign corrected_o     = data_error || check_error;
  assign uncorrectable_o = (syndrome != '0) && !data_error && !check_error;

  `BZT_ASSERT_INIT(CodeWidth, CodeW == WordW + EccW)

endmodule

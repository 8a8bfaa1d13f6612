// SECDED encoder

module bzt_secded_enc
  import bzt_pkg::*;
#(
    parameter  int unsigned DataBits  = WordW,
    localparam int unsigned CheckBits = secded_check_bits(DataBits),
    localparam int unsigned CodeBits  = DataBits + CheckBits
) (
    input  logic [DataBits-1:0] data_i,
    output logic [CodeBits-1:0] code_o
);

  `include "bzt_assert.svh"

  localparam logic [WordW-1:0][EccW-1:0] Columns = secded_columns(DataBits, CheckBits);

  logic [CheckBits-1:0] check;

  // Take the parity of each check bit's data bits
  always_comb begin
    check = '0;
    for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
      check ^= Columns[bit_index][CheckBits-1:0] & {CheckBits{data_i[bit_index]}};
    end
  end

  assign code_o = {check, data_i};

  `BZT_ASSERT_INIT(CodeWidth, (DataBits <= WordW) && (CheckBits <= EccW))

endmodule

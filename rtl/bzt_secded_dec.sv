// SECDED decoder

module bzt_secded_dec
  import bzt_pkg::*;
#(
    parameter  int unsigned DataBits  = WordW,
    localparam int unsigned CheckBits = secded_check_bits(DataBits),
    localparam int unsigned CodeBits  = DataBits + CheckBits
) (
    input  logic [CodeBits-1:0] code_i,
    output logic [DataBits-1:0] data_o,
    output logic                corrected_o,
    output logic                uncorrectable_o
);

  `include "bzt_assert.svh"

  localparam logic [WordW-1:0][EccW-1:0] Columns = secded_columns(DataBits, CheckBits);

  logic [ DataBits-1:0] data;
  logic [CheckBits-1:0] check;
  logic [CheckBits-1:0] syndrome;
  logic [ DataBits-1:0] flip;
  logic                 data_error;
  logic                 check_error;

  assign data  = code_i[DataBits-1:0];
  assign check = code_i[CodeBits-1:DataBits];

  // Recompute the check bits and compare
  always_comb begin
    syndrome = check;
    for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
      syndrome ^= Columns[bit_index][CheckBits-1:0] & {CheckBits{data[bit_index]}};
    end
  end

  // Locate a single data bit error by its column
  always_comb begin
    for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
      flip[bit_index] = (syndrome == Columns[bit_index][CheckBits-1:0]);
    end
  end

  assign data_error      = |flip;
  // One bit set, written out because the proofs' reader takes no $onehot
  assign check_error     = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data_o          = data ^ flip;
  assign corrected_o     = data_error || check_error;
  assign uncorrectable_o = (syndrome != '0) && !data_error && !check_error;

  `BZT_ASSERT_INIT(CodeWidth, (DataBits <= WordW) && (CheckBits <= EccW))

endmodule

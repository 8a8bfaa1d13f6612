// Round-robin pick

module bzt_mshr_rr #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    input  logic [IndexW-1:0] start_i,
    output logic              valid_o,
    output logic [IndexW-1:0] index_o
);

  logic [Width-1:0] at_or_above;
  logic [Width-1:0] upper;
  logic [Width-1:0] upper_first;
  logic [Width-1:0] lower_first;
  logic [Width-1:0] first;

  // Prefer requests at or above the start position
  assign at_or_above = ~((Width'(1) << start_i) - Width'(1));
  assign upper       = req_i & at_or_above;

  // Isolate the lowest set bit with a two's complement, not a chain
  assign upper_first = upper & (~upper + Width'(1));
  assign lower_first = req_i & (~req_i + Width'(1));
  assign first       = (upper != '0) ? upper_first : lower_first;

  // Encode the one-hot pick
  always_comb begin
    index_o = '0;
    for (int position = 0; position < Width; position++) begin
      if (first[position]) index_o = index_o | IndexW'(position);
    end
  end

  assign valid_o = req_i != '0;

endmodule

// Response port output queue

module bzt_egress_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Two writes a cycle, the first one older
    input logic             push_first_i,
    input logic [Width-1:0] first_i,
    input logic             push_second_i,
    input logic [Width-1:0] second_i,

    output logic              valid_o,
    input  logic              ready_i,
    output logic [ Width-1:0] head_o,
    output logic [CountW-1:0] count_o
);

  `include "bzt_assert.svh"

  logic [Depth-1:0][Width-1:0] entry_d, entry_q;
  logic [CountW-1:0] count_d, count_q;
  logic              pop;
  logic [CountW-1:0] kept;

  assign pop  = valid_o && ready_i;
  assign kept = count_q - CountW'(pop);

  // Shift out the head so that the port always drives entry 0
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      entry_d[entry] = entry_q[entry];
      if (pop && (entry < Depth - 1)) begin
        entry_d[entry] = entry_q[entry+1];
      end
      if (push_first_i && (kept == CountW'(entry))) begin
        entry_d[entry] = first_i;
      end
      if (push_second_i && ((kept + CountW'(push_first_i)) == CountW'(entry))) begin
        entry_d[entry] = second_i;
      end
    end
    count_d = kept + CountW'(push_first_i) + CountW'(push_second_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign valid_o = (count_q != '0);
  assign head_o  = entry_q[0];
  assign count_o = count_q;

  `BZT_ASSERT(NoOverflow, (32'(kept) + 32'(push_first_i) + 32'(push_second_i)) <= Depth)
  `BZT_ASSERT(HeadStable, (valid_o && !ready_i) |=> (valid_o && $stable(head_o)))

endmodule

// Data array completion FIFO

module bzt_dataarr_fifo #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8,
    parameter int unsigned PushPorts = 1,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [      PushPorts-1:0] push_i,
    input  logic [PushPorts*Width-1:0] data_i,
    input  logic                       pop_i,
    output logic [          Width-1:0] data_o,
    output logic                       empty_o
);

  `include "bzt_assert.svh"

  logic [ Depth-1:0][Width-1:0] store_q;
  logic [  PtrW-1:0]            read_q;
  logic [  PtrW-1:0]            write_q;
  logic [CountW-1:0]            count_q;
  logic [CountW-1:0]            push_count;

  // Wrap a pointer at the depth
  function automatic logic [PtrW-1:0] advance(input logic [PtrW-1:0] ptr, input int unsigned by);
    int unsigned next;
    next = int'(ptr) + by;
    if (next >= Depth) next -= Depth;
    return PtrW'(next);
  endfunction

  always_comb begin
    push_count = '0;
    for (int port = 0; port < PushPorts; port++) begin
      push_count += CountW'(push_i[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      read_q  <= advance(read_q, int'(pop_i));
      write_q <= advance(write_q, int'(push_count));
      count_q <= count_q + push_count - CountW'(pop_i);
    end
  end

  // Store pushed entries in port order
  always_ff @(posedge clk_i) begin
    int unsigned offset;
    offset = 0;
    for (int port = 0; port < PushPorts; port++) begin
      if (push_i[port]) begin
        store_q[advance(write_q, offset)] <= data_i[port*Width+:Width];
        offset++;
      end
    end
  end

  assign data_o  = store_q[read_q];
  assign empty_o = (count_q == '0);

  `BZT_ASSERT(NoOverflow, 32'(count_q) + 32'(push_count) - 32'(pop_i) <= Depth)
  `BZT_ASSERT(NoUnderflow, pop_i |-> !empty_o)

endmodule

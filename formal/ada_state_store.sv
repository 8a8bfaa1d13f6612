// State store model with faults at rest

module bzt_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Depth-1:0][Width-1:0] fault_i;
  logic [Width-1:0]            code_q   [Depth];
  logic [Width-1:0]            flip_q   [Depth];
  logic [Width-1:0]            view     [Depth];
  logic [Depth-1:0]            written_q;
  logic [Width-1:0]            rdata_q;

  // Take the faults from the harness by name, because the unit's instance
  // of the store has no port for them. A read returns the word as written
  // with every bit flipped since.
  assign fault_i = bzt_ada_state_formal.store_fault;

  for (genvar row = 0; row < Depth; row++) begin : g_view
    assign view[row] = code_q[row] ^ flip_q[row];
  end

  // Write or read one word, contents free after reset
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        code_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= view[addr_i];
      end
    end
  end

  // Collect faults in written words, clear them with the next write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      for (int row = 0; row < Depth; row++) begin
        flip_q[row] <= '0;
      end
    end else begin
      for (int row = 0; row < Depth; row++) begin
        if (req_i && we_i && (32'(addr_i) == row)) begin
          written_q[row] <= 1'b1;
          flip_q[row]    <= '0;
        end else if (written_q[row]) begin
          flip_q[row] <= flip_q[row] | fault_i[row];
        end
      end
    end
  end

  assign rdata_o = rdata_q;

endmodule

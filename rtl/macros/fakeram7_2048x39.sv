// Simulation model of the 2048 x 39 single-port macro

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned Depth = 2048;

  logic [38:0] mem[Depth];

  // Read data is defined only in the cycle after a read. A write, an idle
  // cycle or an unknown control leaves rd_out unknown, so that a design
  // that relies on held read data fails in simulation.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int unsigned word = 0; word < Depth; word++) begin
        mem[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

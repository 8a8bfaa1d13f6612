// Entry hold counters

module bzt_held_limit #(
    parameter int unsigned Entries = 1,
    parameter int unsigned Limit   = 50000
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [Entries-1:0] start_i,
    input  logic [Entries-1:0] held_i,
    output logic               in_limit_o
);

  localparam int unsigned CountW = $clog2(Limit + 2);

  typedef logic [CountW-1:0] count_t;

  // Count the cycles an entry has been held before this one
  count_t [Entries-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (start_i[entry] || !held_i[entry]) begin
          count_q[entry] <= '0;
        end else if (count_q[entry] < count_t'(Limit)) begin
          count_q[entry] <= count_q[entry] + 1'b1;
        end
      end
    end
  end

  // Flag an entry held in more than Limit cycles
  always_comb begin
    in_limit_o = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (held_i[entry] && (count_q[entry] >= count_t'(Limit))) begin
        in_limit_o = 1'b0;
      end
    end
  end

endmodule

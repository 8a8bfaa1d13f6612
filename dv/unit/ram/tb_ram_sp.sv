// Single-port RAM wrapper test

module tb_ram_sp;

  localparam int unsigned Depth = 96;
  localparam int unsigned Width = 72;
  localparam int unsigned Ops = 5000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     req;
  logic                     we;
  logic [$clog2(Depth)-1:0] addr;
  logic [Width-1:0]         wdata;
  logic [Width-1:0]         rdata;

  logic [Width-1:0]         model[Depth];
  bit                       written[Depth];
  int                       errors = 0;
  int                       reads = 0;

  bzt_ram_sp #(
    .Depth(Depth),
    .Width(Width)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  always #5 clk = ~clk;

  initial begin
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_ram_sp: %0d random operations", Ops);
    for (int op = 0; op < Ops; op++) begin
      @(negedge clk);
      addr = $clog2(Depth)'($urandom_range(Depth - 1));
      we = ($urandom_range(1) == 1) || !written[addr];
      req = ($urandom_range(9) != 0);
      wdata = {$urandom(), $urandom(), $urandom()};
      @(posedge clk);
      #1;
      if (req && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
      end else if (req) begin
        reads++;
        if (rdata !== model[addr]) begin
          $error("address %0d read %h expected %h", addr, rdata, model[addr]);
          errors++;
        end
      end
    end

    // Read data is shown only in the cycle after a read, as the macros do
    @(negedge clk);
    req = 1'b1;
    we = 1'b0;
    addr = '0;
    while (!written[addr]) addr++;
    @(posedge clk);
    #1;
    req = 1'b0;
    if (rdata !== model[addr]) begin
      $error("read data missing in the cycle after the read");
      errors++;
    end
    @(posedge clk);
    #1;
`ifndef VERILATOR
    if (!$isunknown(rdata)) begin
      $error("read data still shown after an idle cycle");
      errors++;
    end
`else
    // Skip the unknown-data check, because Verilator has two states and no X to show
    $display("tb_ram_sp: idle-cycle check skipped, Verilator has no unknown value");
`endif

    $display("tb_ram_sp: %0d reads checked", reads);
    if (errors == 0) $display("tb_ram_sp: PASS");
    else $fatal(1, "tb_ram_sp: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

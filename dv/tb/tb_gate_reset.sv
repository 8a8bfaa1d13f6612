// Reset of the layout netlist from an unknown state

`include "bzt_tb_ports.svh"

module tb_gate_reset;

  import bzt_pkg::*;

  localparam int NumTenants = LayoutTenants;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam int ApbTimeout = 50;

  logic clk;
  logic rst_n;
  int   errors;

  // Inputs, held idle
  logic                  req_valid;
  logic [   TenantW-1:0] req_tenant;
  logic [    TableW-1:0] req_table;
  logic [      RowW-1:0] req_row;
  logic [      TagW-1:0] req_tag;
  logic                  rsp_tready;
  logic [NumTenants-1:0] rsp_credit;
  logic                  arready;
  logic                  rvalid;
  logic [    AxiIdW-1:0] rid;
  logic [     DataW-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [  ApbAddrW-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;

  // Outputs
  logic [NumTenants-1:0] req_credit;
  logic                  rsp_tvalid;
  data_t                 rsp_tdata;
  logic [   TenantW-1:0] rsp_tid;
  logic                  rsp_tlast;
  logic [  RspUserW-1:0] rsp_tuser;
  logic                  arvalid;
  logic [    AxiIdW-1:0] arid;
  logic [     AddrW-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rready;
  logic                  pready;
  logic [          31:0] prdata;
  logic                  pslverr;
  logic                  irq;

`ifdef BZT_INFER
  localparam string Name = "bzt_infer_top";

  bzt_infer_top u_dut (`BZT_PORTS_INFER_TOP);

  // Handshake and interrupt outputs, and those low in reset
  wire [NumTenants+5:0] control = {req_credit, rsp_tvalid, arvalid, rready, pready, pslverr, irq};
  wire [NumTenants+2:0] low_in_reset = {req_credit, rsp_tvalid, arvalid, rready};
`else
  localparam string Name = "bzt_train_top";

  logic                  req_opcode;
  logic                  pay_tvalid;
  data_t                 pay_tdata;
  logic [   TenantW-1:0] pay_tid;
  logic                  pay_tlast;
  logic                  awready;
  logic                  wready;
  logic                  bvalid;
  logic [    AxiIdW-1:0] bid;
  logic [           1:0] bresp;
  logic                  pay_tready;
  logic [NumTenants-1:0] pay_credit;
  logic                  awvalid;
  logic [    AxiIdW-1:0] awid;
  logic [     AddrW-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  data_t                 wdata;
  logic [   DataW/8-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  bzt_train_top u_dut (`BZT_PORTS_TRAIN_TOP);

  // Write-side inputs, held idle
  initial begin
    req_opcode = 1'b0;
    pay_tvalid = 1'b0;
    pay_tdata  = '0;
    pay_tid    = '0;
    pay_tlast  = 1'b0;
    awready    = 1'b1;
    wready     = 1'b1;
    bvalid     = 1'b0;
    bid        = '0;
    bresp      = '0;
  end

  // Handshake and interrupt outputs, and those low in reset
  wire [2*NumTenants+9:0] control = {
    req_credit, pay_credit, pay_tready, rsp_tvalid, arvalid, rready, awvalid, wvalid, bready,
    pready, pslverr, irq
  };
  wire [2*NumTenants+6:0] low_in_reset = {
    req_credit, pay_credit, pay_tready, rsp_tvalid, arvalid, rready, awvalid, wvalid, bready
  };
`endif

  // Clock of 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.042 clk = ~clk;
  end

  // Check the control outputs on a falling edge
  task automatic check_known(input string phase);
    if ($isunknown(control)) begin
      $error("%s: control outputs unknown %s: %b", Name, phase, control);
      errors++;
    end
  endtask

  initial begin
    errors     = 0;
    rst_n      = 1'b0;
    req_valid  = 1'b0;
    req_tenant = '0;
    req_table  = '0;
    req_row    = '0;
    req_tag    = '0;
    rsp_tready = 1'b1;
    rsp_credit = '0;
    arready    = 1'b1;
    rvalid     = 1'b0;
    rid        = '0;
    rdata      = '0;
    rresp      = '0;
    rlast      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;

    // Hold reset from an unknown state
    $display("tb_gate_reset: %s from an unknown state, reset for %0d cycles", Name, ResetCycles);
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset");
    if (low_in_reset !== '0) begin
      $error("%s: ready, valid or credit output high in reset: %b", Name, low_in_reset);
      errors++;
    end

    // Release reset away from the clock edge and watch the outputs
    rst_n = 1'b1;
    $display("tb_gate_reset: reset released, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end

    // Read the first register
    $display("tb_gate_reset: register read at address 0");
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    for (int cycle = 0; cycle < ApbTimeout && pready !== 1'b1; cycle++) begin
      @(negedge clk);
      check_known("during the register read");
    end
    if (pready !== 1'b1) begin
      $error("%s: no register read completion in %0d cycles", Name, ApbTimeout);
      errors++;
    end else if ($isunknown({prdata, pslverr})) begin
      $error("%s: register read data unknown: %h", Name, prdata);
      errors++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known("after the register read");
    end

    if (errors == 0) begin
      $display("tb_gate_reset: PASS");
    end else begin
      $display("tb_gate_reset: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule

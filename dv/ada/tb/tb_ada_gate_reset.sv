// Reset of the Adagrad engine netlist from an unknown state

`include "bzt_tb_ports.svh"

module tb_ada_gate_reset;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  localparam int NumTenants = LayoutTenants;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam int ApbTimeout = 50;
  localparam logic [31:0] ConfigValue = 32'h0A08_1040;

  logic                  clk;
  logic                  rst_n;
  int                    errors;

  // Host and row ports, registers and interrupt
  `BZT_SIGNALS_HOST_OF(host_)
  logic host_req_ready;
  `BZT_SIGNALS_HOST_OF(row_)
  logic row_req_ready;
  `BZT_SIGNALS_APB_OF()

  // Keep the instance on one line, where the layout flow's port check looks
  // for width findings
  bzt_ada_top u_dut (`BZT_ADA_PORTS_TOP(host_, row_, ));

  // Outputs low in reset: handshakes, credits and the interrupt
  wire [3*NumTenants+7:0] low_in_reset = {
    host_req_ready,
    host_req_credit,
    host_pay_tready,
    host_pay_credit,
    host_rsp_tvalid,
    row_req_valid,
    row_pay_tvalid,
    row_rsp_tready,
    row_rsp_credit,
    pready,
    irq
  };

  // Outputs that must be known, the APB error included
  wire [3*NumTenants+8:0] control = {low_in_reset, pslverr};

  // Clock of 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.042 clk = ~clk;
  end

  // Check the control outputs on a falling edge
  task automatic check_known(input string phase);
    if ($isunknown(control)) begin
      $error("bzt_ada_top: control outputs unknown %s: %b", phase, control);
      errors++;
    end
  endtask

  // Read one register and compare it
  task automatic read_expect(input string name, input logic [ApbAddrW-1:0] address,
                             input logic [31:0] expected);
    $display("tb_ada_gate_reset: register read of %s at 0x%03h", name, address);
    psel  = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    for (int cycle = 0; cycle < ApbTimeout && pready !== 1'b1; cycle++) begin
      @(negedge clk);
      check_known("during the register read");
    end
    if (pready !== 1'b1) begin
      $error("bzt_ada_top: no completion of the %s read in %0d cycles", name, ApbTimeout);
      errors++;
    end else if (prdata !== expected || pslverr !== 1'b0) begin
      $error("bzt_ada_top: %s read gave %h, error %b, expected %h", name, prdata, pslverr,
             expected);
      errors++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known("after the register read");
    end
  endtask

  initial begin
    errors          = 0;
    rst_n           = 1'b0;
    host_req_valid  = 1'b0;
    host_req_tenant = '0;
    host_req_table  = '0;
    host_req_row    = '0;
    host_req_tag    = '0;
    host_req_opcode = 1'b0;
    host_pay_tvalid = 1'b0;
    host_pay_tdata  = '0;
    host_pay_tid    = '0;
    host_pay_tlast  = 1'b0;
    host_rsp_tready = 1'b1;
    host_rsp_credit = '0;
    row_req_ready   = 1'b1;
    row_req_credit  = '0;
    row_pay_tready  = 1'b1;
    row_pay_credit  = '0;
    row_rsp_tvalid  = 1'b0;
    row_rsp_tdata   = '0;
    row_rsp_tid     = '0;
    row_rsp_tlast   = 1'b0;
    row_rsp_tuser   = '0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = AdaRegId;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;

    // Hold reset from an unknown state
    $display("tb_ada_gate_reset: bzt_ada_top from an unknown state, reset for %0d cycles",
             ResetCycles);
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset");
    if (low_in_reset !== '0) begin
      $error("bzt_ada_top: ready, valid, credit or interrupt output high in reset: %b",
             low_in_reset);
      errors++;
    end

    // Release reset away from the clock edge and watch the outputs
    rst_n = 1'b1;
    $display("tb_ada_gate_reset: reset released, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end

    // Read the identifier and the sizes built into the netlist
    read_expect("ID", AdaRegId, AdaIdValue);
    read_expect("CONFIG", AdaRegConfig, ConfigValue);

    if (errors == 0) begin
      $display("tb_ada_gate_reset: PASS");
    end else begin
      $display("tb_ada_gate_reset: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule

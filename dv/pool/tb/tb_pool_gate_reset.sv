// Reset of the pooling engine netlist from an unknown state

`include "bzt_tb_ports.svh"

module tb_pool_gate_reset;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  localparam int NumTenants = LayoutTenants;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam int ApbTimeout = 50;

  logic                  clk;
  logic                  rst_n;
  int                    errors;

  // Inputs, held idle
  logic                  idx_tvalid;
  pool_entry_t           idx_tdata;
  logic                  idx_tlast;
  logic                  out_tready;
  logic                  req_ready;
  logic [NumTenants-1:0] req_credit;
  logic                  rsp_tvalid;
  data_t                 rsp_tdata;
  tenant_t               rsp_tid;
  logic                  rsp_tlast;
  rsp_user_t             rsp_tuser;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [  ApbAddrW-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;

  // Outputs
  logic                  idx_tready;
  logic                  out_tvalid;
  data_t                 out_tdata;
  logic                  out_tlast;
  pool_out_user_t        out_tuser;
  logic                  req_valid;
  tenant_t               req_tenant;
  table_t                req_table;
  row_t                  req_row;
  slot_id_t              req_tag;
  logic                  rsp_tready;
  logic [NumTenants-1:0] rsp_credit;
  logic                  pready;
  logic [          31:0] prdata;
  logic                  pslverr;
  logic                  irq;

`ifdef BZT_POOL_INFER
  localparam string Name = "bzt_pool_infer_top";

  bzt_pool_infer_top u_dut (`BZT_POOL_PORTS_INFER_TOP(), .req_ready_i(req_ready));

  // Handshake, credit and interrupt outputs, and those low in reset
  wire [NumTenants+6:0] control = {
    idx_tready, out_tvalid, req_valid, rsp_tready, rsp_credit, pready, pslverr, irq
  };
  wire [NumTenants+4:0] low_in_reset = {
    idx_tready, out_tvalid, req_valid, rsp_tready, rsp_credit, pready
  };
`else
  localparam string Name = "bzt_pool_train_top";

  logic                  grad_tvalid;
  data_t                 grad_tdata;
  logic                  grad_tlast;
  logic                  grad_tready;
  logic                  req_opcode;
  logic                  pay_tvalid;
  logic                  pay_tready;
  data_t                 pay_tdata;
  tenant_t               pay_tid;
  logic                  pay_tlast;
  logic [NumTenants-1:0] pay_credit;

  bzt_pool_train_top u_dut (`BZT_POOL_PORTS_TRAIN_TOP(), .req_ready_i(req_ready));

  // Gradient and payload inputs, held idle
  initial begin
    grad_tvalid = 1'b0;
    grad_tdata  = '0;
    grad_tlast  = 1'b0;
    pay_tready  = 1'b1;
    pay_credit  = '0;
  end

  // Handshake, credit and interrupt outputs, and those low in reset
  wire [NumTenants+8:0] control = {
    idx_tready, grad_tready, out_tvalid, req_valid, pay_tvalid, rsp_tready, rsp_credit, pready,
    pslverr, irq
  };
  wire [NumTenants+6:0] low_in_reset = {
    idx_tready, grad_tready, out_tvalid, req_valid, pay_tvalid, rsp_tready, rsp_credit, pready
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
    idx_tvalid = 1'b0;
    idx_tdata  = '0;
    idx_tlast  = 1'b0;
    out_tready = 1'b1;
    req_ready  = 1'b1;
    req_credit = '0;
    rsp_tvalid = 1'b0;
    rsp_tdata  = '0;
    rsp_tid    = '0;
    rsp_tlast  = 1'b0;
    rsp_tuser  = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = PoolRegId;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;

    // Hold reset from an unknown state
    $display("tb_pool_gate_reset: %s from an unknown state, reset for %0d cycles", Name,
             ResetCycles);
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset");
    if (low_in_reset !== '0) begin
      $error("%s: ready, valid or credit output high in reset: %b", Name, low_in_reset);
      errors++;
    end

    // Release reset away from the clock edge and watch the outputs
    rst_n = 1'b1;
    $display("tb_pool_gate_reset: reset released, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end

    // Read the identification register
    $display("tb_pool_gate_reset: register read at address 0");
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
    end else if (prdata !== PoolIdValue || pslverr !== 1'b0) begin
      $error("%s: register read gave %h, error %b, expected %h", Name, prdata, pslverr,
             PoolIdValue);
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
      $display("tb_pool_gate_reset: PASS");
    end else begin
      $display("tb_pool_gate_reset: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule

// Downstream credits returned that were never spent

module tb_ada_credit_surplus;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;
  import bzt_ada_ref_pkg::*;

  `BZT_ADA_HARNESS

  localparam int StepFp32 = 0;
  localparam int StepBf16 = 1;
  localparam int RawFp32 = 2;

  task automatic setup();
    tb.set_lr(32'h3C23_D70A);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(StepFp32, 1'b1, FMT_FP32, 0, 32);
    tb.set_table(StepBf16, 1'b1, FMT_BF16, 32, 32);
    tb.set_table(RawFp32, 1'b0, FMT_FP32, 0, 0);
    tb.state_init(StepFp32, 32'h3DCC_CCCD);
    tb.state_init(StepBf16, 32'h3F00_0000);
    tb.enable(1'b1);
  endtask

  // Enough traffic to need every downstream credit more than once, which
  // must complete with the counts back at their start values
  task automatic traffic(input string what);
    for (int index = 0; index < 60; index++) begin
      row_t row;
      row = row_t'($urandom_range(0, 31));
      case ($urandom_range(0, 3))
        0: tb.lookup(RawFp32, row);
        1: tb.update(StepBf16, row, tb.random_grad(FMT_BF16));
        default: tb.update(StepFp32, row, tb.random_grad(FMT_FP32));
      endcase
    end
    tb.wait_quiet(100000, what);
    tb.check_registers(what);
  endtask

  // Credit pulses added to the row server's own in this cycle. The engine is
  // idle, so the row server returns none of its own.
  task automatic pulse(input logic [MaxTenants-1:0] req_bits, input logic [MaxTenants-1:0] pay_bits);
    tb.extra_req_credit = req_bits;
    tb.extra_pay_credit = pay_bits;
  endtask

  // A surplus while idle: logged once for the cycle if a pulse is at the
  // engine's tenant, ignored otherwise, and the counts stay at their start values
  task automatic surplus_when_idle(input string what, input logic [MaxTenants-1:0] req_bits,
                                   input logic [MaxTenants-1:0] pay_bits);
    logic [MaxTenants-1:0] own;
    own = MaxTenants'(1) << tb.ada_ref.tenant;
    $display("tb_ada_credit_surplus: %s: request credit pulses %b, payload credit pulses %b, tenant %0d",
             what, req_bits[tb.NumTenants-1:0], pay_bits[tb.NumTenants-1:0], tb.ada_ref.tenant);
    tb.clear_errors();
    tb.wait_status_idle(20000, what);
    @(negedge tb.clk);
    pulse(req_bits, pay_bits);
    repeat (8) @(posedge tb.clk);
    if (((req_bits | pay_bits) & own) != '0 &&
        (tb.ada_ref.events.size() != 1 || tb.ada_ref.events[0].code != ADA_ERR_CREDIT_SURPLUS))
      fail($sformatf("tb_ada_credit_surplus: %s: model events %s", what, tb.ada_ref.events_text()));
    tb.check_registers(what);
  endtask

  initial begin
    int other;
    other = tb.NumTenants - 1;
    tb.start("tb_ada_credit_surplus", 1_000_000, 1'b1);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 60;

    // Request and payload credit pulses at the engine's tenant in the first cycle after reset
    $display("tb_ada_credit_surplus: credit pulses of tenant 0 in the first cycle after reset");
    tb.reset_release(1'b0);
    pulse(1, 1);
    repeat (12) @(posedge tb.clk);
    tb.check_registers("surplus in the first cycle");
    setup();
    traffic("traffic after the surplus in the first cycle");

    // Each count alone, both, and other tenants' bits, while idle
    surplus_when_idle("request credit", 1, 0);
    surplus_when_idle("payload credit", 0, 1);
    surplus_when_idle("both credits", 1, 1);
    surplus_when_idle("other tenants", MaxTenants'((1 << tb.NumTenants) - 2),
                      MaxTenants'((1 << tb.NumTenants) - 2));
    traffic("traffic after the surpluses");

    // The tenant changed: the old tenant's bit is ignored, the new one's is logged
    tb.reg_write(AdaRegTenant, 32'(other));
    surplus_when_idle("old tenant after a TENANT write", 1, 1);
    surplus_when_idle("new tenant after a TENANT write", MaxTenants'(1) << other,
                      MaxTenants'(1) << other);
    traffic("traffic of the new tenant");
    tb.finish();
  end

endmodule

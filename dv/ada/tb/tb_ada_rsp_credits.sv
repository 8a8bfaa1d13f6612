// Response credits of every tenant across TENANT writes

module tb_ada_rsp_credits;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  `BZT_ADA_HARNESS

  localparam int StepFp32 = 0;
  localparam int StepBf16 = 1;
  localparam int RawFp32 = 2;
  localparam int RawBf16 = 3;
  localparam int Rows = 64;

  task automatic setup();
    tb.set_lr(32'h3C23_D70A);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(StepFp32, 1'b1, FMT_FP32, 0, Rows);
    tb.set_table(StepBf16, 1'b1, FMT_BF16, Rows, Rows);
    tb.set_table(RawFp32, 1'b0, FMT_FP32, 0, 0);
    tb.set_table(RawBf16, 1'b0, FMT_BF16, 0, 0);
    tb.state_init(StepFp32, 32'h3DCC_CCCD);
    tb.state_init(StepBf16, 32'h3F00_0000);
    tb.enable(1'b1);
  endtask

  // Grant response credits on one tenant's bit and wait until every pulse is counted
  task automatic grant(input int tenant, input int count);
    $display("tb_ada_rsp_credits: %0d response credits granted for tenant %0d", count, tenant);
    tb.u_host.grant_for(tenant, count);
    while (tb.u_host.grants_pending()) @(posedge tb.clk);
    repeat (4) @(posedge tb.clk);
  endtask

  // Requests of the tenant served, each of which spends one response credit:
  // lookups, stepped and raw updates, and an update beyond its region, which
  // the engine answers itself
  task automatic traffic(input int count);
    for (int index = 0; index < count; index++) begin
      int draw;
      row_t row;
      draw = $urandom_range(0, 99);
      row = row_t'($urandom_range(0, 15));
      if (index == count / 2) tb.update(StepFp32, Rows + row, tb.random_grad(FMT_FP32));
      else if (draw < 25) tb.lookup($urandom_range(StepFp32, RawBf16), row);
      else if (draw < 55) tb.update(StepFp32, row, tb.random_grad(FMT_FP32));
      else if (draw < 80) tb.update(StepBf16, row, tb.random_grad(FMT_BF16));
      else tb.update(RawBf16, row, tb.random_grad(FMT_BF16), $urandom_range(0, 3));
    end
  endtask

  // STATUS shows the response credits of the tenant served
  task automatic expect_credits(input string what, input int expected);
    logic [31:0] status;
    tb.reg_read(AdaRegStatus, status);
    if (status[31:24] !== 8'(expected) || tb.ada_ref.rsp_credits_held() != expected)
      fail($sformatf("tb_ada_rsp_credits: %s: STATUS shows %0d response credits, model %0d, expected %0d",
                     what, status[31:24], tb.ada_ref.rsp_credits_held(), expected));
    else
      $display("tb_ada_rsp_credits: %s: %0d response credits held for tenant %0d", what, expected,
               tb.ada_ref.tenant);
  endtask

  task automatic switch_tenant(input int tenant);
    tb.wait_status_idle(20000, $sformatf("before the switch to tenant %0d", tenant));
    tb.reg_write(AdaRegTenant, 32'(tenant));
    tb.reg_expect(AdaRegTenant, 32'(tenant), "TENANT after a write when idle");
    $display("tb_ada_rsp_credits: tenant %0d served", tenant);
  endtask

  // Exactly as many requests as the tenant served holds credits for, which
  // must all complete without a further grant
  task automatic spend_all(input string what);
    int held;
    held = tb.ada_ref.rsp_credits_held();
    traffic(held);
    tb.wait_quiet(50000, what);
    expect_credits({what, ", every credit spent"}, 0);
    tb.check_registers(what);
  endtask

  initial begin
    int last, middle, kept;
    last = tb.NumTenants - 1;
    middle = tb.NumTenants / 2;
    tb.u_host.credit_percent = 0;
    tb.start("tb_ada_rsp_credits", 1_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 80;

    // Credits for several tenants before TENANT is written
    $display("tb_ada_rsp_credits: credits granted for every tenant while tenant 0 is served");
    for (int tenant = 1; tenant < tb.NumTenants; tenant++) grant(tenant, 3 + 2 * tenant);
    grant(0, 2);
    expect_credits("tenant 0 after the grants of every tenant", 2);
    setup();
    switch_tenant(last);
    expect_credits("first switch", 3 + 2 * last);
    spend_all("traffic on the credits granted before TENANT was written");

    // Random grants and traffic, then credits held over a switch and back
    tb.u_host.credit_percent = 100;
    traffic(60);
    tb.wait_quiet(50000, "traffic with random grants");
    tb.u_host.credit_percent = 0;
    repeat (8) @(posedge tb.clk);
    tb.check_registers("credits held before the switches");
    kept = tb.ada_ref.rsp_credits_held();
    $display("tb_ada_rsp_credits: tenant %0d holds %0d response credits", last, kept);

    switch_tenant(1);
    expect_credits("tenant 1 after the switch", 5);
    spend_all("traffic of tenant 1");
    grant(last, 10);
    grant(1, 3);
    grant(middle, 300);
    switch_tenant(last);
    expect_credits("back on the first tenant", kept + 10 > AdaRspCreditMax ? AdaRspCreditMax :
                                                                               kept + 10);
    traffic(kept + 10 > 40 ? 40 : kept + 10);
    tb.wait_quiet(50000, "traffic back on the first tenant");
    tb.check_registers("back on the first tenant");

    switch_tenant(1);
    expect_credits("tenant 1 again", 3);
    spend_all("tenant 1 again");

    // A count saturated while another tenant was served
    switch_tenant(middle);
    expect_credits("tenant with 300 credits granted", AdaRspCreditMax);
    traffic(30);
    tb.wait_quiet(50000, "traffic on a saturated count");
    tb.u_host.credit_percent = 100;
    traffic(30);
    tb.wait_quiet(50000, "traffic with random grants again");
    tb.u_host.credit_percent = 0;
    repeat (8) @(posedge tb.clk);
    tb.check_registers("saturated tenant");

    // Tenant 0 kept its two credits through every switch
    switch_tenant(0);
    expect_credits("tenant 0 at the end", 2);
    spend_all("tenant 0 at the end");
    tb.finish();
  end

endmodule

// Tenant writes under traffic and when idle

module tb_pool_review_p3;
  `include "pool_review_env.svh"

  localparam longint WatchdogCycles = 2000000;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p3: watchdog expired after %0d cycles", WatchdogCycles);
  end

  int tenant_errors = 0;

  task automatic queue_bags(int count);
    for (int index = 0; index < count; index++) begin
      send_plain_bag($urandom_range(1, 24), (Training && $urandom_range(1
                     ) == 0) ? DIR_BACKWARD : DIR_FORWARD, format_e'($urandom_range(1)));
    end
  endtask

  // The log holds a TENANT event, ERR_COUNT counts it and the interrupt is raised
  task automatic check_tenant_logged(int count);
    logic [31:0] value;
    apb_read(PoolRegErrStatus, value);
    if (value[0] !== 1'b1 || value[7:4] !== 4'(POOL_ERR_TENANT) || value[21:8] !== '0 ||
        value[1] !== (count > 1)) begin
      report_error($sformatf("ERR_STATUS %h after %0d refused tenant writes", value, count));
    end
    apb_read(PoolRegErrCount, value);
    if (value != count) report_error($sformatf("ERR_COUNT %0d, expected %0d", value, count));
    apb_read(PoolRegIrqStatus, value);
    if (value[0] !== 1'b1) report_error("IRQ_STATUS not set by a refused tenant write");
    if (irq !== 1'b1) report_error("irq_o low with the error interrupt enabled");
  endtask

  // A TENANT write while requests are outstanding must be refused
  task automatic refused_write_under_traffic(tenant_t new_tenant);
    logic error;
    int   count;
    int   start;
    count = 0;
    start = requests_seen;
    while ((requests_seen < start + 40 || (rsp_pending.size() == 0 && pay_waiting.size() == 0)) &&
           count < 100000) begin
      @(negedge clk);
      count++;
    end
    if (rsp_pending.size() == 0 && pay_waiting.size() == 0) begin
      report_error("no request outstanding at the tenant write");
    end
    apb_write(PoolRegTenant, 32'(new_tenant), error);
    if (error !== 1'b1) report_error("TENANT write under traffic not refused");
    tenant_errors++;
    begin
      logic [31:0] value;
      apb_read(PoolRegTenant, value);
      if (value[2:0] !== tenant)
        report_error($sformatf("TENANT reads %0d after a refused write", value[2:0]));
    end
  endtask

  // Stop the stream, wait for idle, and write the tenant
  task automatic switch_tenant(tenant_t new_tenant);
    logic [31:0] value;
    int          polls;
    wait_done("traffic before the switch", 400000);
    apb_write_ok(PoolRegCtrl, 32'h0);
    foreign_percent = 0;
    stray_credit_percent = 0;
    polls = 0;
    do begin
      apb_read(PoolRegStatus, value);
      polls++;
    end while (value[0] !== 1'b1 && polls < 1000);
    if (value[0] !== 1'b1) report_error("STATUS.idle never set");
    if (value[15:8] !== '0 || value[23:16] !== ReqCredits || value[27:24] !== PayCredits) begin
      report_error($sformatf("STATUS %h when idle", value));
    end
    apb_write_ok(PoolRegTenant, 32'(new_tenant));
    tenant = new_tenant;
    apb_read(PoolRegTenant, value);
    if (value[2:0] !== new_tenant) report_error($sformatf("TENANT reads %0d", value[2:0]));
    foreign_percent = 5;
    stray_credit_percent = 2;
    apb_write_ok(PoolRegCtrl, 32'h1);
  endtask

  initial begin
    tenant_t first_tenant;
    tenant_t second_tenant;
    logic    error;
    start_env();
    first_tenant  = tenant_t'($urandom_range(1, NumTenants - 1));
    second_tenant = tenant_t'((first_tenant + $urandom_range(1, NumTenants - 1)) % NumTenants);
    configure({$urandom(), $urandom()}, first_tenant);
    apb_write_ok(PoolRegErrClear, 32'h0);
    apb_write_ok(PoolRegIrqEnable, 32'h1);
    min_latency = 100;
    max_latency = 400;
    foreign_percent = 5;
    stray_credit_percent = 2;

    $display("tb_pool_review_p3: TENANT write under traffic of tenant %0d", first_tenant);
    queue_bags(60);
    refused_write_under_traffic(second_tenant);
    check_tenant_logged(1);
    wait_done("traffic after the refused write", 400000);

    if (NumTenants < MaxTenants) begin
      $display("tb_pool_review_p3: TENANT write above the tenants of the build, while idle");
      apb_write(PoolRegTenant, 32'(NumTenants + $urandom_range(0, MaxTenants - NumTenants - 1)),
                error);
      if (error !== 1'b1) report_error("TENANT write of a tenant not built was taken");
      tenant_errors++;
    end

    $display("tb_pool_review_p3: TENANT write when idle, to tenant %0d", second_tenant);
    switch_tenant(second_tenant);
    queue_bags(60);
    refused_write_under_traffic(first_tenant);
    check_tenant_logged(tenant_errors);
    wait_done("traffic of the new tenant", 400000);

    $display("tb_pool_review_p3: back to tenant %0d", first_tenant);
    switch_tenant(first_tenant);
    apb_write_ok(PoolRegIrqStatus, 32'h1);
    if (irq !== 1'b0) report_error("irq_o high after IRQ_STATUS was cleared");
    queue_bags(30);
    wait_done("traffic of the first tenant again", 400000);

    summary("tb_pool_review_p3");
    $display(
        "tb_pool_review_p3: %0d refused tenant writes, %0d foreign responses, %0d stray credits",
        tenant_errors, foreign_sent, stray_credits);
    if (foreign_sent < 20 || stray_credits < 20)
      report_error("too few foreign responses or stray credits");
    if (errors == 0) $display("tb_pool_review_p3: PASS");
    else $fatal(1, "tb_pool_review_p3: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

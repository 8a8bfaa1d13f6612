// Reset of the engine and its row server together, in mid-traffic

module tb_pool_review_p4;
  `include "pool_review_env.svh"

  localparam longint WatchdogCycles = 3000000;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p4: watchdog expired after %0d cycles", WatchdogCycles);
  end

  int resets = 0;
  int reset_cycles = 0;
  int mid_payload_resets = 0;

  function automatic void check_reset_outputs(string when);
    if (idx_tready !== 1'b0 || out_tvalid !== 1'b0 || req_valid !== 1'b0 ||
        rsp_tready !== 1'b0 || rsp_credit !== '0 || irq !== 1'b0 || pready !== 1'b0 ||
        (Training && (grad_tready !== 1'b0 || pay_tvalid !== 1'b0))) begin
      report_error($sformatf(
                   "%s: idx_tready %b grad_tready %b out_tvalid %b req_valid %b pay_tvalid %b rsp_tready %b rsp_credit %b irq %b pready %b",
                   when,
                   idx_tready,
                   grad_tready,
                   out_tvalid,
                   req_valid,
                   pay_tvalid,
                   rsp_tready,
                   rsp_credit,
                   irq,
                   pready
                   ));
    end
  endfunction

  task automatic queue_bags(int count, int backward_percent);
    for (int index = 0; index < count; index++) begin
      send_plain_bag($urandom_range(1, 32), (Training && $urandom_range(99
                     ) < backward_percent) ? DIR_BACKWARD : DIR_FORWARD, format_e'($urandom_range(1
                     )));
    end
  endtask

  // Reset the engine and the row server in the middle of a cycle, restart
  // the model, queue new traffic so that every source presents a transfer in
  // the first cycle after reset, then configure and check that traffic
  task automatic reset_and_restart(int cycles, int backward_percent);
    logic    [31:0] value;
    logic    [63:0] next_formats;
    tenant_t        next_tenant;
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    check_reset_outputs("in reset");
    clear_env();
    forward_bags  = 0;
    backward_bags = 0;
    error_bags    = 0;
    refused_log.delete();
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      #1;
      check_reset_outputs("in reset");
      reset_cycles++;
    end

    // New traffic, with the formats and tenant it will be configured with
    next_formats = {$urandom(), $urandom()};
    next_tenant  = tenant_t'($urandom_range(NumTenants - 1));
    formats      = next_formats;
    tenant       = next_tenant;
    queue_bags(20, backward_percent);
    idx_gap_percent  = 0;
    grad_gap_percent = 0;
    release_reset();
    resets++;

    // First cycle after reset: every source presents, nothing is taken
    @(negedge clk);
    #1;
    if (idx_tvalid !== 1'b1 || (Training && grad_q.size() > 0 && grad_tvalid !== 1'b1)) begin
      report_error("sources do not present in the first cycle after reset");
    end
    if (idx_tready !== 1'b0 || rsp_tready !== 1'b0 || (Training && grad_tready !== 1'b0)) begin
      report_error($sformatf(
                   "ready in the first cycle after reset: idx %b grad %b rsp %b",
                   idx_tready,
                   grad_tready,
                   rsp_tready
                   ));
    end
    idx_gap_percent  = 10;
    grad_gap_percent = 10;

    // An APB access starting in the second half of the first cycle
    apb_read(PoolRegStatus, value);
    if (value !== (Training ? {4'h0, 4'(PayCredits), 8'(ReqCredits), 8'h00, 8'h01} :
                              {8'h00, 8'(ReqCredits), 8'h00, 8'h01})) begin
      report_error($sformatf("STATUS %h after reset", value));
    end
    apb_read(PoolRegCtrl, value);
    if (value !== 32'h0) report_error($sformatf("CTRL %h after reset", value));
    apb_write_ok(PoolRegFormatLo, next_formats[31:0]);
    apb_write_ok(PoolRegFormatHi, next_formats[63:32]);
    apb_write_ok(PoolRegTenant, 32'(next_tenant));
    apb_write_ok(PoolRegCtrl, 32'h1);
  endtask

  // Wait for traffic to be under way, or for a payload to be half sent
  task automatic wait_traffic(int requests, bit mid_payload);
    int count;
    int start;
    count = 0;
    start = requests_seen;
    while (count < 200000 && (requests_seen < start + requests ||
                              (mid_payload && pay_beat_index == 0))) begin
      @(negedge clk);
      count++;
    end
    if (mid_payload && pay_beat_index != 0) mid_payload_resets++;
  endtask

  initial begin
    start_env();
    configure({$urandom(), $urandom()}, tenant_t'($urandom_range(NumTenants - 1)));
    min_latency = 20;
    max_latency = 300;

    $display("tb_pool_review_p4: reset under forward traffic");
    queue_bags(40, 0);
    wait_traffic(100, 1'b0);
    reset_and_restart($urandom_range(1, 5), 0);
    wait_done("forward traffic after reset", 400000);

    $display("tb_pool_review_p4: reset between the beats of a payload");
    queue_bags(40, 100);
    wait_traffic(60, Training);
    reset_and_restart($urandom_range(1, 5), 100);
    wait_done("backward traffic after reset", 400000);

    $display("tb_pool_review_p4: reset with the output stopped and the ring full");
    out_ready_percent = 0;
    queue_bags(60, 50);
    wait_traffic(NumSlots / 2, 1'b0);
    out_ready_percent = 80;
    reset_and_restart($urandom_range(1, 5), 50);
    wait_done("mixed traffic after reset", 400000);

    $display("tb_pool_review_p4: reset with gradient rows half taken");
    grad_gap_percent = 70;
    queue_bags(30, 100);
    wait_traffic(20, 1'b0);
    reset_and_restart(1, 50);
    wait_done("traffic after a one-cycle reset", 400000);

    check_counters(0);
    summary("tb_pool_review_p4");
    $display("tb_pool_review_p4: %0d resets, %0d cycles in reset, %0d between payload beats",
             resets, reset_cycles, mid_payload_resets);
    if (resets != 4 || (Training && mid_payload_resets < 1))
      report_error("resets not where planned");
    if (errors == 0) $display("tb_pool_review_p4: PASS");
    else $fatal(1, "tb_pool_review_p4: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

// Quota module test

module tb_quota;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned PoolSize = 16;
  localparam int unsigned CountW = $clog2(PoolSize + 1);
  localparam int unsigned Cycles = 20000;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  quota_cfg_t [NumTenants-1:0]         cfg;
  logic                                take;
  logic [1:0]                          take_tenant;
  logic [NumTenants-1:0][0:0]          release_count;
  logic [NumTenants-1:0]               can_take;
  logic [NumTenants-1:0][CountW-1:0]   count;
  logic [CountW-1:0]                   free_entries;

  int                                  model_count[NumTenants];
  int                                  errors = 0;
  int                                  takes = 0;
  int                                  refusals = 0;

  bzt_quota #(
    .NumTenants(NumTenants),
    .PoolSize  (PoolSize)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .take_i       (take),
    .take_tenant_i(take_tenant),
    .release_i    (release_count),
    .can_take_o   (can_take),
    .count_o      (count),
    .free_o       (free_entries)
  );

  always #5 clk = ~clk;

  // Reference rule: below the minimum, or below the cap with a spare entry
  function automatic bit model_can_take(int tenant);
    int used = 0;
    int owed = 0;
    for (int other = 0; other < NumTenants; other++) begin
      used += model_count[other];
      if (cfg[other].min > model_count[other]) owed += cfg[other].min - model_count[other];
    end
    if (used >= PoolSize) return 0;
    if (model_count[tenant] < cfg[tenant].min) return 1;
    return (model_count[tenant] < cfg[tenant].cap) && (used + owed < PoolSize);
  endfunction

  task automatic check_outputs();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (can_take[tenant] !== model_can_take(tenant)) begin
        $error("tenant %0d can_take %0b expected %0b", tenant, can_take[tenant],
               model_can_take(tenant));
        errors++;
      end
      if (count[tenant] !== CountW'(model_count[tenant])) begin
        $error("tenant %0d count %0d expected %0d", tenant, count[tenant], model_count[tenant]);
        errors++;
      end
    end
  endtask

  initial begin
    // Set minimums of 2, 2, 1, 0 and caps of 8, 16, 4, 16
    cfg[0] = '{min: 8'd2, cap: 8'd8};
    cfg[1] = '{min: 8'd2, cap: 8'd16};
    cfg[2] = '{min: 8'd1, cap: 8'd4};
    cfg[3] = '{min: 8'd0, cap: 8'd16};
    take = 1'b0;
    take_tenant = '0;
    release_count = '0;
    foreach (model_count[tenant]) model_count[tenant] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_quota: running %0d random cycles", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check_outputs();

      // Draw a take and releases
      take_tenant = 2'($urandom_range(NumTenants - 1));
      take = 1'b0;
      if ($urandom_range(99) < 60) begin
        if (can_take[take_tenant]) begin
          take = 1'b1;
          takes++;
        end else begin
          refusals++;
        end
      end
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        release_count[tenant] = (model_count[tenant] > 0) && ($urandom_range(99) < 12);
      end

      @(posedge clk);
      #1;
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        model_count[tenant] -= int'(release_count[tenant]);
      end
      if (take) model_count[take_tenant]++;
      take = 1'b0;
      release_count = '0;

      // Change the caps now and then, as software may
      if (cycle == Cycles / 2) cfg[3].cap = 8'd3;

      // Caps above the pool size mean no cap
      if (cycle == 3 * Cycles / 4) begin
        cfg[1].cap = 8'd32;
        cfg[3].cap = 8'd255;
      end
    end

    $display("tb_quota: %0d takes, %0d refusals", takes, refusals);
    if (takes < 1000 || refusals < 100) begin
      $error("too little traffic exercised the rule");
      errors++;
    end
    if (errors == 0) $display("tb_quota: PASS");
    else $fatal(1, "tb_quota: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

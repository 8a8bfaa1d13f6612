// Common parts of the tenant isolation tests, included in each test module

`ifdef BZT_LAYOUT
  localparam int Tenants = LayoutTenants;
`else
  localparam int Tenants = MaxTenants;
`endif

  `BZT_HARNESS

  bzt_tenant_monitor #(
    .NumTenants(Tenants)
  ) monitor (
    .clk_i       (tb.clk),
    .rst_ni      (tb.rst_n),
    .req_valid_i (tb.req_valid),
    .req_tenant_i(tb.req_tenant),
    .req_table_i (tb.req_table),
    .req_row_i   (tb.req_row),
    .req_tag_i   (tb.req_tag),
    .req_opcode_i(tb.req_opcode),
    .req_credit_i(tb.req_credit),
    .rsp_tvalid_i(tb.rsp_tvalid),
    .rsp_tready_i(tb.rsp_tready),
    .rsp_tid_i   (tb.rsp_tid),
    .rsp_tlast_i (tb.rsp_tlast),
    .rsp_tuser_i (tb.rsp_tuser),
    .arvalid_i   (tb.arvalid),
    .arready_i   (tb.arready),
    .arid_i      (tb.arid),
    .araddr_i    (tb.araddr),
    .rvalid_i    (tb.rvalid),
    .rready_i    (tb.rready),
    .rid_i       (tb.rid),
    .rlast_i     (tb.rlast),
    .awvalid_i   (tb.awvalid),
    .awready_i   (tb.awready),
    .awaddr_i    (tb.awaddr)
  );

  typedef logic [31:0] counters_t[7];

  // Read every counter of a tenant
  task automatic read_counters(input int tenant, output counters_t values);
    for (int counter = 0; counter < 7; counter++) tb.u_apb.read_counter(tenant, counter_e'(counter), values[counter]);
  endtask

  // Compare the change of each counter with its expected change, -1 for any
  task automatic check_counters(input string what, input int tenant, input counters_t earlier,
                                input counters_t later, input int expected[7]);
    string names[7] = '{"HITS", "MISSES", "ADMITS", "REJECTS", "WB_BYTES", "STALLS", "DECERRS"};
    for (int counter = 0; counter < 7; counter++) begin
      int change;
      change = int'(later[counter] - earlier[counter]);
      if (expected[counter] >= 0 && change != expected[counter]) begin
        fail($sformatf("%s: %s, tenant %0d %s changed by %0d, expected %0d", tb.test_name, what, tenant,
                       names[counter], change, expected[counter]));
      end
    end
  endtask

  function automatic bit tenant_busy(input int tenant);
    return host_busy[tenant] || host_queue[tenant].size() > 0 || ref_model.outstanding(tenant) > 0;
  endfunction

  // Wait until every request of one tenant was sent and answered
  task automatic wait_tenant(input int tenant, input longint unsigned timeout, input string what);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (tenant_busy(tenant) && cycle - start_cycle < timeout) @(posedge tb.clk);
    if (tenant_busy(tenant)) begin
      fail($sformatf("%s: %s, tenant %0d not drained in %0d cycles, %0d outstanding", tb.test_name, what,
                     tenant, timeout, ref_model.outstanding(tenant)));
    end
  endtask

  function automatic key_t key_of(input int table_id, input row_t row);
    key_t key;
    key.table_id = table_t'(table_id);
    key.row = row;
    return key;
  endfunction

  // Largest delay that other tenants may add to a quiet tenant's request, from the Interface
  // specification (section Isolation between tenants). Count only the other tenants that send requests.
  // The bound holds only while none of them has an operation in the data array or a write waiting, and
  // while the quiet tenant sends no update, so a test keeps its traffic to that while it checks.
  function automatic longint unsigned interference_bound(input int other_weights, input int other_tenants,
                                                         input int other_mshrs, input bit walking);
    longint unsigned slots, issue, picks, replay, port;
    slots = longint'(other_weights + other_tenants - 1);
    issue = 4 * slots + 3 + (walking ? 4 * (slots + 1) : 0);
    picks = slots;
    replay = (other_mshrs > 0) ? 4 * (longint'(other_mshrs) + 2) : 0;
    port = 4 * longint'(other_tenants) + 3;
    $display("%s: isolation bound %0d = issue %0d + AR picks %0d + replay %0d + port %0d", tb.test_name,
             issue + picks + replay + port, issue, picks, replay, port);
    return issue + picks + replay + port;
  endfunction

  // Check each miss of a tenant against its largest miss alone plus the bound
  task automatic check_latency(input string what, input string measure, input int tenant,
                               input longint unsigned alone_largest, input longint unsigned bound);
    longint unsigned largest;
    real mean;
    int count;
    monitor.miss_figures(tenant, largest, mean, count);
    $display("%s: %s, tenant %0d, %0d misses, latency less memory time mean %0.1f largest %0d, limit %0d",
             tb.test_name, what, tenant, count, mean, largest, alone_largest + bound);
    $display("MEASURE %s=%0d alone=%0d limit=%0d", measure, largest, alone_largest, alone_largest + bound);
    if (count == 0) fail($sformatf("%s: %s, tenant %0d had no miss to measure", tb.test_name, what, tenant));
    if (largest > alone_largest + bound) begin
      fail($sformatf("%s: %s, tenant %0d miss took %0d cycles less memory time, limit %0d alone plus %0d",
                     tb.test_name, what, tenant, largest, alone_largest, bound));
    end
  endtask

  // The bound assumes that the quiet tenant never needs more than its minimums, so check that it did not
  task automatic check_minimums(input string what, input int tenant, input int mshr_minimum, input int row_minimum);
    $display("%s: %s, tenant %0d held at most %0d reads and %0d response rows, minimums %0d and %0d", tb.test_name,
             what, tenant, monitor.ar_outstanding_max[tenant], monitor.rows_held_max[tenant], mshr_minimum,
             row_minimum);
    if (monitor.ar_outstanding_max[tenant] > mshr_minimum || monitor.rows_held_max[tenant] > row_minimum) begin
      fail($sformatf("%s: %s, tenant %0d went past its minimums, so the isolation bound does not apply", tb.test_name,
                     what, tenant));
    end
  endtask

  task automatic set_quota(input int tenant, input logic [ApbAddrW-1:0] register, input int minimum,
                           input int cap);
    tb.u_apb.write(tb.u_apb.tenant_reg(tenant, register), (32'(cap) << 8) | 32'(minimum));
  endtask

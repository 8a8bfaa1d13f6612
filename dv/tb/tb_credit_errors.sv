// Requests and payloads without a credit

module tb_credit_errors;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  // Tenant driven through the direct inputs of the port, and its table
  localparam int Direct = 1;
  localparam int DirectTable = 1;
  localparam int Saturated = 2;

  // Credits the test holds for the direct tenant, and the pulses returned
  int request_credits;
  int payload_credits;
  int request_pulses;
  int payload_pulses;
  int requests_accepted;
  int updates_accepted;
  tag_t next_tag;

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.running) begin
      if (tb.req_credit[Direct]) begin
        request_credits++;
        request_pulses++;
      end
      if (tb.pay_credit[Direct]) begin
        payload_credits++;
        payload_pulses++;
      end
    end
  end

  // Present one request of the direct tenant. A request sent without a credit must not be
  // accepted, so the model does not expect its response.
  task automatic present_request(input int tenant, input int table_id, input row_t row,
                                 input opcode_e opcode, input row_data_t payload, input bit credited,
                                 input bit with_beat = 1'b0, input data_t beat = '0);
    if (credited) begin
      while (request_credits == 0) @(posedge tb.clk);
    end
    while (ref_model.tag_busy(tenant < tb.NumTenants ? tenant : 0, next_tag)) next_tag++;
    @(negedge tb.clk);
    tb.u_port.direct_req = '{tenant_t'(tenant), table_t'(table_id), row, next_tag, opcode};
    tb.u_port.direct_req_valid = 1'b1;
    if (with_beat) begin
      tb.u_port.direct_pay_valid = 1'b1;
      tb.u_port.direct_pay_tid = tenant_t'(tenant);
      tb.u_port.direct_pay_data = beat;
      tb.u_port.direct_pay_last = 1'b0;
    end
    if (credited) begin
      ref_model.accept(tenant, table_id, row, next_tag, opcode, payload, cycle);
      request_credits--;
      requests_accepted++;
      if (opcode == OP_UPDATE) updates_accepted++;
    end
    next_tag++;
    @(negedge tb.clk);
    tb.u_port.direct_req_valid = 1'b0;
    tb.u_port.direct_pay_valid = 1'b0;
  endtask

  // Send the four beats of one payload, from the beat given on
  task automatic send_payload(input int tenant, input row_data_t payload, input bit credited,
                              input int first_beat = 0);
    if (credited && first_beat == 0) begin
      while (payload_credits == 0) @(posedge tb.clk);
      payload_credits--;
    end
    for (int beat = first_beat; beat < BeatsPerRow; beat++) begin
      @(negedge tb.clk);
      if (!tb.pay_tready) fail("tb_credit_errors: pay_tready_o low out of reset");
      tb.u_port.direct_pay_valid = 1'b1;
      tb.u_port.direct_pay_tid = tenant_t'(tenant);
      tb.u_port.direct_pay_data = payload[beat*DataW+:DataW];
      tb.u_port.direct_pay_last = beat == BeatsPerRow - 1;
    end
    @(negedge tb.clk);
    tb.u_port.direct_pay_valid = 1'b0;
  endtask

  // Check the error log and its count, then clear them
  task automatic expect_log(input string what, input err_code_e code, input int tenant,
                            input int table_id, input row_t row, input int count, input bit overflow);
    logic [31:0] status, logged_row, logged_count, irq_status;
    repeat (10) @(posedge tb.clk);
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    tb.u_apb.read(RegErrCount, logged_count);
    tb.u_apb.read(RegIrqStatus, irq_status);
    if (!status[0] || status[7:4] != code || int'(status[10:8]) != tenant || int'(status[21:16]) != table_id ||
        logged_row[27:0] != row || status[1] != overflow) begin
      fail($sformatf("tb_credit_errors: %s: log %h row %0d, expected code %0d tenant %0d table %0d row %0d overflow %0d",
                     what, status, logged_row[27:0], code, tenant, table_id, row, overflow));
    end
    if (int'(logged_count) != count) begin
      fail($sformatf("tb_credit_errors: %s: ERR_COUNT %0d, expected %0d", what, logged_count, count));
    end
    if (!irq_status[0] || tb.irq !== 1'b1) begin
      fail($sformatf("tb_credit_errors: %s: error interrupt not raised (IRQ_STATUS %h)", what, irq_status));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h1);
  endtask

  task automatic expect_no_error(input string what);
    logic [31:0] logged_count;
    tb.u_apb.read(RegErrCount, logged_count);
    if (logged_count != 0) fail($sformatf("tb_credit_errors: %s: ERR_COUNT %0d, expected 0", what, logged_count));
  endtask

  task automatic expect_pulses(input string what);
    if (request_pulses != requests_accepted || payload_pulses != updates_accepted) begin
      fail($sformatf("tb_credit_errors: %s: %0d request and %0d payload credits returned for %0d requests and %0d updates",
                     what, request_pulses, payload_pulses, requests_accepted, updates_accepted));
    end
  endtask

  initial begin
    row_data_t payloads[$];
    row_data_t dropped;
    int waited, last_outstanding, started;
    tb.start("tb_credit_errors", 1_000_000);
    tb.hosts_default();
    tb.default_tables(4096);
    host_direct[Direct] = 1'b1;
    request_credits = ReqQueueDepth;
    payload_credits = PayloadRows;
    next_tag = 0;
    tb.u_apb.write(RegIrqEnable, 32'h1);

    // Payload while every payload row is held
    $display("tb_credit_errors: payload without a credit");
    for (int index = 0; index < PayloadRows; index++) begin
      payloads.push_back(random_payload(1'b0));
      send_payload(Direct, payloads[index], 1'b1);
    end
    repeat (20) @(posedge tb.clk);
    dropped = random_payload(1'b0);
    send_payload(Direct, dropped, 1'b0);
    expect_log("payload over its rows", ERR_NO_PAY_CREDIT, Direct, 0, 0, 1, 1'b0);

    // The held payloads go to the next updates in order, and the dropped one to none
    $display("tb_credit_errors: updates take the held payloads");
    for (int index = 0; index < PayloadRows; index++) begin
      present_request(Direct, DirectTable, row_t'(10 + index), OP_UPDATE, payloads[index], 1'b1);
    end
    payloads.delete();
    payloads.push_back(random_payload(1'b0));
    present_request(Direct, DirectTable, row_t'(10 + PayloadRows), OP_UPDATE, payloads[0], 1'b1);
    send_payload(Direct, payloads[0], 1'b1);
    for (int index = 0; index <= PayloadRows; index++) begin
      present_request(Direct, DirectTable, row_t'(10 + index), OP_LOOKUP, '0, 1'b1);
    end
    tb.wait_idle(100000, "updates with held payloads");
    expect_no_error("updates with held payloads");
    expect_pulses("updates with held payloads");

    // Request while the queue is full of updates without their payloads
    $display("tb_credit_errors: request to a full queue");
    payloads.delete();
    for (int index = 0; index < ReqQueueDepth; index++) begin
      payloads.push_back(random_payload(1'b0));
      present_request(Direct, DirectTable, row_t'(40 + index), OP_UPDATE, payloads[index], 1'b1);
    end
    repeat (20) @(posedge tb.clk);
    present_request(Direct, DirectTable, row_t'(777), OP_LOOKUP, '0, 1'b0);
    expect_log("request to a full queue", ERR_NO_CREDIT, Direct, DirectTable, 777, 1, 1'b0);
    foreach (payloads[index]) send_payload(Direct, payloads[index], 1'b1);
    tb.wait_idle(100000, "full queue drained");
    expect_no_error("full queue drained");
    expect_pulses("full queue drained");

    // Use up the response credits the host has granted, then hold the tenant at two response rows
    $display("tb_credit_errors: request and payload errors in one cycle");
    host_cfg[Direct].credit_percent = 0;
    repeat (4) @(posedge tb.clk);
    started = tb.u_port.g_host[Direct].u_host.response_credits;
    for (int index = 0; index < started; index++) begin
      present_request(Direct, DirectTable, row_t'(index % 64), OP_LOOKUP, '0, 1'b1);
    end
    tb.wait_idle(100000, "response credits used up");
    tb.u_apb.write(tb.u_apb.tenant_reg(Direct, RegTenantRspQuota), {16'h0, 8'd2, 8'd1});
    present_request(Direct, DirectTable, row_t'(1), OP_LOOKUP, '0, 1'b1);
    present_request(Direct, DirectTable, row_t'(2), OP_LOOKUP, '0, 1'b1);
    payloads.delete();
    for (int index = 0; index < ReqQueueDepth; index++) begin
      payloads.push_back(random_payload(1'b0));
      present_request(Direct, DirectTable, row_t'(200 + index), OP_UPDATE, payloads[index], 1'b1);
    end
    for (int index = 0; index < PayloadRows; index++) send_payload(Direct, payloads[index], 1'b1);
    repeat (20) @(posedge tb.clk);
    if (ref_model.outstanding(Direct) != ReqQueueDepth + 2) begin
      fail($sformatf("tb_credit_errors: %0d responses of tenant %0d left without credits, expected none",
                     ReqQueueDepth + 2 - ref_model.outstanding(Direct), Direct));
    end
    dropped = random_payload(1'b0);
    present_request(Direct, DirectTable, row_t'(888), OP_UPDATE, '0, 1'b0, 1'b1, dropped[DataW-1:0]);
    send_payload(Direct, dropped, 1'b0, 1);
    expect_log("request and payload in one cycle", ERR_NO_CREDIT, Direct, DirectTable, 888, 2, 1'b1);
    host_cfg[Direct].credit_percent = 100;
    for (int index = PayloadRows; index < ReqQueueDepth; index++) send_payload(Direct, payloads[index], 1'b1);
    tb.wait_idle(100000, "rows and payloads drained");
    expect_no_error("rows and payloads drained");
    expect_pulses("rows and payloads drained");
    tb.u_apb.write(tb.u_apb.tenant_reg(Direct, RegTenantRspQuota),
                   {16'h0, 8'(tb.NumRespRows), 8'(tb.NumRespRows / (2 * tb.NumTenants))});

    // Tenant numbers past the build's tenants, where the port has room for them
    if (tb.NumTenants < MaxTenants) begin
      $display("tb_credit_errors: request and payload of tenant %0d", tb.NumTenants);
      present_request(tb.NumTenants, DirectTable, row_t'(99), OP_LOOKUP, '0, 1'b0);
      expect_log("request of a missing tenant", ERR_NO_CREDIT, tb.NumTenants, DirectTable, 99, 1, 1'b0);
      send_payload(tb.NumTenants, random_payload(1'b0), 1'b0);
      expect_log("payload of a missing tenant", ERR_NO_PAY_CREDIT, tb.NumTenants, 0, 0, BeatsPerRow,
                 BeatsPerRow > 1);
    end

    // Response credits granted with nothing to answer saturate at 255
    $display("tb_credit_errors: response credits past 255");
    host_cfg[Saturated].credit_limit = 300;
    while (tb.u_port.g_host[Saturated].u_host.response_credits < 300) @(posedge tb.clk);
    host_cfg[Saturated].credit_percent = 0;
    repeat (4) @(posedge tb.clk);
    for (int index = 0; index < 300; index++) tb.lookup(Saturated, Saturated, row_t'(index));
    waited = 0;
    last_outstanding = -1;
    while (waited < 6000) begin
      repeat (200) @(posedge tb.clk);
      if (int'(ref_model.outstanding(Saturated)) != last_outstanding) waited = 0;
      else waited += 200;
      last_outstanding = ref_model.outstanding(Saturated);
    end
    started = 300 - int'(ref_model.outstanding(Saturated)) - int'(host_queue[Saturated].size());
    $display("tb_credit_errors: %0d of 300 lookups answered on 300 credits granted", started);
    if (tb.u_port.g_host[Saturated].u_host.responses_started != 255) begin
      fail($sformatf("tb_credit_errors: %0d responses started on 300 credits granted while idle, expected 255",
                     tb.u_port.g_host[Saturated].u_host.responses_started));
    end
    host_cfg[Saturated].credit_percent = 100;
    tb.wait_idle(200000, "saturated credits drained");

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

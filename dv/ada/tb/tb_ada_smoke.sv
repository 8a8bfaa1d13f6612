// Adagrad engine top-level smoke test

`include "bzt_tb_ports.svh"

module tb_ada_smoke #(
    parameter int unsigned NumTenants = bzt_pkg::LayoutTenants,
    parameter int unsigned StateRows = bzt_ada_pkg::LayoutStateRows,
    parameter string Name = "tb_ada_smoke"
);
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_ada_ref_pkg::*;

  localparam int unsigned Requests = 400;
  localparam int unsigned ServerLatency = 20;
  localparam int unsigned WatchdogCycles = 200000;
  localparam tenant_t Tenant = tenant_t'(NumTenants - 1);
  localparam int unsigned HostReqCredits = AdaIntakeDepth;
  localparam int unsigned HostPayCredits = AdaPendingRows;

  // Tables: two with Adagrad, two raw, one format each
  localparam int unsigned NumTestTables = 4;
  localparam bit TableAdagrad[NumTestTables] = '{1'b1, 1'b1, 1'b0, 1'b0};
  localparam format_e TableFormat[NumTestTables] = '{FMT_FP32, FMT_BF16, FMT_FP32, FMT_BF16};
  localparam int unsigned TableBase[NumTestTables] = '{0, StateRows - 16, 0, 0};
  localparam int unsigned TableRows[NumTestTables] = '{16, 16, 0, 0};

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;

  logic                       host_req_valid = 1'b0;
  logic                       host_req_ready;
  req_t                       host_req = '0;
  tenant_t                    host_req_tenant;
  table_t                     host_req_table;
  row_t                       host_req_row;
  tag_t                       host_req_tag;
  logic                       host_req_opcode;
  logic      [NumTenants-1:0] host_req_credit;
  logic                       host_pay_tvalid = 1'b0;
  logic                       host_pay_tready;
  data_t                      host_pay_tdata = '0;
  tenant_t                    host_pay_tid = '0;
  logic                       host_pay_tlast = 1'b0;
  logic      [NumTenants-1:0] host_pay_credit;
  logic                       host_rsp_tvalid;
  logic                       host_rsp_tready = 1'b0;
  data_t                      host_rsp_tdata;
  tenant_t                    host_rsp_tid;
  logic                       host_rsp_tlast;
  logic      [  RspUserW-1:0] host_rsp_tuser;
  logic      [NumTenants-1:0] host_rsp_credit = '0;

  logic                       row_req_valid;
  logic                       row_req_ready = 1'b1;
  tenant_t                    row_req_tenant;
  table_t                     row_req_table;
  row_t                       row_req_row;
  tag_t                       row_req_tag;
  logic                       row_req_opcode;
  logic      [NumTenants-1:0] row_req_credit = '0;
  logic                       row_pay_tvalid;
  logic                       row_pay_tready = 1'b1;
  data_t                      row_pay_tdata;
  tenant_t                    row_pay_tid;
  logic                       row_pay_tlast;
  logic      [NumTenants-1:0] row_pay_credit = '0;
  logic                       row_rsp_tvalid = 1'b0;
  logic                       row_rsp_tready;
  data_t                      row_rsp_tdata = '0;
  tenant_t                    row_rsp_tid = '0;
  logic                       row_rsp_tlast = 1'b0;
  rsp_user_t                  row_rsp_tuser = '0;
  logic      [NumTenants-1:0] row_rsp_credit;

  logic                       psel = 1'b0;
  logic                       penable = 1'b0;
  logic                       pwrite = 1'b0;
  logic      [  ApbAddrW-1:0] paddr = '0;
  logic      [          31:0] pwdata = '0;
  logic      [           3:0] pstrb = 4'hF;
  logic      [           2:0] pprot = 3'b000;
  logic                       pready;
  logic      [          31:0] prdata;
  logic                       pslverr;
  logic                       irq;

  // Fields of the request on the signals that the port macro names
  assign host_req_tenant = host_req.tenant;
  assign host_req_table  = host_req.table_id;
  assign host_req_row    = host_req.row;
  assign host_req_tag    = host_req.tag;
  assign host_req_opcode = host_req.opcode;

  // Give a netlist no size parameters, since it has the layout size built in
`ifdef BZT_NETLIST
  `define BZT_ADA_SMOKE_SIZE

  initial
    if (NumTenants != LayoutTenants || StateRows != LayoutStateRows)
      $fatal(1, "%s: the netlist is built at the layout size only", Name);
`else
  `define BZT_ADA_SMOKE_SIZE #(.NumTenants(NumTenants), .StateRows(StateRows))
`endif

  // Keep the instance on one line, where the layout flow's port check looks
  // for width findings
  bzt_ada_top `BZT_ADA_SMOKE_SIZE u_dut (`BZT_ADA_PORTS_TOP(host_, row_, ));

  always #5 clk = ~clk;

  bzt_ada_ref_model model;
  int errors = 0;
  longint unsigned now = 0;

  function automatic void fail(string message);
    $error("%s: %s", Name, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    now++;
    if (now > WatchdogCycles) $fatal(1, "%s: watchdog expired after %0d cycles", Name, now);
  end

  // ---------------------------------------------------------------------------
  // Host and row server state, updated by the monitor at each edge
  // ---------------------------------------------------------------------------

  // Host: requests and payload rows to send, credits held
  req_t            plan_reqs                         [$];
  ada_row_t        plan_rows                         [$];
  bit              irq_seen = 1'b0;
  int              host_req_credits = HostReqCredits;
  int              host_pay_credits = HostPayCredits;
  int              pay_beat = 0;
  bit              pay_started = 1'b0;
  longint unsigned responses_seen = 0;

  // Latency of the first lookup, from the host port to the row port
  longint unsigned probe_presented = 0;
  longint unsigned probe_forwarded = 0;
  tag_t            probe_tag = '0;
  bit              probe_armed = 1'b0;

  // Row server: requests with the cycle they may answer, payload rows, rows
  typedef struct {
    req_t            req;
    longint unsigned ready;
  } server_req_t;

  server_req_t server_reqs            [$];
  ada_row_t    server_pays            [$];
  ada_row_t    server_partial;
  int          server_pay_beat = 0;
  int          server_rsp_credits = 0;
  ada_row_t    server_mem             [longint unsigned];
  bit          server_sending = 1'b0;
  int          server_beat = 0;
  int          server_beats = 0;
  ada_row_t    server_data;
  rsp_user_t   server_user;

  // Row values before any update, a pattern of small normal numbers
  function automatic ada_row_t initial_row(table_t table_id, row_t row);
    ada_row_t value;
    for (int word = 0; word < AdaRowWords; word++) begin
      value[word*32+:32] = {2'b00, 6'(8 + table_id), 8'(row), 8'(word), 8'h11};
    end
    return value;
  endfunction

  // Random gradient row of small normal values in the table's format
  function automatic ada_row_t random_grad(format_e format);
    ada_row_t value;
    for (int word = 0; word < AdaRowWords; word++) begin
      if (format == FMT_BF16) begin
        value[word*32+:16] = {1'($urandom), 8'($urandom_range(110, 135)), 7'($urandom)};
        value[word*32+16+:16] = {1'($urandom), 8'($urandom_range(110, 135)), 7'($urandom)};
      end else begin
        value[word*32+:32] = {1'($urandom), 8'($urandom_range(110, 135)), 23'($urandom)};
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: every port event in the order the model takes them
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      // Admissions first
      if (host_req_credit[Tenant]) begin
        host_req_credits++;
        void'(model.admit());
      end
      if (host_pay_credit[Tenant]) host_pay_credits++;

      // The end of a state command, seen as the rise of the interrupt, which
      // only IRQ_ENABLE[1] enables; then a write in its access cycle, which
      // applies to the requests admitted after this cycle
      if (irq && !irq_seen) model.state_done();
      irq_seen = irq;
      if (psel && penable && pready && pwrite) begin
        bit expected;
        expected = model.write_register(paddr, pwdata, pstrb);
        if (pslverr !== expected)
          fail($sformatf("PSLVERR %0d on a write of 0x%03h, expected %0d", pslverr, paddr, expected
               ));
      end

      // Host side
      if (host_req_valid && host_req_ready) begin
        ada_err_e refusal;
        refusal = model.take_request(host_req);
        if (refusal != ADA_ERR_NONE) fail($sformatf("request tag %0d refused", host_req.tag));
        if (probe_armed && probe_presented == 0) probe_presented = now;
      end
      if (host_pay_tvalid && host_pay_tready) begin
        if (model.take_payload_beat(host_pay_tid, host_pay_tdata) != ADA_ERR_NONE)
          fail("payload beat refused");
        pay_beat++;
        if (pay_beat == BeatsPerRow) begin
          pay_beat = 0;
          pay_started = 1'b0;
          void'(plan_rows.pop_front());
        end
      end
      if (host_rsp_credit[Tenant]) model.grant_response_credit();
      if (host_rsp_tvalid && host_rsp_tready) begin
        model.check_host_response_beat(host_rsp_tid, host_rsp_tdata, host_rsp_tlast,
                                       rsp_user_t'(host_rsp_tuser));
        responses_seen += host_rsp_tlast;
      end

      // Row side
      if (row_req_credit[Tenant] || row_pay_credit[Tenant]) begin
        model.return_row_credits(row_req_credit[Tenant], row_pay_credit[Tenant]);
      end
      if (row_req_valid && row_req_ready) begin
        req_t req;
        req = '{
            tenant: row_req_tenant,
            table_id: row_req_table,
            row: row_req_row,
            tag: row_req_tag,
            opcode: opcode_e'(row_req_opcode)
        };
        model.check_row_request(req);
        server_reqs.push_back('{req, now + ServerLatency});
        if (probe_armed && probe_forwarded == 0 && req.tag == probe_tag) probe_forwarded = now;
      end
      if (row_pay_tvalid && row_pay_tready) begin
        model.check_row_payload_beat(row_pay_tid, row_pay_tdata, row_pay_tlast);
        server_partial[server_pay_beat*DataW+:DataW] = row_pay_tdata;
        server_pay_beat++;
        if (server_pay_beat == BeatsPerRow) begin
          server_pays.push_back(server_partial);
          server_pay_beat = 0;
        end
      end
      if (row_rsp_credit[Tenant]) server_rsp_credits++;
      if (row_rsp_tvalid && row_rsp_tready) begin
        model.row_response_beat(row_rsp_tid, row_rsp_tdata, row_rsp_tlast, row_rsp_tuser);
        server_beat++;
        if (row_rsp_tlast) server_sending = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, between edges
  // ---------------------------------------------------------------------------

  bit traffic_on = 1'b0;

  always @(negedge clk) begin
    host_req_valid  = 1'b0;
    host_rsp_credit = '0;
    row_req_credit  = '0;
    row_pay_credit  = '0;
    if (rst_n && traffic_on) begin
      // One request a cycle while a credit is held, granting a response
      // credit with each, as the pooling engine does
      if (plan_reqs.size() != 0 && host_req_credits > 0 && host_req_ready && $urandom_range(
              3
          ) != 0) begin
        host_req = plan_reqs.pop_front();
        host_req_valid = 1'b1;
        host_req_credits--;
        host_rsp_credit[Tenant] = 1'b1;
      end

      // Payload rows in update order, one beat a cycle, a credit a row
      host_pay_tvalid = 1'b0;
      if (plan_rows.size() != 0 && !pay_started && host_pay_credits > 0) begin
        host_pay_credits--;
        pay_started = 1'b1;
      end
      if (pay_started) begin
        host_pay_tvalid = 1'b1;
        host_pay_tdata = plan_rows[0][pay_beat*DataW+:DataW];
        host_pay_tid = Tenant;
        host_pay_tlast = pay_beat == BeatsPerRow - 1;
      end

      host_rsp_tready = $urandom_range(4) != 0;
    end

    // Row server: answer in order after its latency, a lookup with its row,
    // an update with one beat once its payload is in and applied
    row_rsp_tvalid = 1'b0;
    if (rst_n && !server_sending && server_reqs.size() != 0 && server_rsp_credits > 0 &&
        now >= server_reqs[0].ready &&
        (server_reqs[0].req.opcode == OP_LOOKUP || server_pays.size() != 0)) begin
      server_req_t entry;
      longint unsigned key;
      entry = server_reqs.pop_front();
      key   = {entry.req.table_id, entry.req.row};
      if (!server_mem.exists(key)) server_mem[key] = initial_row(entry.req.table_id, entry.req.row);
      server_user = '{tag: entry.req.tag, opcode: entry.req.opcode, status: ST_OKAY};
      if (entry.req.opcode == OP_LOOKUP) begin
        server_data  = server_mem[key];
        server_beats = BeatsPerRow;
      end else begin
        server_mem[key] = ada_row_add(TableFormat[entry.req.table_id%NumTestTables],
                                      server_mem[key], server_pays.pop_front());
        server_data = '0;
        server_beats = 1;
        row_pay_credit[Tenant] = 1'b1;
      end
      row_req_credit[Tenant] = 1'b1;
      server_rsp_credits--;
      server_sending = 1'b1;
      server_beat = 0;
    end
    if (rst_n && server_sending) begin
      row_rsp_tvalid = 1'b1;
      row_rsp_tdata = server_data[server_beat*DataW+:DataW];
      row_rsp_tid = Tenant;
      row_rsp_tlast = server_beat == server_beats - 1;
      row_rsp_tuser = server_user;
    end
    row_req_ready  = $urandom_range(7) != 0;
    row_pay_tready = $urandom_range(7) != 0;
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  task automatic apb(bit write, bit [11:0] address, bit [31:0] data, output bit [31:0] read_data,
                     output bit slave_error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    read_data   = prdata;
    slave_error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // The monitor checks PSLVERR against the model
  task automatic reg_write(bit [11:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit        slave_error;
    apb(1'b1, address, data, unused, slave_error);
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] data);
    bit slave_error;
    apb(1'b0, address, '0, data, slave_error);
    if (slave_error) fail($sformatf("PSLVERR on a read of 0x%03h", address));
  endtask

  task automatic reg_expect(string what, bit [11:0] address, bit [31:0] expected);
    bit [31:0] data;
    reg_read(address, data);
    if (data !== expected) fail($sformatf("%s is 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  // Wait for STATE_STATUS.busy to fall, then take a READ's result
  task automatic state_wait(bit is_read);
    bit [31:0] status;
    bit [31:0] rdata;
    int waited = 0;
    while (model.state_busy && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (model.state_busy) fail("state command did not end");
    reg_read(AdaRegStateStatus, status);
    if (status[AdaStateStatusBusy]) fail("STATE_STATUS.busy set after the interrupt");
    reg_write(AdaRegIrqStatus, 32'(1) << AdaIrqStateDone);
    if (is_read) begin
      reg_read(AdaRegStateRdata, rdata);
      model.check_state_read(rdata, status[AdaStateStatusCorrected],
                             status[AdaStateStatusUncorrectable]);
    end
  endtask

  function automatic bit [11:0] table_reg(int table_id, bit [11:0] field);
    return AdaRegTableBase + 12'(table_id * AdaTableStride) + field;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // Plan a mix of lookups, stepped, raw and range updates, with runs on one
  // row so that the state forwards
  task automatic plan_traffic(int count);
    tag_t tag = '0;
    int   hot_row = 3;
    for (int index = 0; index < count; index++) begin
      req_t req;
      int   pick = $urandom_range(99);
      int   table_id = $urandom_range(NumTestTables - 1);
      req.tenant = Tenant;
      req.tag = tag++;
      req.table_id = table_t'(table_id);
      req.row = row_t'($urandom_range(15));
      req.opcode = OP_UPDATE;
      if (pick < 20) begin
        req.opcode = OP_LOOKUP;
      end else if (pick < 35) begin
        req.table_id = 0;
        req.row = row_t'(hot_row);
      end else if (pick < 40) begin
        req.table_id = table_t'($urandom_range(1));
        req.row = row_t'($urandom_range(16, 100));
      end
      plan_reqs.push_back(req);
      if (req.opcode == OP_UPDATE) plan_rows.push_back(random_grad(TableFormat[req.table_id]));
    end
  endtask

  task automatic check_counters();
    bit [31:0] data;
    string names[AdaNumCounters] = '{
        "LOOKUPS",
        "UPDATES",
        "RAW_UPDATES",
        "OWN_RSPS",
        "ROW_ERRORS",
        "STALLS"
    };
    for (int index = 0; index < int'(ACTR_STALLS); index++) begin
      reg_read(AdaRegCounterBase + 12'(index * AdaCounterStride), data);
      if (data != 32'(model.counter(ada_counter_e'(index))))
        fail($sformatf(
             "%s is %0d, expected %0d", names[index], data, model.counter(ada_counter_e'(index))));
      $display("%s: %s %0d", Name, names[index], data);
    end
    reg_read(AdaRegCounterBase + 12'(ACTR_STALLS * AdaCounterStride), data);
    $display("%s: STALLS %0d", Name, data);
    reg_expect("ERR_COUNT", AdaRegErrCount, 32'(model.err_count));
    reg_expect("ERR_STATUS", AdaRegErrStatus, model.err_status());
    reg_expect("ERR_ROW", AdaRegErrRow, model.err_row());
    reg_expect("ECC_CORRECTED", AdaRegEccCorrected, 32'(model.ecc_corrected));
  endtask

  initial begin
    bit [31:0] data;
    int        waited;
    bit        commands_done;

    model = new(StateRows, NumTenants);
    $display("%s: %0d tenants, %0d state words, tenant %0d, %0d requests", Name, NumTenants,
             StateRows, Tenant, Requests);
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model.reset();

    // Settings
    $display("%s: settings and state initialisation", Name);
    reg_expect("ID", AdaRegId, AdaIdValue);
    reg_expect("STATUS after reset", AdaRegStatus, 32'h0008_1001);
    reg_write(AdaRegTenant, 32'(Tenant));
    reg_write(AdaRegIrqEnable, 32'(1) << AdaIrqStateDone);
    reg_write(AdaRegLr, 32'h3C23_D70A);
    reg_write(AdaRegEps, 32'h3089_705F);
    for (int table_id = 0; table_id < int'(NumTestTables); table_id++) begin
      reg_write(table_reg(table_id, AdaRegTableCtrl),
                (32'(TableFormat[table_id]) << AdaTableCtrlFormat) |
                (32'(TableAdagrad[table_id]) << AdaTableCtrlAdagrad));
      reg_write(table_reg(table_id, AdaRegTableStateBase), TableBase[table_id]);
      reg_write(table_reg(table_id, AdaRegTableStateRows), TableRows[table_id]);
    end

    // Initialise both regions, then one word by WRITE, and read two back
    reg_write(AdaRegStateInit, 32'h3DCC_CCCD);
    reg_write(AdaRegStateCmd, (32'(STATE_OP_INIT) << AdaStateCmdOpLsb));
    state_wait(1'b0);
    reg_write(AdaRegStateCmd,
              (32'(STATE_OP_INIT) << AdaStateCmdOpLsb) | (32'd1 << AdaStateCmdTableLsb));
    state_wait(1'b0);
    reg_write(AdaRegStateAddr, 5);
    reg_write(AdaRegStateWdata, 32'h3F80_0000);
    reg_write(AdaRegStateCmd, 32'(STATE_OP_WRITE) << AdaStateCmdOpLsb);
    state_wait(1'b0);
    reg_write(AdaRegStateCmd, 32'(STATE_OP_READ) << AdaStateCmdOpLsb);
    state_wait(1'b1);
    reg_write(AdaRegStateAddr, StateRows - 1);
    reg_write(AdaRegStateCmd, 32'(STATE_OP_READ) << AdaStateCmdOpLsb);
    state_wait(1'b1);
    reg_write(AdaRegCtrl, 32'h1);

    // One lookup alone, for its latency
    $display("%s: a lookup alone", Name);
    probe_tag   = 7'h7F;
    probe_armed = 1'b1;
    plan_reqs.push_back('{tenant: Tenant, table_id: 2, row: 9, tag: probe_tag,
                        opcode: OP_LOOKUP});
    traffic_on = 1'b1;
    waited = 0;
    while (responses_seen < 1 && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    probe_armed = 1'b0;
    $display("%s: lookup presented in cycle %0d, on the row request port in cycle %0d (%0d later)",
             Name, probe_presented, probe_forwarded, probe_forwarded - probe_presented);

    // Mixed traffic
    $display("%s: %0d mixed requests", Name, Requests);
    plan_traffic(Requests);
    commands_done = 1'b0;
    fork
      begin
        // Fences and a read under traffic: INIT of the FP32 region, WRITE
        // of the hot word, then READ of it
        repeat (300) @(negedge clk);
        $display("%s: INIT under traffic", Name);
        reg_write(AdaRegStateInit, 32'h3E00_0000);
        reg_write(AdaRegStateCmd, 32'(STATE_OP_INIT) << AdaStateCmdOpLsb);
        state_wait(1'b0);
        repeat (200) @(negedge clk);
        $display("%s: WRITE and READ under traffic", Name);
        reg_write(AdaRegStateAddr, 3);
        reg_write(AdaRegStateWdata, 32'h4000_0000);
        reg_write(AdaRegStateCmd, 32'(STATE_OP_WRITE) << AdaStateCmdOpLsb);
        state_wait(1'b0);
        reg_write(AdaRegStateCmd, 32'(STATE_OP_READ) << AdaStateCmdOpLsb);
        state_wait(1'b1);
        commands_done = 1'b1;
      end
    join_none
    waited = 0;
    while ((responses_seen < Requests + 1 || !model.idle() || !commands_done) && waited < 100000)
    begin
      @(negedge clk);
      waited++;
    end
    traffic_on = 1'b0;
    if (responses_seen != Requests + 1)
      fail($sformatf("%0d responses for %0d requests", responses_seen, Requests + 1));
    repeat (20) @(negedge clk);

    // Totals, and the state of a stepped word
    $display("%s: totals", Name);
    reg_read(AdaRegStatus, data);
    if (!data[AdaStatusIdle]) fail($sformatf("STATUS 0x%08h is not idle after the traffic", data));
    check_counters();
    model.settle();
    reg_write(AdaRegStateAddr, 3);
    reg_write(AdaRegStateCmd, 32'(STATE_OP_READ) << AdaStateCmdOpLsb);
    state_wait(1'b1);
    reg_write(AdaRegStateAddr, StateRows - 16 + 7);
    reg_write(AdaRegStateCmd, 32'(STATE_OP_READ) << AdaStateCmdOpLsb);
    state_wait(1'b1);

    model.report(Name);
    if (model.counter(
            ACTR_UPDATES
        ) == 0 || model.counter(
            ACTR_RAW_UPDATES
        ) == 0 || model.counter(
            ACTR_LOOKUPS
        ) == 0 || model.counter(
            ACTR_OWN_RSPS
        ) == 0)
      fail("the traffic missed a kind of request");
    errors += model.errors;
    if (errors == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule

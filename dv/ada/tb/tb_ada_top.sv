// Adagrad engine testbench harness

`include "bzt_tb_ports.svh"

`ifdef BZT_LAYOUT
`define BZT_ADA_LAYOUT_DEFAULT 1'b1
`else
`define BZT_ADA_LAYOUT_DEFAULT 1'b0
`endif

// Each test instantiates the harness as tb. A build of several tests defines
// BZT_SHARED_HARNESS and instantiates one harness beside them instead.
`ifdef BZT_SHARED_HARNESS
`define BZT_ADA_HARNESS
`else
`define BZT_ADA_HARNESS tb_ada_top tb ();
`endif

`ifndef BZT_ADA_DUT
`define BZT_ADA_DUT bzt_ada_top
`endif

module tb_ada_top
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;
  import bzt_ada_ref_pkg::*;
#(
    parameter bit Layout = `BZT_ADA_LAYOUT_DEFAULT
);

  localparam int NumTenants = Layout ? LayoutTenants : MaxTenants;
  localparam int StateRows = Layout ? LayoutStateRows : MaxStateRows;
  localparam int ReqCredits = AdaDefaultReqCredits;
  localparam int PayCredits = AdaDefaultPayCredits;
  localparam int ServerSlots = 1 << TagW;

  logic                              clk;
  logic                              rst_n;

  // Host side
  logic                              host_req_valid;
  logic                              host_req_ready;
  tenant_t                           host_req_tenant;
  table_t                            host_req_table;
  row_t                              host_req_row;
  tag_t                              host_req_tag;
  logic                              host_req_opcode;
  logic            [NumTenants-1:0]  host_req_credit;
  logic                              host_pay_tvalid;
  logic                              host_pay_tready;
  data_t                             host_pay_tdata;
  tenant_t                           host_pay_tid;
  logic                              host_pay_tlast;
  logic            [NumTenants-1:0]  host_pay_credit;
  logic                              host_rsp_tvalid;
  logic                              host_rsp_tready;
  data_t                             host_rsp_tdata;
  tenant_t                           host_rsp_tid;
  logic                              host_rsp_tlast;
  rsp_user_t                         host_rsp_tuser;
  logic            [NumTenants-1:0]  host_rsp_credit;

  // Row side
  logic                              row_req_valid;
  logic                              row_req_ready;
  tenant_t                           row_req_tenant;
  table_t                            row_req_table;
  row_t                              row_req_row;
  tag_t                              row_req_tag;
  logic                              row_req_opcode;
  logic            [NumTenants-1:0]  row_req_credit;
  logic                              row_pay_tvalid;
  logic                              row_pay_tready;
  data_t                             row_pay_tdata;
  tenant_t                           row_pay_tid;
  logic                              row_pay_tlast;
  logic            [NumTenants-1:0]  row_pay_credit;
  logic                              row_rsp_tvalid;
  logic                              row_rsp_tready;
  data_t                             row_rsp_tdata;
  tenant_t                           row_rsp_tid;
  logic                              row_rsp_tlast;
  rsp_user_t                         row_rsp_tuser;
  logic            [NumTenants-1:0]  row_rsp_credit;

  // Row server's response outputs, which a test can replace by a beat of its own
  logic                              server_rsp_tvalid;
  data_t                             server_rsp_tdata;
  tenant_t                           server_rsp_tid;
  logic                              server_rsp_tlast;
  rsp_user_t                         server_rsp_tuser;
  logic                              extra_rsp_valid;
  // Row server's credit pulses, to which a test can add pulses of its own
  logic            [NumTenants-1:0]  server_req_credit;
  logic            [NumTenants-1:0]  server_pay_credit;
  logic            [NumTenants-1:0]  extra_req_credit;
  logic            [NumTenants-1:0]  extra_pay_credit;
  data_t                             extra_rsp_data;
  tenant_t                           extra_rsp_tid;
  rsp_user_t                         extra_rsp_user;

  // Registers
  logic psel, penable, pwrite, pready, pslverr, irq;
  logic [ApbAddrW-1:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;

  // Give a netlist no size parameters, since it has the layout size built in
`ifdef BZT_NETLIST
  `define BZT_ADA_TOP_SIZE

  initial if (!Layout) $fatal(1, "tb_ada_top: the netlist is built at the layout size only");
`else
  `define BZT_ADA_TOP_SIZE \
    #(.NumTenants(NumTenants), .ReqCredits(ReqCredits), .PayCredits(PayCredits), .StateRows(StateRows))
`endif

  // Keep the instance on one line, where the layout flow's port check looks
  // for width findings
  `BZT_ADA_DUT `BZT_ADA_TOP_SIZE u_dut (`BZT_ADA_PORTS_TOP(host_, row_, ));

  bzt_ada_host #(
      .NumTenants(NumTenants)
  ) u_host (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_o (host_req_valid),
      .req_tenant_o(host_req_tenant),
      .req_table_o (host_req_table),
      .req_row_o   (host_req_row),
      .req_tag_o   (host_req_tag),
      .req_opcode_o(host_req_opcode),
      .req_credit_i(host_req_credit),
      .pay_tvalid_o(host_pay_tvalid),
      .pay_tready_i(host_pay_tready),
      .pay_tdata_o (host_pay_tdata),
      .pay_tid_o   (host_pay_tid),
      .pay_tlast_o (host_pay_tlast),
      .pay_credit_i(host_pay_credit),
      .rsp_tvalid_i(host_rsp_tvalid),
      .rsp_tready_o(host_rsp_tready),
      .rsp_tdata_i (host_rsp_tdata),
      .rsp_tid_i   (host_rsp_tid),
      .rsp_tlast_i (host_rsp_tlast),
      .rsp_tuser_i (host_rsp_tuser),
      .rsp_credit_o(host_rsp_credit)
  );

  bzt_pool_server #(
      .NumTenants(NumTenants),
      .NumSlots  (ServerSlots),
      .Training  (1'b1)
  ) u_server (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (row_req_valid),
      .req_ready_o (row_req_ready),
      .req_tenant_i(row_req_tenant),
      .req_table_i (row_req_table),
      .req_row_i   (row_req_row),
      .req_tag_i   (row_req_tag),
      .req_opcode_i(row_req_opcode),
      .req_credit_o(server_req_credit),
      .pay_tvalid_i(row_pay_tvalid),
      .pay_tready_o(row_pay_tready),
      .pay_tdata_i (row_pay_tdata),
      .pay_tid_i   (row_pay_tid),
      .pay_tlast_i (row_pay_tlast),
      .pay_credit_o(server_pay_credit),
      .rsp_tvalid_o(server_rsp_tvalid),
      .rsp_tready_i(row_rsp_tready && !extra_rsp_valid),
      .rsp_tdata_o (server_rsp_tdata),
      .rsp_tid_o   (server_rsp_tid),
      .rsp_tlast_o (server_rsp_tlast),
      .rsp_tuser_o (server_rsp_tuser),
      .rsp_credit_i(row_rsp_credit)
  );

  assign row_req_credit = server_req_credit | extra_req_credit;
  assign row_pay_credit = server_pay_credit | extra_pay_credit;
  assign row_rsp_tvalid = extra_rsp_valid || server_rsp_tvalid;
  assign row_rsp_tdata  = extra_rsp_valid ? extra_rsp_data : server_rsp_tdata;
  assign row_rsp_tid    = extra_rsp_valid ? extra_rsp_tid : server_rsp_tid;
  assign row_rsp_tlast  = extra_rsp_valid ? 1'b1 : server_rsp_tlast;
  assign row_rsp_tuser  = extra_rsp_valid ? extra_rsp_user : server_rsp_tuser;

  bzt_apb u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .pready_o (pready),
      .prdata_o (prdata),
      .pslverr_o(pslverr)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  string             test_name = "tb_ada_top";
  longint unsigned   watchdog_cycles = 1_000_000;
  bit                running;
  bzt_ada_ref_model  ada_ref;

  initial begin
    clk = 1'b0;
    wait (running);
    forever #1 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      fail($sformatf("%s: watchdog at %0d cycles", test_name, watchdog_cycles));
      $display("%s: FAIL, %0d errors", test_name,
               error_count + (ada_ref != null ? ada_ref.errors : 0));
      $finish;
    end
  end

  // Reset starts high, so that start() gives the block a falling edge before the first clock edge
  initial begin
    rst_n = 1'b1;
    extra_rsp_valid = 1'b0;
    extra_req_credit = '0;
    extra_pay_credit = '0;
    extra_rsp_data = '0;
    extra_rsp_tid = '0;
    extra_rsp_user = '0;
  end

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------

  int              reset_cycles;
  int              cycles_since_reset;
  // Time at which reset was last asserted, set before rst_n falls so that a
  // monitor running in the same time step does not check the outputs yet
  time             reset_time;

  // Requests on both sides as structs
  req_t host_req_now;
  req_t row_req_now;
  assign host_req_now = '{host_req_tenant, host_req_table, host_req_row, host_req_tag,
                          opcode_e'(host_req_opcode)};
  assign row_req_now = '{row_req_tenant, row_req_table, row_req_row, row_req_tag,
                         opcode_e'(row_req_opcode)};


  // Requests and payload beats of the cycle before, which the model takes
  // after the admissions of this cycle, because the engine counts its intake
  // queue and payload rows in the cycle after the handshake
  bit              prev_req_seen;
  longint unsigned prev_req_cycle;
  // Cycles in which the requests taken and not yet admitted were presented
  longint unsigned taken_cycles[$];
  req_t            prev_req;
  bit              prev_beat_seen;
  tenant_t         prev_beat_tid;
  data_t           prev_beat_data;

  // Output hold checks
  bit              row_req_held;
  req_t            row_req_prev;
  bit              row_req_prev_taken;
  bit              row_pay_held;
  logic [DataW+TenantW:0] row_pay_prev;
  bit              host_rsp_held;
  logic [DataW+TenantW+RspUserW:0] host_rsp_prev;

  // Downstream order of payloads behind their requests
  longint unsigned row_updates_taken;
  longint unsigned row_payloads_started;
  int              row_pay_beat;

  // State commands: the one in progress, its access cycle and bound, and the
  // last wait cycle in which STATE_STATUS read busy
  bit              cmd_open;
  bit              cmd_done_called;
  state_op_e       cmd_op;
  longint unsigned cmd_access_cycle;
  longint unsigned cmd_bound;
  longint unsigned busy_seen_cycle;
  bit              cmd_read_ready;
  bit              cmd_read_corrected;
  bit              cmd_read_uncorrectable;
  longint unsigned cmd_longest;
  event            cmd_taken_event;

  // Admission cycle of the last stepped update of each state word, and of the
  // last request of each table and row
  longint unsigned word_step_cycle[int unsigned];
  longint unsigned key_admit_cycle[longint unsigned];

  // Measurements
  longint unsigned requests_taken;
  longint unsigned requests_refused;
  longint unsigned row_requests;
  longint unsigned row_pay_beats;
  longint unsigned row_pay_first_cycle;
  longint unsigned row_pay_last_cycle;
  longint unsigned last_req_present_cycle;
  longint unsigned last_row_end_cycle;
  longint unsigned row_req_present_cycle;
  // Admission cycles of the requests due on the row request port, and of the
  // updates whose payloads are due; the longest time from the admission of
  // an update to its request, and to the last beat of its payload (H)
  longint unsigned fwd_admit_cycles[$];
  longint unsigned pay_admit_cycles[$];
  longint unsigned row_hold_max;
  longint unsigned hold_max;
  longint unsigned hold_count;
  longint unsigned credit_mismatches;
  longint unsigned row_stalls;

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  // Admission at a request credit pulse. An update of an Adagrad table during
  // a fence tells that the command ended, unless STATE_STATUS read busy since.
  task automatic admit_request();
    int forwards_before;
    ada_kind_e kind;
    if (ada_ref.taken.size() > 0 && ada_ref.fence && cmd_open && !cmd_done_called) begin
      req_t head;
      head = ada_ref.taken[0];
      if (head.opcode == OP_UPDATE && ada_ref.tables[head.table_id].adagrad) begin
        if (cycle <= busy_seen_cycle) begin
          fail($sformatf(
               "harness: update tag %0d of Adagrad table %0d admitted during a fence (busy read in cycle %0d)",
               head.tag, head.table_id, busy_seen_cycle));
        end
        ada_ref.state_done();
        cmd_done_called = 1'b1;
      end
    end
    if (ada_ref.taken.size() > 0) begin
      req_t head;
      head = ada_ref.taken[0];
      key_admit_cycle[{head.table_id, head.row}] = cycle;
      if (ada_ref.kind_of(head) == ADA_KIND_STEP)
        word_step_cycle[ada_ref.tables[head.table_id].base + head.row] = cycle;
    end
    if (taken_cycles.size() > 0 && cycle < taken_cycles[0] + 3)
      fail($sformatf("harness: request credit returned %0d cycles after the request was presented",
                     cycle - taken_cycles[0]));
    if (taken_cycles.size() > 0) void'(taken_cycles.pop_front());
    forwards_before = ada_ref.forwards.size();
    kind = ada_ref.admit();
    if (ada_ref.forwards.size() > forwards_before) fwd_admit_cycles.push_back(cycle);
    if (host_pay_credit[ada_ref.tenant] !== (kind != ADA_KIND_LOOKUP)) begin
      fail($sformatf("harness: payload credit %b at the admission of a request of kind %s",
                     host_pay_credit[ada_ref.tenant], kind.name()));
    end
  endtask

  // APB write in its access cycle
  task automatic register_written(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                  input logic [3:0] strobes, input logic error);
    bit expected;
    logic [ApbAddrW-1:0] offset;
    tenant_t tenant_before;
    offset = {addr[ApbAddrW-1:2], 2'b00};
    tenant_before = ada_ref.tenant;
    expected = ada_ref.write_register(offset, data, strobes);
    if (error !== expected) begin
      fail($sformatf("harness: write of %h to %h (strobes %h): PSLVERR %b, expected %b", data,
                     offset, strobes, error, expected));
    end
    if (expected) return;
    if (offset == AdaRegTenant && data[2:0] != tenant_before) u_host.set_tenant(int'(data[2:0]));
    if (offset >= AdaRegTableBase && (offset - AdaRegTableBase) % AdaTableStride == AdaRegTableCtrl)
      u_server.table_format[(offset-AdaRegTableBase)/AdaTableStride] =
          format_e'(data[AdaTableCtrlFormat]);
    if (offset == AdaRegStateCmd) begin
      cmd_open = 1'b1;
      cmd_done_called = 1'b0;
      cmd_read_ready = 1'b0;
      cmd_op = state_op_e'(data[1:0]);
      cmd_access_cycle = cycle;
      busy_seen_cycle = cycle;
      case (cmd_op)
        STATE_OP_INIT: cmd_bound = 40 + ada_ref.tables[data[13:8]].rows;
        STATE_OP_WRITE: cmd_bound = 41;
        default: cmd_bound = 8;
      endcase
      ->cmd_taken_event;
    end
  endtask

  // APB read in its access cycle. The data was decided in the wait cycle.
  task automatic register_read(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                               input logic error);
    logic [ApbAddrW-1:0] offset;
    offset = {addr[ApbAddrW-1:2], 2'b00};
    if (error !== 1'b0) fail($sformatf("harness: PSLVERR on a read of %h", offset));
    if (offset == AdaRegStateStatus && cmd_open) begin
      if (data[AdaStateStatusBusy]) begin
        busy_seen_cycle = cycle - 1;
        if (cycle - 1 > cmd_access_cycle + cmd_bound) begin
          fail($sformatf("harness: state command op %0d still busy %0d cycles after its access cycle, over %0d",
                         cmd_op, cycle - 1 - cmd_access_cycle, cmd_bound));
        end
      end else begin
        cmd_open = 1'b0;
        if (cycle - 1 - cmd_access_cycle > cmd_longest) cmd_longest = cycle - 1 - cmd_access_cycle;
        if (!cmd_done_called) ada_ref.state_done();
        cmd_done_called = 1'b1;
        cmd_read_ready = cmd_op == STATE_OP_READ;
        cmd_read_corrected = data[AdaStateStatusCorrected];
        cmd_read_uncorrectable = data[AdaStateStatusUncorrectable];
      end
    end
    if (offset == AdaRegStatus && data[AdaStatusIdle] && ada_ref.idle()) ada_ref.settle();
  endtask

  always @(posedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    cycles_since_reset = rst_n ? cycles_since_reset + 1 : 0;

    // Outputs low in reset, from the first clock edge after reset was asserted
    if (!rst_n && $time > reset_time) begin
      if ({host_req_ready, host_req_credit, host_pay_tready, host_pay_credit, host_rsp_tvalid,
           row_req_valid, row_pay_tvalid, row_rsp_tready, row_rsp_credit, pready, irq} !== '0) begin
        fail($sformatf({"harness: an output is not low in reset (host_req_ready %b credit %b, ",
                        "host_pay_tready %b credit %b, host_rsp_tvalid %b, row_req_valid %b, ",
                        "row_pay_tvalid %b, row_rsp_tready %b credit %b, pready %b, irq %b)"},
                       host_req_ready, host_req_credit, host_pay_tready, host_pay_credit,
                       host_rsp_tvalid, row_req_valid, row_pay_tvalid, row_rsp_tready,
                       row_rsp_credit, pready, irq));
      end
    end

    // Ready outputs: host_req_ready_o high from the first cycle after reset,
    // the payload and row response readies low in it and high from the second
    if (rst_n && cycles_since_reset == 1 && {host_pay_tready, row_rsp_tready} !== '0) begin
      fail($sformatf("harness: a ready is high in the first cycle after reset (pay %b rsp %b)",
                     host_pay_tready, row_rsp_tready));
    end
    if (rst_n && host_req_ready !== 1'b1)
      fail("harness: host_req_ready_o low out of reset");
    if (rst_n && cycles_since_reset >= 2 && host_pay_tready !== 1'b1)
      fail("harness: host_pay_tready_o low after the first cycle out of reset");
    if (rst_n && cycles_since_reset == 2 && row_rsp_tready !== 1'b1)
      fail("harness: row_rsp_tready_o low in the second cycle after reset");

    if (!rst_n) begin
      prev_req_seen = 1'b0;
      prev_beat_seen = 1'b0;
      row_req_held = 1'b0;
      row_req_prev_taken = 1'b0;
      row_pay_held = 1'b0;
      host_rsp_held = 1'b0;
      row_updates_taken = 0;
      row_payloads_started = 0;
      row_pay_beat = 0;
      cmd_open = 1'b0;
      fwd_admit_cycles.delete();
      pay_admit_cycles.delete();
      taken_cycles.delete();
    end else if (ada_ref != null) begin
      tenant_t tenant;
      logic [NumTenants-1:0] tenant_bit, expected_credit;
      tenant = ada_ref.tenant;
      tenant_bit = NumTenants'(1) << tenant;

      if ($isunknown({host_req_ready, host_req_credit, host_pay_tready, host_pay_credit,
                      host_rsp_tvalid, row_req_valid, row_pay_tvalid, row_rsp_tready,
                      row_rsp_credit, pready, irq})) begin
        fail("harness: a valid, ready, credit or interrupt output is unknown");
      end

      // Credit outputs pulse at the engine's tenant only
      if ((host_req_credit & ~tenant_bit) != '0 || (host_pay_credit & ~tenant_bit) != '0 ||
          (row_rsp_credit & ~tenant_bit) != '0) begin
        fail($sformatf("harness: credit pulse of another tenant than %0d (%b %b %b)", tenant,
                       host_req_credit, host_pay_credit, row_rsp_credit));
      end

      // Admissions first, then a register write in its access cycle
      if (host_req_credit[tenant]) begin
        admit_request();
      end else if (host_pay_credit[tenant]) begin
        fail("harness: payload credit pulse without a request credit pulse");
      end
      if (psel && penable && pready) begin
        if (pwrite) register_written(paddr, pwdata, pstrb, pslverr);
        else register_read(paddr, prdata, pslverr);
      end

      // Requests and beats of the cycle before
      if (prev_req_seen) begin
        ada_err_e refusal;
        refusal = ada_ref.take_request(prev_req);
        if (refusal != ADA_ERR_NONE) begin
          requests_refused++;
          u_host.refused(prev_req);
        end else begin
          requests_taken++;
          taken_cycles.push_back(prev_req_cycle);
        end
      end
      if (prev_beat_seen) begin
        void'(ada_ref.take_payload_beat(prev_beat_tid, prev_beat_data));
      end
      prev_req_seen = host_req_valid;
      prev_req_cycle = cycle;
      prev_req = host_req_now;
      if (host_req_valid) begin
        last_req_present_cycle = cycle;
        if (!host_req_ready) fail("harness: request presented while host_req_ready_o is low");
      end
      prev_beat_seen = host_pay_tvalid && host_pay_tready;
      prev_beat_tid = host_pay_tid;
      prev_beat_data = host_pay_tdata;
      if (prev_beat_seen && host_pay_tlast) last_row_end_cycle = cycle;

      // Row requests: held unchanged until taken, in order, one response credit in the cycle after
      if (row_req_held && (!row_req_valid || row_req_prev !== row_req_now)) begin
        fail($sformatf("harness: row request tag %0d withdrawn or changed before it was taken",
                       row_req_prev.tag));
      end
      expected_credit = row_req_prev_taken ? tenant_bit : '0;
      if (row_rsp_credit !== expected_credit) begin
        credit_mismatches++;
        if (credit_mismatches <= 5)
          fail($sformatf("harness: row_rsp_credit_o %b, expected %b", row_rsp_credit,
                         expected_credit));
      end
      if (row_req_valid && !row_req_held) begin
        row_req_present_cycle = cycle;
        if (fwd_admit_cycles.size() > 0) begin
          longint unsigned held;
          held = cycle - fwd_admit_cycles[0];
          if (row_req_opcode) begin
            hold_count++;
            if (held > hold_max) hold_max = held;
            pay_admit_cycles.push_back(fwd_admit_cycles[0]);
          end
          void'(fwd_admit_cycles.pop_front());
        end
      end
      if (row_req_valid && !row_req_ready) row_stalls++;
      if (row_req_valid && row_req_ready) begin
        row_requests++;
        ada_ref.check_row_request(row_req_now);
      end
      row_req_held = row_req_valid && !row_req_ready;
      row_req_prev = row_req_now;

      // Row payload beats: held until taken, beat 0 after its request's cycle
      if (row_pay_held && (!row_pay_tvalid || row_pay_prev !== {row_pay_tdata, row_pay_tid, row_pay_tlast}))
        fail("harness: row payload beat withdrawn or changed before row_pay_tready_i");
      if (row_pay_tvalid && row_pay_tready) begin
        if (row_pay_beat == 0) begin
          if (row_payloads_started >= row_updates_taken)
            fail("harness: row payload starts before the cycle after its update request");
          row_payloads_started++;
        end
        if (row_pay_beat == BeatsPerRow - 1 && pay_admit_cycles.size() > 0) begin
          longint unsigned held;
          held = cycle - pay_admit_cycles.pop_front();
          if (held > row_hold_max) row_hold_max = held;
        end
        row_pay_beat = (row_pay_beat + 1) % BeatsPerRow;
        row_pay_beats++;
        if (row_pay_beats == 1) row_pay_first_cycle = cycle;
        row_pay_last_cycle = cycle;
        ada_ref.check_row_payload_beat(row_pay_tid, row_pay_tdata, row_pay_tlast);
      end
      row_pay_held = row_pay_tvalid && !row_pay_tready;
      row_pay_prev = {row_pay_tdata, row_pay_tid, row_pay_tlast};
      if (row_req_valid && row_req_ready && row_req_opcode) row_updates_taken++;
      row_req_prev_taken = row_req_valid && row_req_ready;

      // Host responses: held until taken, then checked in order
      if (host_rsp_held && (!host_rsp_tvalid || host_rsp_prev !==
                            {host_rsp_tdata, host_rsp_tid, host_rsp_tlast, host_rsp_tuser}))
        fail("harness: host response beat withdrawn or changed before host_rsp_tready_i");
      if (host_rsp_tvalid && host_rsp_tready) begin
        ada_ref.check_host_response_beat(host_rsp_tid, host_rsp_tdata, host_rsp_tlast,
                                         host_rsp_tuser);
      end
      host_rsp_held = host_rsp_tvalid && !host_rsp_tready;
      host_rsp_prev = {host_rsp_tdata, host_rsp_tid, host_rsp_tlast, host_rsp_tuser};

      // Row responses into the engine
      if (row_rsp_tvalid && row_rsp_tready)
        ada_ref.row_response_beat(row_rsp_tid, row_rsp_tdata, row_rsp_tlast, row_rsp_tuser);

      // Credits into the engine, counted after what they pay for in this
      // cycle. Every tenant's response credits are counted.
      for (int index = 0; index < NumTenants; index++)
        if (host_rsp_credit[index]) ada_ref.grant_response_credit(index);
      if (row_req_credit[tenant] || row_pay_credit[tenant])
        ada_ref.return_row_credits(row_req_credit[tenant], row_pay_credit[tenant]);
    end
  end

  // Drop the extra row response beat once it is taken
  always @(posedge clk) begin
    if (rst_n && extra_rsp_valid && row_rsp_tready) extra_rsp_valid <= 1'b0;
  end

  // Added credit pulses last one cycle
  always @(posedge clk) begin
    extra_req_credit <= '0;
    extra_pay_credit <= '0;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // A write whose PSLVERR the monitor checks against the model
  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strobes = 4'hF);
    logic [31:0] unused;
    logic error;
    u_apb.transfer(1'b1, addr, data, strobes, unused, error);
    @(negedge clk);
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic error;
    u_apb.transfer(1'b0, addr, '0, 4'h0, data, error);
    @(negedge clk);
  endtask

  task automatic reg_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                            input string what, input logic [31:0] mask = '1);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf("%s: %s: register %h reads %h, expected %h (mask %h)", test_name, what, addr,
                     value, expected, mask));
    end
  endtask

  function automatic logic [ApbAddrW-1:0] table_reg(input int table_id,
                                                    input logic [ApbAddrW-1:0] field);
    return AdaRegTableBase + ApbAddrW'(table_id * AdaTableStride) + field;
  endfunction

  function automatic logic [ApbAddrW-1:0] counter_reg(input ada_counter_e counter);
    return AdaRegCounterBase + ApbAddrW'(AdaCounterStride * int'(counter));
  endfunction

  task automatic enable(input bit on);
    reg_write(AdaRegCtrl, {31'h0, on});
  endtask

  task automatic set_lr(input logic [31:0] value);
    reg_write(AdaRegLr, value);
  endtask

  task automatic set_eps(input logic [31:0] value);
    reg_write(AdaRegEps, value);
  endtask

  // Table settings, the region moved by clearing its row count first
  task automatic set_table(input int table_id, input bit adagrad, input format_e format,
                           input int base, input int rows);
    reg_write(table_reg(table_id, AdaRegTableStateRows), '0);
    reg_write(table_reg(table_id, AdaRegTableStateBase), 32'(base));
    reg_write(table_reg(table_id, AdaRegTableStateRows), 32'(rows));
    reg_write(table_reg(table_id, AdaRegTableCtrl), {30'h0, format, adagrad});
  endtask

  // ---------------------------------------------------------------------------
  // State commands
  // ---------------------------------------------------------------------------

  // Poll STATE_STATUS until the command in progress ends
  task automatic wait_state_done(input string what);
    logic [31:0] status;
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (cmd_open && cycle - start_cycle < 2 * cmd_bound + 100) reg_read(AdaRegStateStatus, status);
    if (cmd_open) fail($sformatf("%s: %s: state command not ended in %0d cycles", test_name, what,
                                 cycle - start_cycle));
  endtask

  task automatic state_init(input int table_id, input logic [31:0] value);
    reg_write(AdaRegStateInit, value);
    reg_write(AdaRegStateCmd, {18'h0, 6'(table_id), 6'h0, STATE_OP_INIT});
    wait_state_done($sformatf("INIT of table %0d", table_id));
  endtask

  task automatic state_write(input int word, input logic [31:0] value);
    reg_write(AdaRegStateAddr, 32'(word));
    reg_write(AdaRegStateWdata, value);
    reg_write(AdaRegStateCmd, {30'h0, STATE_OP_WRITE});
    wait_state_done($sformatf("WRITE of word %0d", word));
  endtask

  // READ a word and check it against the model; the value read is returned
  task automatic state_read(input int word, output logic [31:0] value);
    reg_write(AdaRegStateAddr, 32'(word));
    reg_write(AdaRegStateCmd, {30'h0, STATE_OP_READ});
    wait_state_done($sformatf("READ of word %0d", word));
    reg_read(AdaRegStateRdata, value);
    if (cmd_read_ready) begin
      ada_ref.check_state_read(value, cmd_read_corrected, cmd_read_uncorrectable);
      cmd_read_ready = 1'b0;
    end
  endtask

  // Words of the model's store read back once the engine is quiet
  task automatic check_words(input string what, input int unsigned words[$]);
    int checked;
    checked = 0;
    foreach (words[index]) begin
      logic [31:0] value;
      bit [31:0] expected;
      if (!ada_ref.store.exists(words[index])) continue;
      state_read(words[index], value);
      if (ada_ref.state_word(words[index], expected) && value !== expected)
        fail($sformatf("%s: %s: word %0d reads %h, expected %h", test_name, what, words[index],
                       value, expected));
      checked++;
    end
    $display("%s: %s: %0d state words read back", test_name, what, checked);
  endtask

  task automatic check_store(input string what, input int first, input int count);
    int unsigned words[$];
    for (int word = first; word < first + count; word++) words.push_back(word);
    check_words(what, words);
  endtask

  // Every word that an update has stepped since reset
  task automatic check_stepped_words(input string what);
    int unsigned words[$];
    foreach (word_step_cycle[word]) words.push_back(word);
    check_words(what, words);
  endtask

  // No update has stepped the word lately, no command is in progress and the
  // word holds no fault yet, so that a fault put into it now is read by the
  // next update only and has a known outcome
  function automatic bit word_quiet(input int unsigned word);
    return !cmd_open && (!word_step_cycle.exists(word) || cycle > word_step_cycle[word] + 100) &&
        !ada_ref.uncorrectable.exists(word) && !ada_ref.correctable.exists(word);
  endfunction

  // Make a quiet word uncorrectable, or give it one bit in error, through the backdoor
  task automatic corrupt_word(input int word, input bit uncorrectable);
    state_code_t code;
    int first, second;
    if (ada_store == null || !ada_store.reachable()) begin
      fail($sformatf("%s: the state store backdoor is not reachable", test_name));
      return;
    end
    code = ada_store.peek(word);
    first = $urandom_range(0, StateCodeW - 1);
    second = (first + 1 + $urandom_range(0, StateCodeW - 2)) % StateCodeW;
    code[first] = !code[first];
    if (uncorrectable) code[second] = !code[second];
    ada_store.poke(word, code);
    ada_ref.corrupt_word(word, uncorrectable);
    $display("%s: word %0d made %s", test_name, word,
             uncorrectable ? "uncorrectable" : "correctable");
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic ada_host_item_t make_item(input table_t table_id, input row_t row,
                                               input opcode_e opcode, input ada_tb_row_t payload,
                                               input int gap);
    ada_host_item_t item;
    item.tenant = -1;
    item.table_id = table_id;
    item.row = row;
    item.opcode = opcode;
    item.payload = payload;
    item.gap = gap;
    item.beyond_credit = 1'b0;
    item.payload_queued = 1'b0;
    return item;
  endfunction

  task automatic lookup(input int table_id, input row_t row, input int gap = 0);
    u_host.items.push_back(make_item(table_t'(table_id), row, OP_LOOKUP, '0, gap));
  endtask

  task automatic update(input int table_id, input row_t row, input ada_tb_row_t grad,
                        input int gap = 0);
    u_host.items.push_back(make_item(table_t'(table_id), row, OP_UPDATE, grad, gap));
  endtask

  // A request the engine must refuse: of another tenant, or beyond the credits
  task automatic refused_request(input int tenant, input int table_id, input row_t row,
                                 input opcode_e opcode);
    ada_host_item_t item;
    item = make_item(table_t'(table_id), row, opcode, '0, 0);
    if (tenant != int'(ada_ref.tenant)) item.tenant = tenant;
    else item.beyond_credit = 1'b1;
    u_host.items.push_back(item);
  endtask

  // A payload row that belongs to no update: of another tenant, or beyond the credits
  task automatic stray_row(input int tid, input ada_tb_row_t data);
    u_host.queue_row(data, tenant_t'(tid), 1'b1);
  endtask

  // Gradient near one in the table's format, with some special values
  function automatic ada_tb_row_t random_grad(input format_e format, input int special_percent = 0,
                                              input int low = 118, input int high = 128);
    ada_tb_row_t row;
    for (int word = 0; word < BeatsPerRow * DataW / 32; word++) begin
      logic [31:0] value;
      value = {1'($urandom_range(0, 1)), 8'($urandom_range(low, high)), 23'($urandom())};
      if (format == FMT_BF16)
        value = {1'($urandom_range(0, 1)), 8'($urandom_range(low, high)), 7'($urandom()),
                 1'($urandom_range(0, 1)), 8'($urandom_range(low, high)), 7'($urandom())};
      if (special_percent > 0 && $urandom_range(1, 100) <= special_percent) begin
        case ($urandom_range(0, 6))
          0: value = 32'h0000_0000;
          1: value = 32'h8000_0001;
          2: value = 32'h0000_8000;
          3: value = {1'($urandom_range(0, 1)), 8'h00, 23'($urandom())};
          4: value = {16'h0040, 16'h8001};
          5: value = {1'b0, 8'($urandom_range(150, 180)), 23'($urandom())};
          default: value = 32'h3F80_3F80;
        endcase
      end
      row[word*32+:32] = value;
    end
    return row;
  endfunction

  // Wait until the host has sent everything and the model owes nothing
  task automatic wait_quiet(input longint unsigned timeout, input string what);
    longint unsigned start_cycle, last_report;
    logic [31:0] status;
    start_cycle = cycle;
    last_report = cycle;
    while ((u_host.busy() || !ada_ref.idle()) && cycle - start_cycle < timeout) begin
      @(posedge clk);
      if (cycle - last_report >= 50000) begin
        last_report = cycle;
        $display("%s: %s, cycle %0d, %0d requests to send, %0d outstanding, %0d taken in the engine",
                 test_name, what, cycle, u_host.items.size(), u_host.outstanding_count,
                 ada_ref.taken.size());
      end
    end
    if (u_host.busy() || !ada_ref.idle()) begin
      fail($sformatf(
           "%s: %s not done in %0d cycles: %0d requests and %0d rows unsent, %0d outstanding, %0d taken, %0d forwards and %0d payloads due, %0d own responses due",
           test_name, what, timeout, u_host.items.size(), u_host.rows.size(),
           u_host.outstanding_count, ada_ref.taken.size(), ada_ref.forwards.size(),
           ada_ref.payloads.size(), ada_ref.owns.size()));
    end
    repeat (8) @(posedge clk);

    // Read STATUS, whose idle bit lets the model settle its store
    reg_read(AdaRegStatus, status);
  endtask

  // Wait for STATUS.idle, which settles the model's store
  task automatic wait_status_idle(input int timeout, input string what);
    logic [31:0] status;
    longint unsigned start_cycle;
    start_cycle = cycle;
    do reg_read(AdaRegStatus, status);
    while (!status[AdaStatusIdle] && cycle - start_cycle < timeout);
    if (!status[AdaStatusIdle])
      fail($sformatf("%s: %s: STATUS not idle in %0d cycles (%h)", test_name, what, timeout, status));
  endtask

  // ---------------------------------------------------------------------------
  // Checks at quiet points
  // ---------------------------------------------------------------------------

  // STATUS, counters, ECC_CORRECTED, the error count and log and the interrupt against the model
  task automatic check_registers(input string what);
    int saved_percent;
    logic [31:0] value, status, row;
    saved_percent = u_host.credit_percent;
    u_host.credit_percent = 0;
    repeat (4) @(posedge clk);

    reg_read(AdaRegStatus, status);
    if (status[AdaStatusIdle] !== 1'b1 || status[AdaStatusFence] !== 1'b0 ||
        status[15:8] !== 8'(ReqCredits) || status[19:16] !== 4'(PayCredits) ||
        status[31:24] !== 8'(ada_ref.rsp_credits_held())) begin
      fail($sformatf("%s: %s: STATUS %h, expected idle with %0d response credits", test_name, what,
                     status, ada_ref.rsp_credits_held()));
    end
    if (status[AdaStatusIdle]) ada_ref.settle();
    for (int counter = 0; counter < AdaNumCounters; counter++) begin
      ada_counter_e name;
      name = ada_counter_e'(counter);
      if (name == ACTR_STALLS) continue;
      reg_read(counter_reg(name), value);
      if (value !== 32'(ada_ref.counter(name)))
        fail($sformatf("%s: %s: %s reads %0d, expected %0d", test_name, what, name.name(), value,
                       ada_ref.counter(name)));
    end
    reg_expect(AdaRegEccCorrected, 32'(ada_ref.ecc_corrected), {what, ", ECC_CORRECTED"});
    reg_expect(AdaRegErrCount, 32'(ada_ref.err_count), {what, ", ERR_COUNT"});
    reg_expect(AdaRegIrqStatus, {30'h0, ada_ref.irq_status}, {what, ", IRQ_STATUS"});
    if (irq !== ada_ref.irq()) fail($sformatf("%s: %s: irq_o %b, expected %b", test_name, what,
                                              irq, ada_ref.irq()));

    // The log keeps the first event, or one of those that came in its cycle
    reg_read(AdaRegErrStatus, status);
    reg_read(AdaRegErrRow, row);
    if (ada_ref.events.size() <= 1) begin
      if (status !== ada_ref.err_status() || row !== ada_ref.err_row())
        fail($sformatf("%s: %s: ERR_STATUS %h ERR_ROW %h, expected %h %h", test_name, what, status,
                       row, ada_ref.err_status(), ada_ref.err_row()));
    end else begin
      bit found;
      found = 1'b0;
      foreach (ada_ref.events[index]) begin
        if (status[7:4] == ada_ref.events[index].code && status[14:8] == ada_ref.events[index].tag &&
            status[21:16] == ada_ref.events[index].table_id && row[27:0] == ada_ref.events[index].row)
          found = 1'b1;
      end
      if (status[1:0] !== 2'b11 || !found)
        fail($sformatf("%s: %s: ERR_STATUS %h ERR_ROW %h is none of the %0d events counted",
                       test_name, what, status, row, ada_ref.events.size()));
    end
    u_host.credit_percent = saved_percent;
  endtask

  task automatic clear_errors();
    reg_write(AdaRegErrClear, '0);
    reg_write(AdaRegIrqStatus, 32'h3);
  endtask

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  // Tests that share one build wait here unless +test= names them. With hold
  // set, the first reset stays asserted until the test calls reset_release.
  task automatic start(input string name, input longint unsigned cycles, input bit hold = 1'b0);
    string chosen;
    if ($value$plusargs("test=%s", chosen) && chosen != name) wait (1'b0);
    test_name = name;
    #1 reset_time = $time;
    rst_n = 1'b0;
    running = 1'b1;
    watchdog_cycles = cycles;
    ada_ref = new(StateRows, NumTenants, ReqCredits, PayCredits);
    $display("%s: %s size, %0d tenants, %0d state words, watchdog %0d cycles", name,
             Layout ? "layout" : "full", NumTenants, StateRows, cycles);
    @(negedge clk);
    if (hold) reset_assert(8);
    else reset_block(8);
  endtask

  // Assert reset now, hold it, and release it just after a falling edge
  task automatic reset_block(input int cycles);
    reset_time = $time;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset the engine, the host and the row server together. The reset ends
  // in reset_release, so an APB access started with it has its setup cycle in
  // the first cycle after reset.
  task automatic reset_assert(input int cycles);
    reset_time = $time;
    rst_n = 1'b0;
    u_host.clear();
    u_apb.abort();
    ada_ref.reset();
    word_step_cycle.delete();
    extra_rsp_valid = 1'b0;
    for (int table_id = 0; table_id < NumTables; table_id++)
      u_server.table_format[table_id] = FMT_FP32;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
  endtask

  // Release reset with a transfer on every input port in the first cycle
  // after it: the head request, the first payload beat, a response credit
  // and a row response beat of another tenant
  task automatic reset_release(input bit offer = 1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    if (!offer) return;
    if (u_host.items.size() > 0) u_host.present_head();
    u_host.queue_early();
    u_host.offer_row_now();
    u_host.grant_now();
    if (NumTenants > 1) begin
      extra_rsp_valid = 1'b1;
      extra_rsp_tid = tenant_t'(NumTenants - 1);
      extra_rsp_data = {16{32'hDEAD_BEEF}};
      extra_rsp_user = '{tag: tag_t'($urandom()), opcode: OP_LOOKUP, status: ST_OKAY};
    end
  endtask

  task automatic finish();
    int unsigned errors;
    ada_ref.report(test_name);
    $display("%s: host sent %0d requests and %0d rows, %0d responses (%0d OKAY, %0d POISON, %0d DECERR, %0d status 3)",
             test_name, u_host.requests_sent, u_host.rows_sent, u_host.responses,
             u_host.responses_by_status[0], u_host.responses_by_status[1],
             u_host.responses_by_status[2], u_host.responses_by_status[3]);
    $display("%s: engine took %0d requests and refused %0d, row server took %0d, at most %0d outstanding at the host and %0d at the row server",
             test_name, requests_taken, requests_refused, u_server.requests_taken,
             u_host.max_outstanding, u_server.max_outstanding);
    errors = error_count + ada_ref.errors;
    if (errors == 0) $display("%s: PASS", test_name);
    else $display("%s: FAIL, %0d errors", test_name, errors);
    $finish;
  endtask

endmodule

// Pooling engine testbench harness

`include "bzt_tb_ports.svh"

`ifdef BZT_LAYOUT
`define BZT_POOL_LAYOUT_DEFAULT 1'b1
`else
`define BZT_POOL_LAYOUT_DEFAULT 1'b0
`endif

// Each test instantiates the harness as tb. A build of several tests defines
// BZT_SHARED_HARNESS and instantiates one harness beside them instead.
`ifdef BZT_SHARED_HARNESS
`define BZT_POOL_HARNESS
`else
`define BZT_POOL_HARNESS tb_pool_top tb ();
`endif

`ifndef BZT_POOL_TRAIN_DUT
`define BZT_POOL_TRAIN_DUT bzt_pool_train_top
`endif

`ifndef BZT_POOL_INFER_DUT
`define BZT_POOL_INFER_DUT bzt_pool_infer_top
`endif

module tb_pool_top
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;
#(
    parameter bit Layout = `BZT_POOL_LAYOUT_DEFAULT
);

`ifdef BZT_POOL_INFER
  localparam bit Training = 1'b0;
`else
  localparam bit Training = 1'b1;
`endif

  localparam int NumSlots = Layout ? LayoutSlots : MaxSlots;
  localparam int NumTenants = Layout ? LayoutTenants : MaxTenants;
  localparam int ReqCredits = DefaultReqCredits;
  localparam int PayCredits = DefaultPayCredits;

  logic                            clk;
  logic                            rst_n;

  `BZT_POOL_SIGNALS_STREAMS

  // Row port
  logic                            req_valid;
  logic                            req_ready;
  tenant_t                         req_tenant;
  table_t                          req_table;
  row_t                            req_row;
  slot_id_t                        req_tag;
  logic                            req_opcode;
  logic           [NumTenants-1:0] req_credit;
  logic                            pay_tvalid;
  logic                            pay_tready;
  data_t                           pay_tdata;
  tenant_t                         pay_tid;
  logic                            pay_tlast;
  logic           [NumTenants-1:0] pay_credit;
  logic                            rsp_tvalid;
  logic                            rsp_tready;
  data_t                           rsp_tdata;
  tenant_t                         rsp_tid;
  logic                            rsp_tlast;
  rsp_user_t                       rsp_tuser;
  logic           [NumTenants-1:0] rsp_credit;

  // Registers
  `BZT_SIGNALS_APB_OF()

  // Give a netlist no size parameters, since it has the layout size built in
`ifdef BZT_NETLIST
  `define BZT_POOL_INFER_SIZE
  `define BZT_POOL_TRAIN_SIZE

  initial if (!Layout) $fatal(1, "tb_pool_top: the netlist is built at the layout size only");
`else
  `define BZT_POOL_INFER_SIZE #(.NumSlots(NumSlots), .NumTenants(NumTenants), .ReqCredits(ReqCredits))
  `define BZT_POOL_TRAIN_SIZE \
    #(.NumSlots(NumSlots), .NumTenants(NumTenants), .ReqCredits(ReqCredits), .PayCredits(PayCredits))
`endif

  // Keep each instance on one line, where the layout flow's port check looks
  // for width findings
`ifdef BZT_POOL_INFER
  `BZT_POOL_INFER_DUT `BZT_POOL_INFER_SIZE u_dut (`BZT_POOL_PORTS_INFER_TOP(), .req_ready_i(req_ready));

  assign grad_tready = 1'b0;
  assign req_opcode = 1'b0;
  assign pay_tvalid = 1'b0;
  assign pay_tdata = '0;
  assign pay_tid = '0;
  assign pay_tlast = 1'b0;
`else
  `BZT_POOL_TRAIN_DUT `BZT_POOL_TRAIN_SIZE u_dut (`BZT_POOL_PORTS_TRAIN_TOP(), .req_ready_i(req_ready));
`endif

  bzt_pool_server #(
      .NumTenants(NumTenants),
      .NumSlots  (NumSlots),
      .Training  (Training)
  ) u_server (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      `BZT_PORTS_REQUEST,
      .req_ready_o(req_ready),
      `BZT_PORTS_UPDATE,
      `BZT_PORTS_RESPONSE
  );

  bzt_apb u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      `BZT_PORTS_APB
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  string           test_name = "tb_pool_top";
  longint unsigned watchdog_cycles = 1_000_000;
  bit              running;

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
               error_count + (pool_ref != null ? pool_ref.errors : 0));
      $finish;
    end
  end

  initial rst_n = 1'b0;

  // Assert reset now, hold it, and release it just after a falling edge
  task automatic reset_block(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stream sources and sink
  // ---------------------------------------------------------------------------

  typedef struct {
    pool_entry_t entry;
    bit          last;
    int          gap;
  } idx_item_t;

  typedef struct {
    pool_row_t row;
    int        gap;
  } grad_item_t;

  idx_item_t  idx_items                [$];
  grad_item_t grad_items               [$];
  int         idx_valid_percent = 100;
  int         grad_valid_percent = 100;
  int         out_ready_percent = 100;
  int         idx_gap_left;
  int         grad_gap_left;
  int         grad_beat;
  bit         idx_first_offer;
  bit         grad_first_offer;

  function automatic bit chance(input int percent);
    return $urandom_range(1, 100) <= percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_tvalid  <= 1'b0;
      idx_tdata   <= '0;
      idx_tlast   <= 1'b0;
      grad_tvalid <= 1'b0;
      grad_tdata  <= '0;
      grad_tlast  <= 1'b0;
      out_tready  <= 1'b0;
      grad_beat = 0;
      idx_gap_left = 0;
      grad_gap_left = 0;
    end else begin
      bit idx_taken, grad_taken;
      idx_taken  = idx_tvalid && idx_tready;
      grad_taken = grad_tvalid && grad_tready;

      // Index entries
      if (idx_taken) begin
        void'(idx_items.pop_front());
        if (idx_items.size() > 0) idx_gap_left = idx_items[0].gap;
      end
      if (!idx_tvalid || idx_taken) begin
        if (idx_gap_left > 0) begin
          idx_gap_left--;
          idx_tvalid <= 1'b0;
        end else if (idx_items.size() > 0 && chance(idx_valid_percent)) begin
          idx_tvalid <= 1'b1;
          idx_tdata  <= idx_items[0].entry;
          idx_tlast  <= idx_items[0].last;
        end else begin
          idx_tvalid <= 1'b0;
        end
      end

      // Gradient beats
      if (grad_taken) begin
        grad_beat++;
        if (grad_beat == BeatsPerRow) begin
          grad_beat = 0;
          void'(grad_items.pop_front());
          if (grad_items.size() > 0) grad_gap_left = grad_items[0].gap;
        end
      end
      if (!grad_tvalid || grad_taken) begin
        if (grad_beat == 0 && grad_gap_left > 0) begin
          grad_gap_left--;
          grad_tvalid <= 1'b0;
        end else if (Training && grad_items.size() > 0 && chance(grad_valid_percent)) begin
          grad_tvalid <= 1'b1;
          grad_tdata  <= grad_items[0].row[grad_beat*DataW+:DataW];
          grad_tlast  <= grad_beat == BeatsPerRow - 1;
        end else begin
          grad_tvalid <= 1'b0;
        end
      end

      out_tready <= chance(out_ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Measurements
  longint unsigned                              out_beats;
  longint unsigned                              out_first_cycle;
  longint unsigned                              out_last_cycle;
  longint unsigned                              out_bags;
  longint unsigned                              idx_taken_count;
  longint unsigned                              grad_rows_taken;
  longint unsigned                              credit_mismatches;
  longint unsigned                              idx_wait_cycles;
  longint unsigned                              grad_wait_cycles;
  longint unsigned                              req_wait_cycles;
  longint unsigned                              rsp_last_beat_cycle;
  longint unsigned                              out_first_valid_cycle;
  bit                                           out_bag_started;

  int                                           grad_monitor_beat;
  pool_row_t                                    grad_monitor_row;
  int                                           cycles_since_reset;
  int                                           reset_cycles;
  bit                                           req_prev_valid;
  bit                                           req_prev_taken;
  logic            [TenantW+TableW+RowW+TagW:0] req_prev_fields;
  bit                                           pay_prev_held;
  logic            [           DataW+TenantW:0] pay_prev_fields;
  bit                                           out_prev_held;
  logic            [          DataW+OutUserW:0] out_prev_fields;

  always @(posedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    cycles_since_reset = rst_n ? cycles_since_reset + 1 : 0;

    // Outputs low in reset
    if (!rst_n && reset_cycles >= 2) begin
      if ({idx_tready, grad_tready, out_tvalid, req_valid, rsp_tready, rsp_credit, pay_tvalid, pready, irq} !== '0) begin
        fail({
             $sformatf(
                 "harness: an output is not low in reset (idx_tready %b grad_tready %b out_tvalid %b ",
                 idx_tready,
                 grad_tready,
                 out_tvalid
             ),
             $sformatf(
                 "req_valid %b rsp_tready %b rsp_credit %b pay_tvalid %b pready %b irq %b)",
                 req_valid,
                 rsp_tready,
                 rsp_credit,
                 pay_tvalid,
                 pready,
                 irq
             )
             });
      end
    end

    // The first cycle after reset ends at the first rising edge with rst_n high. Ready outputs are low
    // in it, and the response and gradient readies rise in the second.
    if (rst_n && cycles_since_reset == 1 && {idx_tready, grad_tready, rsp_tready} !== '0) begin
      fail($sformatf(
           "harness: a ready is high in the first cycle after reset (idx %b grad %b rsp %b)",
           idx_tready,
           grad_tready,
           rsp_tready
           ));
    end
    if (rst_n && cycles_since_reset == 2 && (idx_tready !== 1'b0 || grad_tready !== Training)) begin
      fail($sformatf(
           "harness: in the second cycle after reset idx_tready_o is %b and grad_tready_o %b",
           idx_tready,
           grad_tready
           ));
    end
    if (rst_n && cycles_since_reset >= 2 && rsp_tready !== 1'b1) begin
      fail("harness: rsp_tready_o low after the first cycle out of reset");
    end

    if (rst_n && pool_ref != null) begin
      // Cycles in which a source or the engine waits for its peer
      if (idx_tvalid && !idx_tready) idx_wait_cycles++;
      if (grad_tvalid && !grad_tready) grad_wait_cycles++;
      if (req_valid && !req_ready) req_wait_cycles++;

      // Index entries and gradient rows taken
      if (idx_tvalid && idx_tready) begin
        idx_taken_count++;
        pool_ref.entry(idx_tdata, idx_tlast, cycle);
      end
      if (grad_tvalid && grad_tready) begin
        grad_monitor_row[grad_monitor_beat*DataW+:DataW] = grad_tdata;
        grad_monitor_beat++;
        if (grad_monitor_beat == BeatsPerRow) begin
          grad_monitor_beat = 0;
          grad_rows_taken++;
          pool_ref.grad_row(grad_monitor_row);
        end
      end

      // Last beat of each response of the engine's tenant, and the first output beat of each bag
      if (rsp_tvalid && rsp_tready && rsp_tlast && rsp_tid == pool_ref.tenant)
        rsp_last_beat_cycle = cycle;
      if (out_tvalid && !out_bag_started) begin
        out_first_valid_cycle = cycle;
        out_bag_started = 1'b1;
      end
      if (out_tvalid && out_tready && out_tlast) out_bag_started = 1'b0;

      // Output beats
      if (out_tvalid && out_tready) begin
        out_beats++;
        if (out_beats == 1) out_first_cycle = cycle;
        out_last_cycle = cycle;
        if (out_tlast) out_bags++;
        pool_ref.output_beat(out_tdata, out_tlast, out_tuser, cycle);
      end
    end

    if (!rst_n) begin
      grad_monitor_beat = 0;
      out_bag_started = 1'b0;
      req_prev_valid = 1'b0;
      pay_prev_held = 1'b0;
      out_prev_held = 1'b0;
    end else begin
      bit fresh;
      logic [NumTenants-1:0] expected_credit;

      // A request stays presented, unchanged, until it is taken
      if (req_prev_valid && !req_prev_taken &&
          (!req_valid || req_prev_fields !== {req_tenant, req_table, req_row, req_tag, req_opcode})) begin
        fail($sformatf(
             "harness: request tag %0d withdrawn or changed before it was taken",
             req_prev_fields[TagW:1]
             ));
      end

      // One response credit pulses in the first cycle of every request presented
      fresh = req_valid && (!req_prev_valid || req_prev_taken);
      expected_credit = '0;
      if (fresh && int'(req_tenant) < NumTenants) expected_credit[req_tenant] = 1'b1;
      if (rsp_credit !== expected_credit) begin
        credit_mismatches++;
        if (credit_mismatches <= 5) begin
          fail($sformatf(
               "harness: rsp_credit_o %b, expected %b (request %s, tag %0d)",
               rsp_credit,
               expected_credit,
               fresh ? "presented first" : req_valid ? "held" : "absent",
               req_tag
               ));
        end
      end
      req_prev_valid  = req_valid;
      req_prev_taken  = req_valid && req_ready;
      req_prev_fields = {req_tenant, req_table, req_row, req_tag, req_opcode};

      // Payload and output beats stay until taken
      if (pay_prev_held && (!pay_tvalid || pay_prev_fields !== {pay_tdata, pay_tid, pay_tlast})) begin
        fail("harness: payload beat withdrawn or changed before pay_tready_i");
      end
      pay_prev_held   = pay_tvalid && !pay_tready;
      pay_prev_fields = {pay_tdata, pay_tid, pay_tlast};
      if (out_prev_held && (!out_tvalid || out_prev_fields !== {out_tdata, out_tuser, out_tlast})) begin
        fail("harness: output beat withdrawn or changed before out_tready_i");
      end
      out_prev_held   = out_tvalid && !out_tready;
      out_prev_fields = {out_tdata, out_tuser, out_tlast};

      // Unknown bits on valid transfers
      if (req_valid && $isunknown({req_tenant, req_table, req_row, req_tag, req_opcode})) begin
        fail("harness: request with unknown bits");
      end
      if (out_tvalid && $isunknown({out_tdata, out_tuser, out_tlast}))
        fail("harness: output beat with unknown bits");
      if (pay_tvalid && $isunknown({pay_tdata, pay_tid, pay_tlast}))
        fail("harness: payload beat with unknown bits");
      if ($isunknown(
              {
                req_valid,
                out_tvalid,
                pay_tvalid,
                idx_tready,
                grad_tready,
                rsp_tready,
                rsp_credit,
                irq
              }
          )) begin
        fail("harness: a valid, ready, credit or interrupt output is unknown");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [63:0] format_mirror;

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic reg_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    u_apb.read_expect(addr, expected, mask);
  endtask

  function automatic logic [ApbAddrW-1:0] counter_reg(input pool_counter_e counter);
    return PoolRegCounterBase + ApbAddrW'(PoolCounterStride * int'(counter));
  endfunction

  task automatic enable(input bit on);
    reg_write(PoolRegCtrl, {31'h0, on});
  endtask

  // Table formats of the engine and the row server. Entries taken in or after the access cycle use the new bits.
  task automatic set_formats(input logic [63:0] bits);
    reg_write(PoolRegFormatLo, bits[31:0]);
    reg_write(PoolRegFormatHi, bits[63:32]);
    format_mirror = bits;
    pool_ref.format_bits = bits;
    for (int table_id = 0; table_id < NumTables; table_id++)
      u_server.table_format[table_id] = format_e'(bits[table_id]);
  endtask

  task automatic set_format(input int table_id, input format_e format);
    logic [63:0] bits;
    bits = format_mirror;
    bits[table_id] = format;
    set_formats(bits);
  endtask

  // Wait until STATUS reads idle
  task automatic wait_status_idle(input int timeout);
    logic [31:0] status;
    longint unsigned start_cycle;
    start_cycle = cycle;
    do begin
      reg_read(PoolRegStatus, status);
    end while (!status[0] && cycle - start_cycle < timeout);
    if (!status[0])
      fail($sformatf("%s: STATUS not idle in %0d cycles (%h)", test_name, timeout, status));
  endtask

  // Change the tenant the way software must: stop intake, wait for idle, write, enable again
  task automatic set_tenant(input int tenant);
    enable(1'b0);
    wait_status_idle(200000);
    u_server.inject_hold = 1'b1;
    while (u_server.sending && u_server.sending_injected) @(posedge clk);
    reg_write(PoolRegTenant, 32'(tenant));
    pool_ref.tenant = tenant_t'(tenant);
    repeat (2) @(posedge clk);
    u_server.inject_hold = 1'b0;
    enable(1'b1);
  endtask

  // A TENANT write at any time. A write taken must have found the engine idle, and one refused
  // is an error event.
  task automatic tenant_write(input int tenant, output bit taken);
    logic [31:0] unused;
    logic refused;
    bit busy_before;
    u_server.inject_hold = 1'b1;
    while (u_server.sending && u_server.sending_injected) @(posedge clk);

    // Note whether slots are held or credits out in the setup cycle: a request presented, taken and
    // not answered, or being answered. Entries waiting in the intake queue hold no slot.
    fork
      u_apb.transfer(1'b1, PoolRegTenant, 32'(tenant), 4'hF, unused, refused);
      begin
        @(posedge clk iff (psel && !penable && pwrite && paddr == PoolRegTenant));
        busy_before = req_valid || u_server.done.size() > 0 ||
            (u_server.sending && !u_server.sending_injected);
        for (int other = 0; other < NumTenants; other++)
        if (u_server.queue[other].size() > 0) busy_before = 1'b1;
      end
    join
    taken = !refused;
    if (refused) begin
      pool_ref.error_event(POOL_ERR_TENANT, '0, '0, '0, '0);
    end else begin
      if (tenant >= NumTenants) fail($sformatf("%s: TENANT write of %0d taken", test_name, tenant));
      if (busy_before)
        fail($sformatf("%s: TENANT write taken while requests were outstanding", test_name));
      pool_ref.tenant = tenant_t'(tenant);
    end
    repeat (2) @(posedge clk);
    u_server.inject_hold = 1'b0;
  endtask

  task automatic clear_counters();
    for (int counter = 0; counter < PoolNumCounters; counter++)
      reg_write(counter_reg(pool_counter_e'(counter)), '0);
    pool_ref.count_fwd_bags = 0;
    pool_ref.count_bwd_bags = 0;
    pool_ref.count_rows = 0;
    pool_ref.count_updates = 0;
    pool_ref.count_err_bags = 0;
  endtask

  task automatic clear_errors();
    reg_write(PoolRegErrClear, '0);
    reg_write(PoolRegIrqStatus, 32'h1);
    pool_ref.count_errors = 0;
    pool_ref.error_events.delete();
  endtask

  // Counters and error count against the model
  task automatic check_counters(input string what);
    logic [31:0] value;
    longint unsigned expected[PoolNumCounters];
    expected[PCTR_FWD_BAGS] = pool_ref.count_fwd_bags;
    expected[PCTR_BWD_BAGS] = pool_ref.count_bwd_bags;
    expected[PCTR_ROWS] = pool_ref.count_rows;
    expected[PCTR_UPDATES] = pool_ref.count_updates;
    expected[PCTR_ERR_BAGS] = pool_ref.count_err_bags;
    for (int counter = 0; counter < int'(PCTR_STALLS); counter++) begin
      pool_counter_e name;
      name = pool_counter_e'(counter);
      reg_read(counter_reg(name), value);
      if (value != 32'(expected[counter])) begin
        fail($sformatf(
             "%s: %s: counter %s reads %0d, expected %0d",
             test_name,
             what,
             name.name(),
             value,
             expected[counter]
             ));
      end
    end
    reg_read(PoolRegErrCount, value);
    if (value != 32'(pool_ref.count_errors)) begin
      fail(
          $sformatf(
          "%s: %s: ERR_COUNT reads %0d, expected %0d", test_name, what, value, pool_ref.count_errors
          ));
    end
    reg_read(PoolRegIrqStatus, value);
    if (value[0] != (pool_ref.count_errors > 0)) begin
      fail($sformatf(
           "%s: %s: IRQ_STATUS %h after %0d error events",
           test_name,
           what,
           value,
           pool_ref.count_errors
           ));
    end
    reg_read(PoolRegErrStatus, value);
    if (value[0] != (pool_ref.count_errors > 0) || value[1] != (pool_ref.count_errors > 1)) begin
      fail($sformatf(
           "%s: %s: ERR_STATUS %h after %0d error events",
           test_name,
           what,
           value,
           pool_ref.count_errors
           ));
    end
  endtask

  // The log holds exactly this event
  task automatic check_log(input string what, input pool_err_e code, input bit overflow,
                           input int tag, input int table_id, input int row, input int bag_id);
    u_apb.read_expect(PoolRegErrStatus, {
                      10'h0, 6'(table_id), 1'b0, 7'(tag), code, 2'b00, overflow, 1'b1}, '1);
    u_apb.read_expect(PoolRegErrRow, {4'h0, 28'(row)}, '1);
    u_apb.read_expect(PoolRegErrBag, {16'h0, 16'(bag_id)}, '1);
  endtask

  // The log holds the first event the model counted since the last clear
  task automatic check_log_model(input string what);
    ref_err_t first;
    if (pool_ref.error_events.size() == 0) begin
      u_apb.read_expect(PoolRegErrStatus, '0, '1);
      return;
    end
    first = pool_ref.error_events[0];
    $display("%s: %s: log expects code %0d tag %0d table %0d row %0d bag id %h", test_name, what,
             first.code, first.tag, first.table_id, first.row, first.bag_id);
    check_log(what, first.code, pool_ref.error_events.size() > 1, first.tag, first.table_id,
              first.row, first.bag_id);
  endtask

  // The log holds one of the events the model counted since the last clear, with its fields
  task automatic check_log_among(input string what);
    logic [31:0] status, row, bag;
    bit found;
    reg_read(PoolRegErrStatus, status);
    reg_read(PoolRegErrRow, row);
    reg_read(PoolRegErrBag, bag);
    found = pool_ref.error_events.size() == 0 && status == 0;
    foreach (pool_ref.error_events[index]) begin
      ref_err_t item;
      item = pool_ref.error_events[index];
      if (status[7:4] == item.code && status[14:8] == item.tag && status[21:16] == item.table_id &&
          row[27:0] == item.row && bag[15:0] == item.bag_id) begin
        found = 1'b1;
      end
    end
    $display("%s: %s: log holds code %0d tag %0d table %0d row %0d bag id %h, %0d events counted",
             test_name, what, status[7:4], status[14:8], status[21:16], row[27:0], bag[15:0],
             pool_ref.error_events.size());
    if (!found)
      fail($sformatf("%s: %s: the logged event is none of the events counted", test_name, what));
  endtask

  // STATUS of an engine with nothing in flight
  task automatic check_idle_status(input string what);
    logic [31:0] status;
    reg_read(PoolRegStatus, status);
    if (status[0] !== 1'b1 || status[15:8] !== 8'h00 || status[23:16] !== 8'(ReqCredits) ||
        status[27:24] !== (Training ? 4'(PayCredits) : 4'h0)) begin
      fail($sformatf(
           "%s: %s: STATUS %h, expected idle with every credit held", test_name, what, status));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  bit scramble_ignored = 1'b1;

  function automatic pool_entry_t make_entry(input int table_id, input row_t row,
                                             input logic [31:0] weight, input direction_e direction,
                                             input bit empty, input int bag_id);
    pool_entry_t value;
    value = '0;
    value.table_id = table_t'(table_id);
    value.row = row;
    value.weight = weight;
    value.direction = direction;
    value.empty = empty;
    value.bag_id = bag_id_t'(bag_id);

    // Fill the bits the engine ignores: reserved bits, and the row and weight of an empty entry
    if (scramble_ignored) begin
      value.reserved_flags = 6'($urandom());
      value.reserved_table = 2'($urandom());
      value.reserved_row   = 4'($urandom());
      if (empty) begin
        value.row = row_t'($urandom());
        value.weight = $urandom();
      end
    end
    return value;
  endfunction

  bit entry_starts_bag = 1'b1;

  task automatic send_entry(input pool_entry_t value, input bit last, input int gap = 0);
    idx_item_t item;
    item.entry = value;
    if (scramble_ignored && !entry_starts_bag) item.entry.bag_id = bag_id_t'($urandom());
    entry_starts_bag = last;
    item.last = last;
    item.gap = gap;
    if (idx_items.size() == 0 && !idx_tvalid) idx_gap_left = gap;
    idx_items.push_back(item);
  endtask

  task automatic send_grad(input pool_row_t row, input int gap = 0);
    grad_item_t item;
    item.row = row;
    item.gap = gap;
    if (grad_items.size() == 0 && !grad_tvalid) grad_gap_left = gap;
    grad_items.push_back(item);
  endtask

  // Random values near one in either format
  function automatic pool_row_t random_row(input bit specials);
    pool_row_t row;
    for (int word = 0; word < RowWords; word++) begin
      logic [31:0] value;
      value = {
        1'($urandom_range(0, 1)),
        8'(8'd118 + 8'($urandom_range(0, 10))),
        7'($urandom()),
        1'($urandom_range(0, 1)),
        8'(8'd118 + 8'($urandom_range(0, 10))),
        7'($urandom())
      };
      if (specials && $urandom_range(0, 31) == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: value = 32'h7F80_0000;
          1: value = 32'hFF80_FF80;
          2: value = 32'h7FC0_0001;
          3: value = 32'h0000_0003;
          4: value = {16'h8001, 16'h0040};
          default: value = 32'h8000_0000;
        endcase
      end
      row[word*32+:32] = value;
    end
    return row;
  endfunction

  function automatic logic [31:0] random_weight(input bit specials);
    if (specials && $urandom_range(0, 63) == 0) begin
      case ($urandom_range(
          0, 4
      ))
        0: return 32'h0000_0000;
        1: return 32'h8000_0000;
        2: return 32'h7F80_0000;
        3: return 32'h0000_0001;
        default: return 32'h3F80_0000;
      endcase
    end
    return {1'($urandom_range(0, 1)), 8'(8'd120 + 8'($urandom_range(0, 10))), 23'($urandom())};
  endfunction

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  // Tests that share one build wait here unless +test= names them
  task automatic start(input string name, input longint unsigned cycles);
    string chosen;
    if ($value$plusargs("test=%s", chosen) && chosen != name) wait (1'b0);
    running = 1'b1;
    test_name = name;
    watchdog_cycles = cycles;
    pool_ref = new(Training, NumSlots, NumTenants);
    $display("%s: %s top, %0d slots, %0d tenants, watchdog %0d cycles", name,
             Training ? "training" : "inference", NumSlots, NumTenants, cycles);
    @(negedge clk);
    reset_block(8);
    format_mirror = '0;
  endtask

  // Reset the engine, the row server, the sources and the sink together. The reset ends just after the
  // falling edge that follows the return of this task, so an APB access started now has its setup cycle
  // in the first cycle after reset.
  task automatic reset_assert(input int cycles);
    rst_n = 1'b0;
    idx_items.delete();
    grad_items.delete();
    entry_starts_bag = 1'b1;
    u_apb.abort();
    pool_ref.reset();
    format_mirror = '0;
    for (int table_id = 0; table_id < NumTables; table_id++)
      u_server.table_format[table_id] = FMT_FP32;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
  endtask

  // Release reset and offer the queued entry and gradient beat at once, so that they are seen in the
  // first cycle after it
  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
    if (idx_items.size() > 0) begin
      idx_tvalid = 1'b1;
      idx_tdata = idx_items[0].entry;
      idx_tlast = idx_items[0].last;
      idx_gap_left = 0;
    end
    if (Training && grad_items.size() > 0) begin
      grad_tvalid = 1'b1;
      grad_tdata = grad_items[0].row[DataW-1:0];
      grad_tlast = 1'b0;
      grad_gap_left = 0;
    end
  endtask

  task automatic reset_all(input int cycles);
    reset_assert(cycles);
    reset_release();
  endtask

  // Wait until every entry and gradient row was taken and every bag has left
  task automatic wait_quiet(input longint unsigned timeout, input string what);
    longint unsigned start_cycle, last_report;
    start_cycle = cycle;
    last_report = cycle;
    while ((idx_items.size() > 0 || grad_items.size() > 0 || pool_ref.busy()) && cycle - start_cycle < timeout) begin
      @(posedge clk);
      if (cycle - last_report >= 50000) begin
        last_report = cycle;
        $display("%s: %s, cycle %0d, %0d entries and %0d gradient rows to send, %0d bags open",
                 test_name, what, cycle, idx_items.size(), grad_items.size(), pool_ref.bags.size());
      end
    end
    if (idx_items.size() > 0 || grad_items.size() > 0 || pool_ref.busy()) begin
      fail($sformatf(
           "%s: %s not done in %0d cycles: %0d entries and %0d gradient rows unsent, %0d bags open, %0d requests and %0d payloads expected",
           test_name,
           what,
           timeout,
           idx_items.size(),
           grad_items.size(),
           pool_ref.bags.size(),
           pool_ref.expected_requests.size(),
           pool_ref.expected_payloads.size()
           ));
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic finish();
    int unsigned errors;
    pool_ref.report(test_name);
    $display(
        "%s: row server took %0d requests, %0d responses injected, at most %0d outstanding",
        test_name, u_server.requests_taken,
        u_server.injected[0] + u_server.injected[1] + u_server.injected[2] + u_server.injected[3],
        u_server.max_outstanding);
    $display(
        "%s: waits: index %0d cycles, gradient %0d, request ready %0d; %0d response credits held at most",
        test_name, idx_wait_cycles, grad_wait_cycles, req_wait_cycles, u_server.max_credits_held);
    errors = error_count + pool_ref.errors;
    if (errors == 0) $display("%s: PASS", test_name);
    else $display("%s: FAIL, %0d errors", test_name, errors);
    $finish;
  endtask

endmodule

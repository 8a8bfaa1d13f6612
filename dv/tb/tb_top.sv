// Top-level testbench harness

`include "bzt_tb_ports.svh"

`ifdef BZT_LAYOUT
  `define BZT_LAYOUT_DEFAULT 1'b1
`else
  `define BZT_LAYOUT_DEFAULT 1'b0
`endif

// Each test instantiates the harness as tb. A build of several tests defines
// BZT_SHARED_HARNESS and instantiates one harness beside them instead, which
// their names under tb reach upwards.
`ifdef BZT_SHARED_HARNESS
  `define BZT_HARNESS
`else
  `define BZT_HARNESS tb_top tb ();
`endif

module tb_top
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
#(
  parameter bit Layout = `BZT_LAYOUT_DEFAULT
);

`ifndef BZT_TRAIN_DUT
  `define BZT_TRAIN_DUT bzt_train_top
`endif

`ifdef BZT_INFER
  localparam bit Training = 1'b0;
`else
  localparam bit Training = 1'b1;
`endif

  localparam int NumTenants = Layout ? LayoutTenants : MaxTenants;
  localparam int NumSets = Layout ? LayoutSets : MaxSets;
  localparam int NumMshrs = Layout ? LayoutMshrs : MaxMshrs;
  localparam int NumRespRows = Layout ? LayoutRespRows : MaxRespRows;
  localparam int NumTrackers = Layout ? LayoutTrackers : MaxTrackers;

  logic clk;
  logic rst_n;

  // Host ports
  `BZT_SIGNALS_HOST_OF()

  // Memory port
  `BZT_SIGNALS_AXI

  // Registers
  `BZT_SIGNALS_APB_OF()

  // Give a netlist no size parameters, since it has the layout size built in
`ifdef BZT_NETLIST
  `define BZT_DUT_SIZE

  initial if (!Layout) $fatal(1, "tb_top: the netlist is built at the layout size only");
`else
  `define BZT_DUT_SIZE \
    #(.NumTenants(NumTenants), .NumSets(NumSets), .NumMshrs(NumMshrs), .NumRespRows(NumRespRows), \
      .NumTrackers(NumTrackers))
`endif

`ifdef BZT_INFER
  bzt_infer_top `BZT_DUT_SIZE u_dut (`BZT_PORTS_INFER_TOP);

  assign pay_tready = 1'b0;
  assign pay_credit = '0;
  assign awvalid = 1'b0;
  assign awid = '0;
  assign awaddr = '0;
  assign awlen = AxiLen;
  assign awsize = AxiSize;
  assign awburst = AxiBurstIncr;
  assign awcache = AxiCache;
  assign awprot = AxiProt;
  assign wvalid = 1'b0;
  assign wdata = '0;
  assign wstrb = '1;
  assign wlast = 1'b0;
  assign bready = 1'b1;
`else
  `BZT_TRAIN_DUT `BZT_DUT_SIZE u_dut (`BZT_PORTS_TRAIN_TOP);
`endif

  bzt_axi_mem #(
    .HasWrite (Training),
    .MaxReads (64),
    .MaxWrites(64)
  ) u_mem (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    `BZT_PORTS_AXI_READ,
    `BZT_PORTS_AXI_WRITE
  );

  bzt_host_port #(
    .NumTenants(NumTenants),
    .Training  (Training)
  ) u_port (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    `BZT_PORTS_REQUEST,
    `BZT_PORTS_UPDATE,
    `BZT_PORTS_RESPONSE
  );

  bzt_apb u_apb (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    `BZT_PORTS_APB
  );

  // Memory as the reference model sees it
  class tb_mem_view extends bzt_mem_view;
    virtual function ref_row_t read_row(input logic [AddrW-1:0] addr);
      return u_mem.peek_row(addr);
    endfunction
  endclass

  // Clock, cycle count and watchdog
  string           test_name = "tb_top";
  longint unsigned watchdog_cycles = 1_000_000;

  // Start the clock only once a test has started. Tests that share one build
  // are all instantiated, and every one but the test named by +test= waits
  // in start().
  bit running;

  initial begin
    clk = 1'b0;
    wait (running);
    forever #1 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      fail($sformatf("%s: watchdog at %0d cycles", test_name, watchdog_cycles));
      $display("%s: FAIL, %0d errors", test_name, error_count + (ref_model != null ? ref_model.errors : 0));
      $finish;
    end
  end

  // Every ready, valid and credit output is low in reset
  int reset_cycles;

  always @(posedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles >= 2) begin
      if ({req_credit, rsp_tvalid, arvalid, rready, pready, irq} !== '0 ||
          (Training && {pay_credit, pay_tready, awvalid, wvalid, bready} !== '0)) begin
        fail("harness: an output is not low in reset");
      end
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

  task automatic start(input string name, input longint unsigned cycles);
    string chosen;
    tb_mem_view view;
    if ($value$plusargs("test=%s", chosen) && chosen != name) wait (1'b0);
    running = 1'b1;
    test_name = name;
    watchdog_cycles = cycles;
    ref_model = new(NumTenants);
    view = new();
    ref_model.mem = view;
    $display("%s: %s top, %0d tenants, %0d sets, %0d MSHRs, watchdog %0d cycles", name,
             Training ? "training" : "inference", NumTenants, NumSets, NumMshrs, cycles);
    @(negedge clk);
    reset_block(8);
  endtask

  // Start a test with the default hosts and one table per tenant
  task automatic setup(input string name, input longint unsigned cycles, input longint unsigned rows = 4096);
    start(name, cycles);
    hosts_default();
    default_tables(rows);
  endtask

  // Requests
  task automatic send(input int tenant, input int table_id, input row_t row, input opcode_e opcode,
                      input row_data_t payload, input int gap = 0);
    host_item_t item;
    item.table_id = table_t'(table_id);
    item.row = row;
    item.opcode = opcode;
    item.payload = payload;
    item.gap = gap;
    host_queue[tenant].push_back(item);
  endtask

  task automatic lookup(input int tenant, input int table_id, input row_t row, input int gap = 0);
    send(tenant, table_id, row, OP_LOOKUP, '0, gap);
  endtask

  task automatic update(input int tenant, input int table_id, input row_t row, input row_data_t payload,
                        input int gap = 0);
    send(tenant, table_id, row, OP_UPDATE, payload, gap);
  endtask

  function automatic bit hosts_busy();
    for (int tenant = 0; tenant < NumTenants; tenant++) if (host_busy[tenant] || host_queue[tenant].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  int drain_reports;

  // Wait until every request was sent and answered
  task automatic wait_idle(input longint unsigned timeout, input string what = "traffic");
    longint unsigned start_cycle, last_report;
    start_cycle = cycle;
    last_report = cycle;
    while ((hosts_busy() || ref_model.outstanding_all() > 0) && cycle - start_cycle < timeout) begin
      @(posedge clk);
      if (cycle - last_report >= 20000) begin
        last_report = cycle;
        $display("%s: %s, cycle %0d, %0d responses outstanding", test_name, what, cycle,
                 ref_model.outstanding_all());
      end
    end
    if (hosts_busy() || ref_model.outstanding_all() > 0) begin
      fail($sformatf("%s: %s not drained in %0d cycles, %0d responses outstanding", test_name, what,
                     timeout, ref_model.outstanding_all()));
      drain_reports++;
      if (drain_reports <= 2) for (int tenant = 0; tenant < NumTenants; tenant++) begin
        foreach (ref_model.pending[tenant][index]) begin
          if (index < 4) begin
            $display("%s: waiting tenant %0d tag %0d opcode %0d table %0d row %0d accepted at %0d",
                     test_name, tenant, ref_model.pending[tenant][index].tag,
                     ref_model.pending[tenant][index].opcode, ref_model.pending[tenant][index].key.table_id,
                     ref_model.pending[tenant][index].key.row, ref_model.pending[tenant][index].accept_cycle);
          end
        end
      end
    end
  endtask

  // Let retirements and writes that follow the last response land
  task automatic settle();
    repeat (300) @(posedge clk);
  endtask

  task automatic drain(input string what, input longint unsigned timeout = 100000);
    wait_idle(timeout, what);
    settle();
  endtask

  // Write back everything and compare memory with the model
  task automatic flush_and_check(input maint_op_e op, input string what);
    u_apb.maintain(op, SCOPE_ALL, 0, 0, 200000);
    void'(ref_model.check_image(what));
  endtask

  task automatic finish();
    int unsigned errors;
    if (ref_model.outstanding_all() > 0) fail($sformatf("%s: %0d responses missing at the end", test_name,
                                                       ref_model.outstanding_all()));
    ref_model.report(test_name);
    errors = error_count + ref_model.errors;
    if (errors == 0) $display("%s: PASS", test_name);
    else $display("%s: FAIL, %0d errors", test_name, errors);
    $finish;
  endtask

  // One table per tenant: table t owned by t, FP32 for even t and BF16 for odd t
  function automatic logic [AddrW-1:0] table_base(input int table_id);
    return 40'h10_0000_0000 + AddrW'(table_id) * 40'h0_1000_0000;
  endfunction

  task automatic default_tables(input longint unsigned rows = 4096);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      u_apb.set_table(tenant, 1'b1, format_e'(tenant % 2), tenant, table_base(tenant), rows);
    end
  endtask

  function automatic key_t key_of(input int table_id, input row_t row);
    key_t key;
    key.table_id = table_t'(table_id);
    key.row = row;
    return key;
  endfunction

  // Set of a row, taken as the low bits of the package's set hash. The specification leaves the
  // set function open, so directed set conflicts rest on this choice and every check holds without it.
  function automatic int set_of(input int table_id, input row_t row);
    return int'(h3_set(key_of(table_id, row))) % NumSets;
  endfunction

  // First row at or after start in the given set
  function automatic row_t row_in_set(input int table_id, input int set, input row_t start);
    for (row_t row = start; row < start + 100000; row++) if (set_of(table_id, row) == set) return row;
    return start;
  endfunction

  // Random traffic over a few rows of each tenant's table
  task automatic random_traffic(input int requests, input int tenants, input int rows_per_table,
                                input int update_percent, input int max_gap);
    for (int index = 0; index < requests; index++) begin
      int tenant;
      row_t row;
      tenant = $urandom_range(0, tenants - 1);
      row = row_t'($urandom_range(0, rows_per_table - 1));
      if (Training && $urandom_range(1, 100) <= update_percent) begin
        update(tenant, tenant, row, random_payload(1'b0), $urandom_range(0, max_gap));
      end else begin
        lookup(tenant, tenant, row, $urandom_range(0, max_gap));
      end
    end
  endtask

  // Counters and way masks of every tenant
  task automatic read_counter(input int tenant, input counter_e counter, output int value);
    logic [31:0] word;
    u_apb.read_counter(tenant, counter, word);
    value = int'(word);
  endtask

  task automatic expect_delta(input string what, input int tenant, input counter_e counter,
                              input int start_value, input int expected);
    int now;
    read_counter(tenant, counter, now);
    if (now - start_value != expected) begin
      fail($sformatf("%s: %s: counter %s of tenant %0d moved by %0d, expected %0d", test_name, what,
                     counter.name(), tenant, now - start_value, expected));
    end
  endtask

  task automatic sum_counter(input counter_e counter, output longint unsigned total);
    total = 0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      logic [31:0] value;
      u_apb.read_counter(tenant, counter, value);
      total += value;
    end
  endtask

  task automatic clear_counters();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int counter = 0; counter <= int'(CTR_DECERR); counter++) begin
        u_apb.write(u_apb.counter_reg(tenant, counter_e'(counter)), '0);
      end
    end
  endtask

  task automatic set_way_masks(input logic [15:0] mask);
    for (int tenant = 0; tenant < NumTenants; tenant++) u_apb.set_way_mask(tenant, mask);
  endtask

  // Fixed memory latency for the bandwidth tests, with AR always ready, and AW and W as well for
  // tests that write back
  function automatic void fixed_memory(input int latency, input bit writes, input bit interleave);
    u_mem.read_latency_min = latency;
    u_mem.read_latency_max = latency;
    u_mem.ar_ready_percent = 100;
    u_mem.interleave = interleave;
    if (writes) begin
      u_mem.write_latency_min = latency;
      u_mem.write_latency_max = latency;
      u_mem.aw_ready_percent = 100;
      u_mem.w_ready_percent = 100;
    end
  endfunction

  // Fill every way of every set with a dirty row of one of the first tenants, with payloads taken
  // in turn from the pool where one is given
  task automatic fill_every_way(input int tenants, output int placed, input row_data_t pool[$] = {});
    int per_set[];
    int candidate;
    per_set = new[NumSets];
    placed = 0;
    candidate = 0;
    while (placed < NumSets * NumWays) begin
      int tenant, set;
      row_t row;
      tenant = candidate % tenants;
      row = row_t'(candidate / tenants);
      set = set_of(tenant, row);
      if (per_set[set] < NumWays) begin
        if (pool.size() > 0) update(tenant, tenant, row, pool[candidate % pool.size()]);
        else update(tenant, tenant, row, random_payload(1'b0));
        per_set[set]++;
        placed++;
      end
      candidate++;
    end
    $display("%s: filling %0d ways with dirty rows", test_name, placed);
    wait_idle(200000, "dirty fill");
  endtask

  // Default hosts: always ready, credits granted freely
  task automatic hosts_default();
    for (int tenant = 0; tenant < MaxTenants; tenant++) host_cfg[tenant] = '{100, 100, 100, 200, 1'b0, 1'b0};
    u_port.ready_percent = 100;
  endtask

  task automatic hosts_random();
    for (int tenant = 0; tenant < MaxTenants; tenant++) begin
      host_cfg[tenant] = '{$urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(5, 60),
                           $urandom_range(1, 8), 1'b0, 1'b0};
    end
    u_port.ready_percent = $urandom_range(40, 100);
  endtask

endmodule

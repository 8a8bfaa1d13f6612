// Pooling engine and cache system harness

`include "bzt_tb_ports.svh"

`ifdef BZT_POOL_SYS_INFER
`define BZT_POOL_SYS_TRAINING 1'b0
`else
`define BZT_POOL_SYS_TRAINING 1'b1
`endif

`ifdef BZT_POOL_SYS_SMALL_RING
`define BZT_POOL_SYS_SLOTS LayoutSlots
`else
`define BZT_POOL_SYS_SLOTS MaxSlots
`endif

module tb_pool_sys
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
  import bzt_pool_ref_pkg::*;
#(
    parameter int unsigned NumSlots = `BZT_POOL_SYS_SLOTS
);

  localparam bit Training = `BZT_POOL_SYS_TRAINING;

  // Cache at the layout size, the smallest its parameters allow, unless the full size is asked for
`ifdef BZT_POOL_SYS_FULL
  localparam bit FullCache = 1'b1;
`else
  localparam bit FullCache = 1'b0;
`endif
  localparam int NumTenants = FullCache ? MaxTenants : LayoutTenants;
  localparam int NumSets = FullCache ? MaxSets : LayoutSets;
  localparam int NumMshrs = FullCache ? MaxMshrs : LayoutMshrs;
  localparam int NumRespRows = FullCache ? MaxRespRows : LayoutRespRows;
  localparam int NumTrackers = FullCache ? MaxTrackers : LayoutTrackers;

  logic                            clk;
  logic                            rst_n;

  `BZT_POOL_SIGNALS_STREAMS

  // Row port between the engine and the cache
  `BZT_SIGNALS_HOST_OF()

  // Memory port of the cache
  `BZT_SIGNALS_AXI

  // Cache registers
  `BZT_SIGNALS_APB_OF()

  // Engine registers
  `BZT_SIGNALS_APB_OF(pool_)

  // ---------------------------------------------------------------------------
  // Engine and cache
  // ---------------------------------------------------------------------------

`ifdef BZT_POOL_SYS_INFER
  bzt_pool_infer_top #(
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(DefaultReqCredits)
  ) u_pool (
      `BZT_POOL_PORTS_INFER_TOP(pool_),
      .req_ready_i(1'b1)
  );

  bzt_infer_top #(
      .NumTenants (NumTenants),
      .NumSets    (NumSets),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .NumTrackers(NumTrackers)
  ) u_cache (
      `BZT_PORTS_INFER_TOP
  );

  assign grad_tready = 1'b0;
  assign req_opcode = 1'b0;
  assign pay_tvalid = 1'b0;
  assign pay_tdata = '0;
  assign pay_tid = '0;
  assign pay_tlast = 1'b0;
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
  bzt_pool_train_top #(
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(DefaultReqCredits),
      .PayCredits(DefaultPayCredits)
  ) u_pool (
      `BZT_POOL_PORTS_TRAIN_TOP(pool_),
      .req_ready_i(1'b1)
  );

  bzt_train_top #(
      .NumTenants (NumTenants),
      .NumSets    (NumSets),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .NumTrackers(NumTrackers)
  ) u_cache (
      `BZT_PORTS_TRAIN_TOP
  );
`endif

  bzt_axi_mem #(
      .HasWrite (Training),
      .MaxReads (64),
      .MaxWrites(64)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      `BZT_PORTS_AXI_READ,
      `BZT_PORTS_AXI_WRITE
  );

  bzt_apb u_apb_cache (
      .clk_i (clk),
      .rst_ni(rst_n),
      `BZT_PORTS_APB
  );

  bzt_apb u_apb_pool (
      .clk_i (clk),
      .rst_ni(rst_n),
      `BZT_PORTS_APB_OF(pool_)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  string           test_name = "tb_pool_sys";
  longint unsigned watchdog_cycles = 1_000_000;
  bit              running;
  int              bags_total;
  int              bags_out;
  int              entries_left;

  initial begin
    clk = 1'b0;
    wait (running);
    forever #1 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      fail($sformatf(
           "%s: watchdog at %0d cycles, %0d of %0d bags out, %0d entries unsent",
           test_name,
           watchdog_cycles,
           bags_out,
           bags_total,
           entries_left
           ));
      $display("%s: FAIL, %0d errors", test_name, error_count);
      $finish;
    end
  end

  initial rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Stream sources and sink
  // ---------------------------------------------------------------------------

  typedef struct {
    pool_entry_t entry;
    bit          last;
  } idx_item_t;

  idx_item_t idx_items                [$];
  pool_row_t grad_items               [$];
  int        idx_valid_percent = 100;
  int        grad_valid_percent = 100;
  int        out_ready_percent = 100;
  int        out_phase_cycles;
  int        out_phase_left;
  int        grad_beat;

  localparam int ReadyPhases[5] = '{5, 30, 60, 90, 100};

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
    end else begin
      // Index entries
      if (idx_tvalid && idx_tready) void'(idx_items.pop_front());
      if (!idx_tvalid || idx_tready) begin
        if (idx_items.size() > 0 && chance(idx_valid_percent)) begin
          idx_tvalid <= 1'b1;
          idx_tdata  <= idx_items[0].entry;
          idx_tlast  <= idx_items[0].last;
        end else begin
          idx_tvalid <= 1'b0;
        end
      end

      // Gradient rows, beat by beat
      if (grad_tvalid && grad_tready) begin
        grad_beat++;
        if (grad_beat == BeatsPerRow) begin
          grad_beat = 0;
          void'(grad_items.pop_front());
        end
      end
      if (!grad_tvalid || grad_tready) begin
        if (Training && grad_items.size() > 0 && chance(grad_valid_percent)) begin
          grad_tvalid <= 1'b1;
          grad_tdata  <= grad_items[0][grad_beat*DataW+:DataW];
          grad_tlast  <= grad_beat == BeatsPerRow - 1;
        end else begin
          grad_tvalid <= 1'b0;
        end
      end

      // Output backpressure in phases of random strength
      if (out_phase_cycles > 0) begin
        if (out_phase_left == 0) begin
          out_phase_left = $urandom_range(out_phase_cycles / 2, out_phase_cycles);
          out_ready_percent = ReadyPhases[$urandom_range(0, $size(ReadyPhases)-1)];
        end
        out_phase_left--;
      end
      out_tready <= chance(out_ready_percent);
      entries_left = idx_items.size();
    end
  end

  // ---------------------------------------------------------------------------
  // Expected bags and output check
  // ---------------------------------------------------------------------------

  typedef struct {
    direction_e direction;
    bag_id_t    bag_id;
    pool_row_t  out;
    int         entries;
  } bag_t;

  bag_t expected_bags      [$];
  int   out_beat;
  int   out_mismatches;
  int   progress_step = 40;

  // Requests the engine must send, one per entry that names a row, in entry order
  typedef struct {
    table_t table_id;
    row_t   row;
    logic   update;
  } request_t;

  request_t expected_requests[       $];
  bit       tag_waiting      [MaxSlots];
  bit       tag_update       [MaxSlots];
  int       port_errors;

  function automatic void port_error(input string message);
    port_errors++;
    if (port_errors <= 5) fail($sformatf("%s: row port: %s", test_name, message));
  endfunction

  // The cache takes a request in every cycle in which it is presented, because req_ready_i is tied
  // high. Each one must be the next entry's, with a tag that has no response to come.
  function automatic void check_request();
    request_t expected;
    logic     update;
    update = Training && req_opcode;
    if (expected_requests.size() == 0) begin
      port_error($sformatf("request to table %0d row %h with no entry left", req_table, req_row));
      return;
    end
    expected = expected_requests.pop_front();
    if (req_table != expected.table_id || req_row != expected.row || update != expected.update ||
        req_tenant != tenant_t'(tenant)) begin
      port_error($sformatf(
                 "request %0d: tenant %0d table %0d row %h update %b, expected tenant %0d table %0d row %h update %b",
                 lookups_sent + updates_sent,
                 req_tenant,
                 req_table,
                 req_row,
                 update,
                 tenant,
                 expected.table_id,
                 expected.row,
                 expected.update
                 ));
    end
    if (int'(req_tag) >= NumSlots) port_error($sformatf("tag %0d outside the ring", req_tag));
    else if (tag_waiting[req_tag])
      port_error($sformatf("tag %0d sent again before its response", req_tag));
    tag_waiting[req_tag] = 1'b1;
    tag_update[req_tag]  = update;
  endfunction

  // Every response of the engine's tenant answers a waiting tag with the opcode of its request
  function automatic void check_response();
    if (rsp_tid != tenant_t'(tenant)) begin
      port_error($sformatf("response beat of tenant %0d", rsp_tid));
      return;
    end
    if (!tag_waiting[rsp_tuser.tag] || rsp_tuser.opcode != opcode_e'(tag_update[rsp_tuser.tag])) begin
      port_error(
          $sformatf(
          "response to tag %0d opcode %0d, which waits for none", rsp_tuser.tag, rsp_tuser.opcode));
    end
    if (rsp_tlast) tag_waiting[rsp_tuser.tag] = 1'b0;
  endfunction

  // Row port activity
  longint unsigned lookups_sent;
  longint unsigned updates_sent;
  longint unsigned payload_beats;
  longint unsigned response_beats;
  longint unsigned bad_status;
  longint unsigned out_stall_cycles;
  int              irq_reports;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid) check_request();
      if (rsp_tvalid && rsp_tready) check_response();
      if (pay_tvalid && pay_tid != tenant_t'(tenant))
        port_error($sformatf("payload of tenant %0d", pay_tid));
      if (req_valid && !$isunknown(req_opcode)) begin
        if (req_opcode && Training) updates_sent++;
        else lookups_sent++;
      end
      if (pay_tvalid && pay_tready) payload_beats++;
      if (out_tvalid && !out_tready) out_stall_cycles++;

      // The cache answers every request of the trace with OKAY
      if (rsp_tvalid && rsp_tready) begin
        response_beats++;
        if (rsp_tlast && rsp_tuser.status != ST_OKAY) begin
          bad_status++;
          if (bad_status <= 5) begin
            fail($sformatf(
                 "%s: cache response tag %0d opcode %0d tenant %0d has status %0d",
                 test_name,
                 rsp_tuser.tag,
                 rsp_tuser.opcode,
                 rsp_tid,
                 rsp_tuser.status
                 ));
          end
        end
      end

      if ({req_valid, out_tvalid, idx_tready, rsp_tready, rsp_credit} !== '0 && $isunknown(
              {req_valid, out_tvalid, idx_tready, rsp_tready, rsp_credit}
          )) begin
        fail("harness: a valid, ready or credit of the engine is unknown");
      end
      if (req_valid && $isunknown({req_tenant, req_table, req_row, req_tag}))
        fail("harness: request with unknown bits");

      // Both blocks have their error interrupt enabled, and the trace causes no error
      if ((irq !== 1'b0 || pool_irq !== 1'b0) && irq_reports < 2) begin
        irq_reports++;
        fail($sformatf("%s: error interrupt raised (cache %b, engine %b)", test_name, irq, pool_irq
             ));
      end

      if (out_tvalid && out_tready) check_out_beat();
    end
  end

  function automatic void check_out_beat();
    bag_t bag;
    int   beats;
    if (expected_bags.size() == 0) begin
      fail($sformatf("%s: output beat with no bag expected (bag id %h)", test_name, out_tuser.bag_id
           ));
      return;
    end
    bag   = expected_bags[0];
    beats = bag.direction == DIR_FORWARD ? BeatsPerRow : 1;
    if ($isunknown(
            {out_tdata, out_tuser, out_tlast}
        ) || out_tuser.bag_id != bag.bag_id || out_tuser.direction != bag.direction ||
            out_tuser.status != ST_OKAY || out_tlast != (out_beat == beats - 1) ||
            out_tdata != (bag.direction == DIR_FORWARD ? bag.out[out_beat*DataW+:DataW] : '0)) begin
      out_mismatches++;
      if (out_mismatches <= 4) begin
        fail($sformatf(
             {
               "%s: bag %0d (id %h, %s, %0d entries) beat %0d: seen bag id %h direction %0d ",
               "status %0d last %b"
             },
             test_name,
             bags_out,
             bag.bag_id,
             bag.direction.name(),
             bag.entries,
             out_beat,
             out_tuser.bag_id,
             out_tuser.direction,
             out_tuser.status,
             out_tlast
             ));
        if (out_tdata != (bag.direction == DIR_FORWARD ? bag.out[out_beat*DataW+:DataW] : '0)) begin
          $display("%s:   expected %h", test_name,
                   bag.direction == DIR_FORWARD ? bag.out[out_beat*DataW+:DataW] : '0);
          $display("%s:   seen     %h", test_name, out_tdata);
        end
      end
    end
    out_beat++;
    if (out_tlast || out_beat == beats) begin
      out_beat = 0;
      void'(expected_bags.pop_front());
      bags_out++;
      if (bags_out % progress_step == 0 || bags_out == bags_total) begin
        $display("%s: %0d of %0d bags out, cycle %0d, %0d lookups and %0d updates sent", test_name,
                 bags_out, bags_total, cycle, lookups_sent, updates_sent);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------

  typedef struct {
    int               table_id;
    format_e          format;
    logic [AddrW-1:0] base;
    int               rows;
  } table_cfg_t;

  int                tenant;
  table_cfg_t        tables        [$];
  logic       [63:0] format_bits;
  pool_row_t         image_rows    [longint unsigned];
  int                entries_total;
  int                grads_total;
  bit                image_seen;

  function automatic longint unsigned row_address(input int table_id, input row_t row);
    foreach (tables[index]) begin
      if (tables[index].table_id == table_id) return 64'(tables[index].base) + 64'(row) * 256;
    end
    fail($sformatf("%s: table %0d is not in the case file", test_name, table_id));
    return 0;
  endfunction

  // Read the trace into the stream queues and the expected bags and image
  task automatic load_case(input string path);
    int handle, count;
    string line, word;
    void'($value$plusargs("case=%s", path));
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("%s: cannot open %s", test_name, path));
      return;
    end
    format_bits = '0;
    forever begin
      line = case_line(handle);
      if (line == "") break;
      void'($sscanf(line, "%s", word));
      if (word == "tenant") begin
        count = $sscanf(line, "tenant %d", tenant);
        if (count != 1) break;
      end else if (word == "table") begin
        table_cfg_t cfg;
        int format;
        count = $sscanf(line, "table %d %d %h %d", cfg.table_id, format, cfg.base, cfg.rows);
        cfg.format = format_e'(format);
        format_bits[cfg.table_id] = format[0];
        tables.push_back(cfg);
        if (count != 4) break;
      end else if (word == "bag") begin
        bag_t bag;
        int direction, bag_id;
        count = $sscanf(line, "bag %d %h %d", direction, bag_id, bag.entries);
        if (count != 3) break;
        bag.direction = direction_e'(direction);
        bag.bag_id = bag_id_t'(bag_id);
        for (int index = 0; index < bag.entries; index++) begin
          idx_item_t item;
          int empty, table_id;
          logic [31:0] row, weight;
          line  = case_line(handle);
          count = $sscanf(line, "ent %d %d %h %h", empty, table_id, row, weight);
          if (count != 4) begin
            fail($sformatf("%s: %s: bad entry line: %s", test_name, path, line));
            break;
          end
          item.entry = '0;
          item.entry.bag_id = bag.bag_id;
          item.entry.direction = bag.direction;
          item.entry.empty = empty[0];
          item.entry.table_id = table_t'(table_id);
          item.entry.row = row_t'(row);
          item.entry.weight = weight;
          item.last = index == bag.entries - 1;
          idx_items.push_back(item);
          if (!empty[0]) begin
            expected_requests.push_back('{table_t'(table_id), row_t'(row),
                                        bag.direction == DIR_BACKWARD});
          end
          entries_total++;
        end
        line = case_line(handle);
        if (bag.direction == DIR_BACKWARD) begin
          pool_row_t grad;
          count = $sscanf(line, "grad %h", grad);
          grad_items.push_back(grad);
          grads_total++;
          bag.out = '0;
        end else begin
          count = $sscanf(line, "out %h", bag.out);
        end
        if (count != 1) break;
        expected_bags.push_back(bag);
      end else if (word == "image") begin
        int rows;
        count = $sscanf(line, "image %d", rows);
        image_seen = count == 1;
        for (int index = 0; index < rows && count == 1; index++) begin
          int table_id;
          logic [31:0] row;
          pool_row_t data;
          line = case_line(handle);
          count = int'($sscanf(line, "row %d %h %h", table_id, row, data) == 3);
          image_rows[row_address(table_id, row_t'(row))] = data;
        end
        if (count != 1) break;
      end else begin
        count = 0;
        break;
      end
    end
    $fclose(handle);
    if (line != "") fail($sformatf("%s: %s: line not understood: %s", test_name, path, line));
    if (!image_seen || expected_bags.size() == 0)
      fail($sformatf("%s: %s: no bags or no image section", test_name, path));
    bags_total = expected_bags.size();
    $display(
        "%s: %s: tenant %0d, %0d tables, %0d bags, %0d entries, %0d gradient rows, %0d rows updated",
        test_name, path, tenant, tables.size(), bags_total, entries_total, grads_total,
        image_rows.num());
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  // Tests wait here unless +test= names them
  task automatic start(input string name, input longint unsigned cycles);
    string chosen;
    if ($value$plusargs("test=%s", chosen) && chosen != name) wait (1'b0);
    running = 1'b1;
    test_name = name;
    watchdog_cycles = cycles;
    ref_model = new(NumTenants);
    idx_valid_percent = $urandom_range(50, 100);
    grad_valid_percent = $urandom_range(30, 100);
    out_ready_percent = $urandom_range(25, 90);
    out_phase_cycles = 2000;

    // Stream rates from plusargs, where given, for directed runs
    void'($value$plusargs("idx_valid=%d", idx_valid_percent));
    void'($value$plusargs("grad_valid=%d", grad_valid_percent));
    void'($value$plusargs("out_ready=%d", out_ready_percent));
    void'($value$plusargs("out_phase=%d", out_phase_cycles));
    $display(
        "%s: %s tops, engine %0d slots, cache %0d tenants %0d sets %0d MSHRs, watchdog %0d cycles",
        name, Training ? "training" : "inference", NumSlots, NumTenants, NumSets, NumMshrs, cycles);
    if (out_phase_cycles > 0) begin
      $display(
          "%s: index valid %0d%%, gradient valid %0d%%, output ready in phases of up to %0d cycles",
          name, idx_valid_percent, grad_valid_percent, out_phase_cycles);
    end else begin
      $display("%s: index valid %0d%%, gradient valid %0d%%, output ready %0d%%", name,
               idx_valid_percent, grad_valid_percent, out_ready_percent);
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tables of the trace in the cache, owned by the engine's tenant, and the engine set up to match
  task automatic configure();
    u_apb_cache.read_expect(RegId, BlockIdValue, '1);
    u_apb_pool.read_expect(PoolRegId, PoolIdValue, '1);
    foreach (tables[index]) begin
      u_apb_cache.set_table(tables[index].table_id, 1'b1, tables[index].format, tenant,
                            tables[index].base, longint'(tables[index].rows));
    end
    u_apb_pool.write(PoolRegTenant, 32'(tenant));
    u_apb_pool.write(PoolRegFormatLo, format_bits[31:0]);
    u_apb_pool.write(PoolRegFormatHi, format_bits[63:32]);
    u_apb_pool.read_expect(PoolRegTenant, 32'(tenant), 32'h7);
    u_apb_pool.write(PoolRegIrqEnable, 32'h1);
    u_apb_cache.write(RegIrqEnable, 32'h1);
    u_apb_pool.write(PoolRegCtrl, 32'h1);
    $display("%s: %0d tables owned by tenant %0d, formats %h, engine enabled at cycle %0d",
             test_name, tables.size(), tenant, format_bits, cycle);
  endtask

  // Wait until every bag has left the output
  task automatic wait_bags(input longint unsigned timeout);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (expected_bags.size() > 0 && cycle - start_cycle < timeout) @(posedge clk);
    if (expected_bags.size() > 0) begin
      fail($sformatf(
           "%s: %0d of %0d bags out after %0d cycles, %0d entries and %0d gradient rows unsent",
           test_name,
           bags_out,
           bags_total,
           timeout,
           idx_items.size(),
           grad_items.size()
           ));
    end
    repeat (50) @(posedge clk);
  endtask

  // Run a maintenance command on the cache and wait for its done bit
  task automatic maintain(input maint_op_e op, input maint_scope_e scope, input int table_id);
    longint unsigned start_cycle;
    start_cycle = cycle;
    u_apb_cache.maintain(op, scope, table_id, tenant, 400000);
    $display("%s: %s of scope %s (table %0d) took %0d cycles", test_name, op.name(), scope.name(),
             table_id, cycle - start_cycle);
  endtask

  // Every updated row against the generator, and every other written line against the default
  task automatic check_image();
    int mismatches, written;
    pool_row_t seen[longint unsigned];
    foreach (image_rows[addr]) seen[addr] = u_mem.peek_row(AddrW'(addr));
    check_row_image(test_name, image_rows, seen, mismatches, written);
    $display("%s: memory image: %0d rows expected updated, %0d lines written, %0d mismatches",
             test_name, image_rows.num(), written, mismatches);
  endtask

  // Counters of both blocks after the trace
  task automatic check_counters();
    logic [31:0] value, hits, misses, admits, rejects, wb_bytes;
    int forward_bags, backward_bags;
    longint unsigned rows, updates;
    u_apb_pool.read(PoolRegStatus, value);
    if (value !== {1'b0, 3'h0, Training ? 4'(DefaultPayCredits) : 4'h0, 8'(DefaultReqCredits), 15'h0, 1'b1})
      fail($sformatf(
           "%s: engine STATUS %h after the trace, expected idle with every credit", test_name, value
           ));
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_FWD_BAGS, value);
    forward_bags = value;
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_BWD_BAGS, value);
    backward_bags = value;
    if (forward_bags + backward_bags != bags_total || (!Training && backward_bags != 0)) begin
      fail($sformatf(
           "%s: engine counted %0d forward and %0d backward bags of %0d",
           test_name,
           forward_bags,
           backward_bags,
           bags_total
           ));
    end
    if (Training && backward_bags != grads_total)
      fail($sformatf(
           "%s: engine counted %0d backward bags, the trace has %0d",
           test_name,
           backward_bags,
           grads_total
           ));
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_ROWS, value);
    rows = 64'(value);
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_UPDATES, value);
    updates = 64'(value);
    if (rows != lookups_sent || updates != updates_sent)
      fail($sformatf(
           "%s: engine counted %0d lookups and %0d updates, the row port carried %0d and %0d",
           test_name,
           rows,
           updates,
           lookups_sent,
           updates_sent
           ));
    if (rows + updates > 64'(entries_total))
      fail($sformatf("%s: %0d requests for %0d entries", test_name, rows + updates, entries_total));
    if (expected_requests.size() != 0)
      fail($sformatf("%s: %0d entries sent no request", test_name, expected_requests.size()));
    foreach (tag_waiting[tag]) begin
      if (tag_waiting[tag]) fail($sformatf("%s: tag %0d has no response", test_name, tag));
    end
    if (payload_beats != BeatsPerRow * updates_sent)
      fail($sformatf("%s: %0d payload beats for %0d updates", test_name, payload_beats, updates_sent
           ));
    u_apb_pool.read_expect(PoolRegCounterBase + 4 * PCTR_ERR_BAGS, '0, '1);
    u_apb_pool.read_expect(PoolRegErrCount, '0, '1);
    u_apb_pool.read_expect(PoolRegErrStatus, '0, '1);
    u_apb_cache.read_expect(RegErrCount, '0, '1);
    u_apb_cache.read_counter(tenant, CTR_DECERR, value);
    if (value != 0) fail($sformatf("%s: cache counted %0d DECERR", test_name, value));
    u_apb_cache.read_counter(tenant, CTR_HIT, hits);
    u_apb_cache.read_counter(tenant, CTR_MISS, misses);
    u_apb_cache.read_counter(tenant, CTR_ADMIT, admits);
    u_apb_cache.read_counter(tenant, CTR_REJECT, rejects);
    u_apb_cache.read_counter(tenant, CTR_WB_ROW, wb_bytes);
    $display(
        "%s: engine: %0d forward and %0d backward bags, %0d lookups, %0d updates, %0d payload beats",
        test_name, forward_bags, backward_bags, rows, updates, payload_beats);
    $display("%s: cache: %0d hits, %0d misses, %0d admitted, %0d rejected, %0d write-back bytes",
             test_name, hits, misses, admits, rejects, wb_bytes);
    $display(
        "%s: memory: %0d read bursts, %0d write bursts; output held %0d cycles by backpressure",
        test_name, u_mem.read_bursts, u_mem.write_bursts, out_stall_cycles);
    if (misses == 0) fail($sformatf("%s: the trace caused no miss", test_name));
    if (Training && wb_bytes == 0) fail($sformatf("%s: the trace caused no write-back", test_name));
  endtask

  task automatic finish();
    if (error_count == 0) $display("%s: PASS", test_name);
    else $display("%s: FAIL, %0d errors", test_name, error_count);
    $finish;
  endtask

endmodule

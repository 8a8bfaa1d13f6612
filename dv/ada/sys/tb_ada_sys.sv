// Pooling engine, Adagrad engine and cache in a chain

`include "bzt_tb_ports.svh"

module tb_ada_sys;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
  import bzt_pool_ref_pkg::*;

  // Cache and state store at the layout size unless the full size is asked for
`ifdef BZT_ADA_SYS_FULL
  localparam bit FullSize = 1'b1;
`else
  localparam bit FullSize = 1'b0;
`endif
  localparam int NumTenants = FullSize ? MaxTenants : LayoutTenants;
  localparam int NumSets = FullSize ? MaxSets : LayoutSets;
  localparam int NumMshrs = FullSize ? MaxMshrs : LayoutMshrs;
  localparam int NumRespRows = FullSize ? MaxRespRows : LayoutRespRows;
  localparam int NumTrackers = FullSize ? MaxTrackers : LayoutTrackers;
  localparam int NumStateRows = FullSize ? MaxStateRows : LayoutStateRows;
  localparam logic [31:0] AdaConfigValue = FullSize ? 32'h1208_1080 : 32'h0A08_1040;
  localparam logic [31:0] AdaStatusIdleValue = 32'h0008_1001;
  localparam longint unsigned WatchdogCycles = 1_000_000;

  logic clk;
  logic rst_n;

  `BZT_POOL_SIGNALS_STREAMS

  // Host link, from the pooling engine's row port to the Adagrad engine's host ports
  `BZT_SIGNALS_HOST_OF()
  logic req_ready;

  // Row link, from the Adagrad engine's row ports to the cache's host ports
  `BZT_SIGNALS_HOST_OF(row_)
  logic row_req_ready;

  // Memory port of the cache
  `BZT_SIGNALS_AXI

  // Registers of the three blocks
  `BZT_SIGNALS_APB_OF()
  `BZT_SIGNALS_APB_OF(pool_)
  `BZT_SIGNALS_APB_OF(ada_)

  // ---------------------------------------------------------------------------
  // Pooling engine, Adagrad engine, cache and memory
  // ---------------------------------------------------------------------------

  bzt_pool_train_top #(
      .NumSlots  (MaxSlots),
      .NumTenants(NumTenants),
      .ReqCredits(DefaultReqCredits),
      .PayCredits(DefaultPayCredits)
  ) u_pool (
      `BZT_POOL_PORTS_TRAIN_TOP(pool_),
      .req_ready_i(req_ready)
  );

  // Take every row request, as the cache has no request ready
  assign row_req_ready = 1'b1;

  bzt_ada_top #(
      .NumTenants(NumTenants),
      .ReqCredits(AdaDefaultReqCredits),
      .PayCredits(AdaDefaultPayCredits),
      .StateRows (NumStateRows)
  ) u_ada (
      `BZT_ADA_PORTS_TOP(, row_, ada_)
  );

  bzt_train_top #(
      .NumTenants (NumTenants),
      .NumSets    (NumSets),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .NumTrackers(NumTrackers)
  ) u_cache (
      `BZT_PORTS_TRAIN_TOP_OF(row_)
  );

  bzt_axi_mem #(
      .HasWrite (1'b1),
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

  bzt_apb u_apb_ada (
      .clk_i (clk),
      .rst_ni(rst_n),
      `BZT_PORTS_APB_OF(ada_)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  localparam string Name = "tb_ada_sys";

  bit running;
  int bags_total;
  int bags_out;
  int entries_left;

  initial begin
    clk = 1'b0;
    wait (running);
    forever #1 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail($sformatf(
           "%s: watchdog at %0d cycles, %0d of %0d bags out, %0d entries unsent",
           Name,
           WatchdogCycles,
           bags_out,
           bags_total,
           entries_left
           ));
      $display("%s: FAIL, %0d errors", Name, error_count);
      $finish;
    end
  end

  // Reset starts with a falling edge before the clock runs, because the engines' reset checks
  // sample their outputs from the first clock edge on
  initial rst_n = 1'b1;

  // ---------------------------------------------------------------------------
  // Stream sources and sink
  // ---------------------------------------------------------------------------

  // Entries and gradient rows carry their run, and wait until the test releases it
  typedef struct {
    pool_entry_t entry;
    bit          last;
    int          run;
  } idx_item_t;

  typedef struct {
    pool_row_t grad;
    int        run;
  } grad_item_t;

  idx_item_t  idx_items               [$];
  grad_item_t grad_items              [$];
  int         released_run = -1;
  int         idx_valid_percent;
  int         grad_valid_percent;
  int         out_ready_percent;
  int         out_phase_cycles = 2000;
  int         out_phase_left;
  int         grad_beat;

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
        if (idx_items.size() > 0 && idx_items[0].run <= released_run && chance(
                idx_valid_percent
            )) begin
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
        if (grad_items.size() > 0 && grad_items[0].run <= released_run && chance(
                grad_valid_percent
            )) begin
          grad_tvalid <= 1'b1;
          grad_tdata  <= grad_items[0].grad[grad_beat*DataW+:DataW];
          grad_tlast  <= grad_beat == BeatsPerRow - 1;
        end else begin
          grad_tvalid <= 1'b0;
        end
      end

      // Output backpressure in phases of random strength
      if (out_phase_left == 0) begin
        out_phase_left = $urandom_range(out_phase_cycles / 2, out_phase_cycles);
        out_ready_percent = ReadyPhases[$urandom_range(0, $size(ReadyPhases)-1)];
      end
      out_phase_left--;
      out_tready <= chance(out_ready_percent);
      entries_left = idx_items.size();
    end
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------

  typedef struct {
    int               table_id;
    format_e          format;
    logic [AddrW-1:0] base;
    int               rows;
    bit               adagrad;
    int               state_base;
    int               state_rows;
  } table_cfg_t;

  // A register step of the Adagrad engine or a maintenance command of the cache, before a run
  // with the chain drained, or under traffic once a number of the run's bags are out
  typedef enum {
    ACT_LR,
    ACT_EPS,
    ACT_INIT,
    ACT_WRITE,
    ACT_FLUSH,
    ACT_INVALIDATE,
    ACT_PAUSE,
    ACT_FAIL
  } action_e;

  typedef struct {
    action_e     kind;
    int          run;
    bit          during;
    int          bags;
    int          target;
    logic [31:0] value;
    logic [1:0]  resp;
  } action_t;

  typedef struct {
    direction_e direction;
    bag_id_t    bag_id;
    pool_row_t  out;
    int         entries;
    status_e    status;
  } bag_t;

  // Requests in entry order, one per entry that names a row
  typedef struct packed {
    table_t table_id;
    row_t   row;
    logic   update;
  } request_t;

  int                     tenant;
  table_cfg_t             tables                 [$];
  int                     table_index            [int];
  logic            [63:0] format_bits;
  action_t                actions                [$];
  int                     run_bags               [$];
  int                     run_first_bag          [$];
  bag_t                   expected_bags          [$];
  request_t               host_expected          [$];
  request_t               row_expected           [$];
  pool_row_t              stepped_payloads       [$];
  pool_row_t              image_rows             [longint unsigned];
  logic            [31:0] state_words            [int];
  longint unsigned        expected_lookups;
  longint unsigned        expected_stepped;
  longint unsigned        expected_raw;
  longint unsigned        expected_error_lookups;
  longint unsigned        expected_error_stepped;
  longint unsigned        expected_error_raw;
  bit                     failing_rows           [longint unsigned];
  int                     expected_error_bags;
  int                     entries_total;
  int                     grads_total;

  function automatic longint unsigned row_address(input int table_id, input row_t row);
    if (!table_index.exists(table_id)) begin
      fail($sformatf("%s: table %0d is not in the case file", Name, table_id));
      return 0;
    end
    return 64'(tables[table_index[table_id]].base) + 64'(row) * 256;
  endfunction

  function automatic bit stepped(input int table_id, input row_t row);
    if (!table_index.exists(table_id)) return 1'b0;
    return tables[table_index[table_id]].adagrad && row < row_t'(tables[table_index[table_id]].state_rows);
  endfunction

  function automatic void bad_line(input string path, input string line);
    fail($sformatf("%s: %s: line not understood: %s", Name, path, line));
  endfunction

  // Read the runs into the stream queues, the actions, and the expected outputs, image and state
  task automatic load_case(input string path);
    int handle, count, run;
    string line, word;
    run = -1;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("%s: cannot open %s", Name, path));
      return;
    end
    format_bits = '0;
    forever begin
      line = case_line(handle);
      if (line == "") break;
      void'($sscanf(line, "%s", word));
      count = 0;
      if (word == "tenant") begin
        count = $sscanf(line, "tenant %d", tenant);
      end else if (word == "table") begin
        table_cfg_t cfg;
        int format, adagrad;
        count = $sscanf(
            line,
            "table %d %d %h %d %d %h %d",
            cfg.table_id,
            format,
            cfg.base,
            cfg.rows,
            adagrad,
            cfg.state_base,
            cfg.state_rows
        );
        cfg.format = format_e'(format);
        cfg.adagrad = adagrad[0];
        format_bits[cfg.table_id] = format[0];
        table_index[cfg.table_id] = tables.size();
        tables.push_back(cfg);
        count = int'(count == 7);
      end else if (word == "fail") begin
        action_t action;
        int resp;
        logic [31:0] row;
        action.run = run + 1;
        action.during = 1'b0;
        action.kind = ACT_FAIL;
        count = int'($sscanf(line, "fail %d %h %d", action.target, row, resp) == 3 &&
                     (resp == 2 || resp == 3));
        action.value = row;
        action.resp = resp[1:0];
        actions.push_back(action);
      end else if (word == "lr" || word == "eps" || word == "init" || word == "write") begin
        action_t action;
        action.run = run + 1;
        action.during = 1'b0;
        action.kind = word == "lr" ? ACT_LR : word == "eps" ? ACT_EPS : word == "init" ? ACT_INIT : ACT_WRITE;
        if (action.kind == ACT_LR || action.kind == ACT_EPS) begin
          count = int'($sscanf(line, "%s %h", word, action.value) == 2);
        end else if (action.kind == ACT_INIT) begin
          count = int'($sscanf(line, "init %d %h", action.target, action.value) == 2);
        end else begin
          count = int'($sscanf(line, "write %h %h", action.target, action.value) == 2);
        end
        actions.push_back(action);
      end else if (word == "run") begin
        int bags;
        count = $sscanf(line, "run %d", bags);
        run++;
        run_bags.push_back(bags);
        run_first_bag.push_back(expected_bags.size());
      end else if (word == "during") begin
        action_t action;
        string kind;
        int scope;
        action.run = run;
        action.during = 1'b1;
        count = int'($sscanf(line, "during %d %s", action.bags, kind) == 2);
        if (kind == "init") begin
          action.kind = ACT_INIT;
          if ($sscanf(line, "during %d init %d %h", action.bags, action.target, action.value) != 3)
            count = 0;
        end else if (kind == "pause") begin
          action.kind = ACT_PAUSE;
          if ($sscanf(line, "during %d pause %d", action.bags, action.target) != 2) count = 0;
        end else if (kind == "flush" || kind == "invalidate") begin
          action.kind = kind == "flush" ? ACT_FLUSH : ACT_INVALIDATE;
          if ($sscanf(line, "during %d %s %d %d", action.bags, kind, scope, action.target) != 4)
            count = 0;
          action.value = 32'(scope);
        end else begin
          count = 0;
        end
        actions.push_back(action);
      end else if (word == "bag") begin
        bag_t bag;
        int direction, bag_id, status;
        count = $sscanf(line, "bag %d %h %d %d", direction, bag_id, bag.entries, status);
        if (count != 4 || run < 0 || (status != 0 && status != 1)) break;
        count = 3;
        bag.direction = direction_e'(direction);
        bag.status = status == 1 ? ST_POISON : ST_OKAY;
        if (status != 0) expected_error_bags++;
        bag.bag_id = bag_id_t'(bag_id);
        for (int index = 0; index < bag.entries; index++) begin
          idx_item_t item;
          int empty, table_id;
          logic [31:0] row, weight;
          line = case_line(handle);
          if ($sscanf(line, "ent %d %d %h %h", empty, table_id, row, weight) != 4) begin
            count = 0;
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
          item.run = run;
          idx_items.push_back(item);
          entries_total++;
          if (!empty[0]) begin
            host_expected.push_back('{table_t'(table_id), row_t'(row), bag.direction == DIR_BACKWARD
                                    });
            row_expected.push_back('{table_t'(table_id), row_t'(row), bag.direction == DIR_BACKWARD
                                   });
            if (bag.direction == DIR_BACKWARD && stepped(table_id, row_t'(row))) begin
              pool_row_t payload;
              line = case_line(handle);
              if ($sscanf(line, "pay %h", payload) != 1) begin
                count = 0;
                break;
              end
              stepped_payloads.push_back(payload);
            end
          end
        end
        if (count != 3) break;
        line = case_line(handle);
        if (bag.direction == DIR_BACKWARD) begin
          grad_item_t grad;
          count = $sscanf(line, "grad %h", grad.grad);
          grad.run = run;
          grad_items.push_back(grad);
          grads_total++;
          bag.out = '0;
        end else begin
          count = $sscanf(line, "out %h", bag.out);
        end
        expected_bags.push_back(bag);
      end else if (word == "counts") begin
        count = $sscanf(line, "counts %d %d %d", expected_lookups, expected_stepped, expected_raw);
        count = int'(count == 3);
      end else if (word == "errors") begin
        count = $sscanf(
            line,
            "errors %d %d %d",
            expected_error_lookups,
            expected_error_stepped,
            expected_error_raw
        );
        count = int'(count == 3);
      end else if (word == "image") begin
        int rows;
        count = $sscanf(line, "image %d", rows);
        for (int index = 0; index < rows && count == 1; index++) begin
          int table_id;
          logic [31:0] row;
          pool_row_t data;
          line = case_line(handle);
          count = int'($sscanf(line, "row %d %h %h", table_id, row, data) == 3);
          image_rows[row_address(table_id, row_t'(row))] = data;
        end
      end else if (word == "state") begin
        int words;
        count = $sscanf(line, "state %d", words);
        for (int index = 0; index < words && count == 1; index++) begin
          int state_word;
          logic [31:0] value;
          line = case_line(handle);
          count = int'($sscanf(line, "word %h %h", state_word, value) == 2);
          state_words[state_word] = value;
        end
      end
      if (count != 1) break;
    end
    $fclose(handle);
    if (line != "") bad_line(path, line);
    bags_total = expected_bags.size();
    if (run_bags.size() == 0 || image_rows.num() == 0 || state_words.num() == 0 ||
        expected_stepped == 0)
      fail($sformatf("%s: %s: no runs, image, state or counts", Name, path));
    foreach (run_bags[index]) begin
      if (run_bags[index] != (index + 1 < run_bags.size() ? run_first_bag[index+1] : bags_total) -
          run_first_bag[index])
        fail($sformatf("%s: %s: run %0d does not hold %0d bags", Name, path, index, run_bags[index]
             ));
    end
    $display(
        "%s: %s: tenant %0d, %0d tables, %0d runs, %0d bags, %0d entries, %0d gradient rows, %0d stepped payloads, %0d rows updated, %0d state words",
        Name, path, tenant, tables.size(), run_bags.size(), bags_total, entries_total, grads_total,
        stepped_payloads.size(), image_rows.num(), state_words.num());
  endtask

  // ---------------------------------------------------------------------------
  // Host link: requests in entry order, responses to waiting tags
  // ---------------------------------------------------------------------------

  bit tag_waiting[MaxSlots];
  bit tag_update[MaxSlots];
  bit tag_poison[MaxSlots];
  bit row_tag_poison[int];
  int host_poison_responses;
  int row_poison_responses;

  // A request of a row whose reads the memory model fails is answered POISON
  function automatic bit failing_row(input int table_id, input row_t row);
    return failing_rows.exists(row_address(table_id, row));
  endfunction
  int link_errors;
  int out_mismatches;
  int out_beat;
  int irq_reports;

  function automatic void link_error(input string message);
    link_errors++;
    if (link_errors <= 8) fail($sformatf("%s: %s", Name, message));
  endfunction

  function automatic string request_text(input tenant_t req_tenant_value, input request_t request);
    return $sformatf(
        "tenant %0d table %0d row %h %s",
        req_tenant_value,
        request.table_id,
        request.row,
        request.update ? "update" : "lookup"
    );
  endfunction

  // Admissions, each a request credit pulse that belongs to the oldest request taken and not yet admitted
  typedef struct {
    longint unsigned cycle;
    bit              stepped;
  } admission_t;

  request_t   host_taken   [$];
  admission_t admissions   [$];
  bit         row_req_seen;

  function automatic void check_admission();
    bit credit, pay;
    request_t admitted;
    credit = req_credit[tenant];
    pay = pay_credit[tenant];
    if (((req_credit | pay_credit | row_rsp_credit) & ~(NumTenants'(1) << tenant)) != '0)
      link_error($sformatf(
                 "credit pulse at another tenant's bit (request %b, payload %b, row response %b)",
                 req_credit,
                 pay_credit,
                 row_rsp_credit
                 ));
    if (row_rsp_credit[tenant] != row_req_seen)
      link_error($sformatf(
                 "row response credit %b in the cycle after a row request handshake %b",
                 row_rsp_credit[tenant],
                 row_req_seen
                 ));
    row_req_seen = row_req_valid;
    if (!credit) begin
      if (pay) link_error("host link: payload credit without a request credit");
      return;
    end
    if (host_taken.size() == 0) begin
      link_error("host link: request credit with no request taken");
      return;
    end
    admitted = host_taken.pop_front();
    if (pay != admitted.update)
      link_error($sformatf(
                 "host link: admission of a %s with payload credit %b",
                 admitted.update ? "update" : "lookup",
                 pay
                 ));
    admissions.push_back('{cycle, admitted.update && stepped(int'(admitted.table_id), admitted.row)
                         });
  endfunction

  // No admission of the kind named in the cycles after first up to last, both counted in the monitor's numbering
  function automatic void check_no_admission(input longint unsigned first,
                                             input longint unsigned last, input bit stepped_only,
                                             input string what);
    int seen;
    foreach (admissions[index]) begin
      if (admissions[index].cycle > first && admissions[index].cycle <= last &&
          (admissions[index].stepped || !stepped_only)) begin
        seen++;
        if (seen <= 2)
          fail($sformatf(
               "%s: %s admitted in cycle %0d, during %s (cycles %0d to %0d)",
               Name,
               stepped_only ? "stepped update" : "request",
               admissions[index].cycle,
               what,
               first + 1,
               last
               ));
      end
    end
  endfunction

  function automatic void check_host_request();
    request_t seen, expected;
    seen = '{req_table, req_row, req_opcode};
    if (host_expected.size() == 0) begin
      link_error($sformatf(
                 "host link: request %s with no entry left", request_text(req_tenant, seen)));
      return;
    end
    expected = host_expected.pop_front();
    if (seen != expected || req_tenant != tenant_t'(tenant))
      link_error($sformatf(
                 "host link: request %s, expected %s",
                 request_text(
                     req_tenant, seen
                 ),
                 request_text(
                     tenant_t'(tenant), expected
                 )
                 ));
    host_taken.push_back(seen);
    if (tag_waiting[req_tag])
      link_error($sformatf("host link: tag %0d sent again before its response", req_tag));
    tag_waiting[req_tag] = 1'b1;
    tag_update[req_tag]  = req_opcode;
    tag_poison[req_tag]  = failing_row(int'(req_table), req_row);
  endfunction

  function automatic void check_host_response();
    if (rsp_tid != tenant_t'(tenant)) begin
      link_error($sformatf("host link: response beat of tenant %0d", rsp_tid));
      return;
    end
    if (!tag_waiting[rsp_tuser.tag] || rsp_tuser.opcode != opcode_e'(tag_update[rsp_tuser.tag]))
      link_error($sformatf(
                 "host link: response to tag %0d opcode %0d, which waits for none",
                 rsp_tuser.tag,
                 rsp_tuser.opcode
                 ));
    if (rsp_tlast && rsp_tuser.status != (tag_poison[rsp_tuser.tag] ? ST_POISON : ST_OKAY))
      link_error($sformatf(
                 "host link: response to tag %0d has status %0d, expected %0d",
                 rsp_tuser.tag,
                 rsp_tuser.status,
                 tag_poison[rsp_tuser.tag] ? ST_POISON : ST_OKAY
                 ));
    if (rsp_tlast && rsp_tuser.status == ST_POISON) host_poison_responses++;
    if (rsp_tlast) tag_waiting[rsp_tuser.tag] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Row link: the same order, stepped payloads from the generator, raw ones unchanged
  // ---------------------------------------------------------------------------

  pool_row_t       host_rows          [$];
  pool_row_t       host_partial;
  int              host_pay_beat;
  bit              row_update_stepped [$];
  pool_row_t       row_partial;
  int              row_pay_beat;
  longint unsigned row_lookups;
  longint unsigned row_stepped;
  longint unsigned row_raw;
  longint unsigned row_responses;
  longint unsigned payload_mismatches;

  function automatic void check_row_request();
    request_t seen, expected;
    seen = '{row_req_table, row_req_row, row_req_opcode};
    if (row_expected.size() == 0) begin
      link_error($sformatf(
                 "row link: request %s with no entry left", request_text(row_req_tenant, seen)));
      return;
    end
    expected = row_expected.pop_front();
    if (seen != expected || row_req_tenant != tenant_t'(tenant))
      link_error($sformatf(
                 "row link: request %0d %s, expected %s",
                 row_lookups + row_stepped + row_raw,
                 request_text(
                     row_req_tenant, seen
                 ),
                 request_text(
                     tenant_t'(tenant), expected
                 )
                 ));
    row_tag_poison[int'(row_req_tag)] = failing_row(int'(row_req_table), row_req_row);
    if (!row_req_opcode) begin
      row_lookups++;
    end else begin
      row_update_stepped.push_back(stepped(int'(row_req_table), row_req_row));
      if (row_update_stepped[$]) row_stepped++;
      else row_raw++;
    end
  endfunction

  function automatic void take_host_beat();
    if (pay_tid != tenant_t'(tenant))
      link_error($sformatf("host link: payload beat of tenant %0d", pay_tid));
    host_partial[host_pay_beat*DataW+:DataW] = pay_tdata;
    host_pay_beat++;
    if (host_pay_beat == BeatsPerRow) begin
      host_pay_beat = 0;
      host_rows.push_back(host_partial);
    end
  endfunction

  function automatic void take_row_beat();
    pool_row_t expected;
    bit is_stepped;
    if (row_pay_tid != tenant_t'(tenant) || row_pay_tlast != (row_pay_beat == BeatsPerRow - 1))
      link_error($sformatf(
                 "row link: payload beat %0d with tenant %0d and last %b",
                 row_pay_beat,
                 row_pay_tid,
                 row_pay_tlast
                 ));
    row_partial[row_pay_beat*DataW+:DataW] = row_pay_tdata;
    row_pay_beat++;
    if (row_pay_beat < BeatsPerRow) return;
    row_pay_beat = 0;
    if (row_update_stepped.size() == 0 || host_rows.size() == 0) begin
      link_error("row link: payload with no update sent or no host payload taken");
      return;
    end
    is_stepped = row_update_stepped.pop_front();
    expected   = host_rows.pop_front();
    if (is_stepped) begin
      if (stepped_payloads.size() == 0) begin
        link_error("row link: stepped payload beyond the generator's");
        return;
      end
      expected = stepped_payloads.pop_front();
    end
    if (row_partial != expected) begin
      payload_mismatches++;
      if (payload_mismatches <= 4) begin
        fail($sformatf(
             "%s: row link: %s payload of update %0d differs",
             Name,
             is_stepped ? "stepped" : "raw",
             row_stepped + row_raw - 64'(row_update_stepped.size())
             ));
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          if (row_partial[beat*DataW+:DataW] != expected[beat*DataW+:DataW]) begin
            $display("%s:   beat %0d expected %h", Name, beat, expected[beat*DataW+:DataW]);
            $display("%s:   beat %0d seen     %h", Name, beat, row_partial[beat*DataW+:DataW]);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pooled output
  // ---------------------------------------------------------------------------

  function automatic void check_out_beat();
    bag_t bag;
    int beats;
    logic [DataW-1:0] expected;
    if (expected_bags.size() == 0) begin
      fail($sformatf("%s: output beat with no bag expected (bag id %h)", Name, out_tuser.bag_id));
      return;
    end
    bag = expected_bags[0];
    beats = bag.direction == DIR_FORWARD ? BeatsPerRow : 1;
    expected = bag.direction == DIR_FORWARD ? bag.out[out_beat*DataW+:DataW] : '0;

    // The data of a forward bag that is not OKAY is the sum of what arrived and must not be used
    if (bag.direction == DIR_FORWARD && bag.status != ST_OKAY) expected = out_tdata;
    if ($isunknown(
            {out_tdata, out_tuser, out_tlast}
        ) || out_tuser.bag_id != bag.bag_id || out_tuser.direction != bag.direction ||
            out_tuser.status != bag.status || out_tlast != (out_beat == beats - 1) ||
            out_tdata != expected) begin
      out_mismatches++;
      if (out_mismatches <= 4) begin
        fail($sformatf(
             "%s: bag %0d (id %h, %s, %0d entries) beat %0d: seen bag id %h direction %0d status %0d last %b",
             Name,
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
        if (out_tdata != expected) begin
          $display("%s:   expected %h", Name, expected);
          $display("%s:   seen     %h", Name, out_tdata);
        end
      end
    end
    out_beat++;
    if (out_tlast || out_beat == beats) begin
      out_beat = 0;
      void'(expected_bags.pop_front());
      bags_out++;
      if (bags_out % 40 == 0 || bags_out == bags_total)
        $display(
            "%s: %0d of %0d bags out, cycle %0d, row link %0d lookups, %0d stepped and %0d raw updates",
            Name,
            bags_out,
            bags_total,
            cycle,
            row_lookups,
            row_stepped,
            row_raw
        );
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (req_valid && req_ready) check_host_request();
      check_admission();
      if (pay_tvalid && pay_tready) take_host_beat();
      if (rsp_tvalid && rsp_tready) check_host_response();
      if (row_req_valid) check_row_request();
      if (row_pay_tvalid && row_pay_tready) take_row_beat();
      if (row_rsp_tvalid && row_rsp_tready) begin
        if (row_rsp_tid != tenant_t'(tenant))
          link_error($sformatf("row link: response beat of tenant %0d", row_rsp_tid));
        if (row_rsp_tlast) begin
          status_e expected_status;
          expected_status = row_tag_poison.exists(int'(row_rsp_tuser.tag)) &&
              row_tag_poison[int'(row_rsp_tuser.tag)] ? ST_POISON : ST_OKAY;
          row_responses++;
          if (row_rsp_tuser.status == ST_POISON) row_poison_responses++;
          if (row_rsp_tuser.status != expected_status)
            link_error($sformatf(
                       "row link: cache response to tag %0d has status %0d, expected %0d",
                       row_rsp_tuser.tag,
                       row_rsp_tuser.status,
                       expected_status
                       ));
        end
      end
      if (out_tvalid && out_tready) check_out_beat();

      if ($isunknown(
              {
                req_valid,
                req_ready,
                pay_tvalid,
                pay_tready,
                rsp_tvalid,
                rsp_tready,
                req_credit,
                pay_credit,
                rsp_credit,
                row_req_valid,
                row_pay_tvalid,
                row_pay_tready,
                row_rsp_tvalid,
                row_rsp_tready,
                row_req_credit,
                row_pay_credit,
                row_rsp_credit,
                out_tvalid,
                idx_tready,
                grad_tready
              }
          ))
        fail($sformatf("%s: a valid, ready or credit on a link is unknown", Name));
      if (row_req_valid && $isunknown(
              {row_req_tenant, row_req_table, row_req_row, row_req_tag, row_req_opcode}
          ))
        fail($sformatf("%s: row request with unknown bits", Name));

      // Every block has its error interrupt enabled, and the trace makes no error before the
      // memory model fails its first row
      if ((irq !== 1'b0 || pool_irq !== 1'b0 || ada_irq !== 1'b0) && failing_rows.num() == 0 &&
          irq_reports < 2) begin
        irq_reports++;
        fail($sformatf(
             "%s: error interrupt raised (cache %b, pooling engine %b, Adagrad engine %b)",
             Name,
             irq,
             pool_irq,
             ada_irq
             ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic start();
    #1 rst_n = 1'b0;
    #1 running = 1'b1;
    ref_model = new(NumTenants);
    idx_valid_percent = $urandom_range(50, 100);
    grad_valid_percent = $urandom_range(30, 100);
    $display("%s: cache %0d tenants %0d sets %0d MSHRs, %0d state words, watchdog %0d cycles",
             Name, NumTenants, NumSets, NumMshrs, NumStateRows, WatchdogCycles);
    $display(
        "%s: index valid %0d%%, gradient valid %0d%%, output ready in phases of up to %0d cycles",
        Name, idx_valid_percent, grad_valid_percent, out_phase_cycles);
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tables in the cache and both engines, owned by the tenant of the trace
  task automatic configure();
    u_apb_cache.read_expect(RegId, BlockIdValue, '1);
    u_apb_pool.read_expect(PoolRegId, PoolIdValue, '1);
    u_apb_ada.read_expect(AdaRegId, AdaIdValue, '1);
    u_apb_ada.read_expect(AdaRegConfig, AdaConfigValue, '1);
    u_apb_ada.read_expect(AdaRegStatus, AdaStatusIdleValue, '1);
    foreach (tables[index]) begin
      u_apb_cache.set_table(tables[index].table_id, 1'b1, tables[index].format, tenant,
                            tables[index].base, longint'(tables[index].rows));
      ada_table_write(tables[index].table_id, AdaRegTableCtrl, 32'({
                      tables[index].format == FMT_BF16, tables[index].adagrad}));
      ada_table_write(tables[index].table_id, AdaRegTableStateBase, 32'(tables[index].state_base));
      ada_table_write(tables[index].table_id, AdaRegTableStateRows, 32'(tables[index].state_rows));
    end
    u_apb_pool.write(PoolRegTenant, 32'(tenant));
    u_apb_pool.write(PoolRegFormatLo, format_bits[31:0]);
    u_apb_pool.write(PoolRegFormatHi, format_bits[63:32]);
    u_apb_pool.read_expect(PoolRegTenant, 32'(tenant), 32'h7);
    u_apb_ada.write(AdaRegTenant, 32'(tenant));
    u_apb_ada.read_expect(AdaRegTenant, 32'(tenant), 32'h7);
    u_apb_pool.write(PoolRegIrqEnable, 32'h1);
    u_apb_cache.write(RegIrqEnable, 32'h1);
    u_apb_ada.write(AdaRegIrqEnable, 32'(1) << AdaIrqError);
    u_apb_ada.write(AdaRegCtrl, 32'h1);
    u_apb_pool.write(PoolRegCtrl, 32'h1);
    $display("%s: %0d tables owned by tenant %0d, formats %h, both engines enabled at cycle %0d",
             Name, tables.size(), tenant, format_bits, cycle);
  endtask

  task automatic ada_table_write(input int table_id, input logic [ApbAddrW-1:0] offset,
                                 input logic [31:0] value);
    logic [31:0] unused;
    logic error;
    u_apb_ada.transfer(1'b1, AdaRegTableBase + ApbAddrW'(table_id * AdaTableStride) + offset, value,
                       4'hF, unused, error);
    if (error)
      fail($sformatf("%s: table %0d register %h write of %h refused", Name, table_id, offset, value
           ));
  endtask

  // Start a state command and wait for its end. A busy reading whose wait cycle lies more than the
  // specification's bound after the command's access cycle fails. INIT and WRITE are fences, so no
  // stepped update may be admitted after the access cycle up to the wait cycle of the last busy reading.
  task automatic state_command(input int op, input int table_id, input int address, input int words,
                               output logic [31:0] status);
    logic [31:0] unused;
    logic error;
    longint unsigned issued, limit, elapsed, last_busy;
    if (op != 1) u_apb_ada.write(AdaRegStateAddr, 32'(address));
    u_apb_ada.transfer(1'b1, AdaRegStateCmd, (32'(table_id) << AdaStateCmdTableLsb) | 32'(op), 4'hF,
                       unused, error);
    issued = cycle;
    last_busy = issued;
    if (error) fail($sformatf("%s: STATE_CMD op %0d refused", Name, op));
    limit = op == 1 ? longint'(words) + 40 : op == 3 ? 41 : 8;
    forever begin
      u_apb_ada.read(AdaRegStateStatus, status);
      elapsed = cycle - 1 - issued;
      if (!status[AdaStateStatusBusy]) break;
      last_busy = cycle - 1;
      if (elapsed > limit) begin
        fail($sformatf(
             "%s: state command op %0d busy %0d cycles after its access cycle, the bound is %0d",
             Name,
             op,
             elapsed,
             limit
             ));
        break;
      end
    end
    if (op != 2)
      check_no_admission(issued, last_busy, 1'b1, $sformatf("the fence of state command op %0d", op
                         ));
  endtask

  // Clear CTRL.enable for a while under traffic. No request may be admitted after the access cycle
  // of the clear up to the wait cycle of the write that sets the bit again.
  task automatic pause(input int cycles);
    longint unsigned cleared;
    u_apb_ada.write(AdaRegCtrl, 32'h0);
    cleared = cycle;
    repeat (cycles) @(posedge clk);
    u_apb_ada.write(AdaRegCtrl, 32'h1);
    check_no_admission(cleared, cycle - 1, 1'b0, "a clear of CTRL.enable");
  endtask

  task automatic run_action(input action_t action);
    logic [31:0] status;
    longint unsigned requests, started;
    requests = row_lookups + row_stepped + row_raw;
    started  = cycle;
    case (action.kind)
      ACT_LR: u_apb_ada.write(AdaRegLr, action.value);
      ACT_EPS: u_apb_ada.write(AdaRegEps, action.value);
      ACT_INIT: begin
        u_apb_ada.write(AdaRegStateInit, action.value);
        state_command(1, action.target, 0, tables[table_index[action.target]].state_rows, status);
      end
      ACT_WRITE: begin
        u_apb_ada.write(AdaRegStateWdata, action.value);
        state_command(3, 0, action.target, 1, status);
      end
      ACT_PAUSE: pause(action.target);
      ACT_FAIL: begin
        longint unsigned address;
        address = row_address(action.target, row_t'(action.value));
        u_mem.add_error_range(AddrW'(address), AddrW'(address + 255), action.resp, 1'b0);
        failing_rows[address] = 1'b1;
      end
      ACT_FLUSH, ACT_INVALIDATE: begin
        u_apb_cache.maintain(action.kind == ACT_FLUSH ? MAINT_FLUSH : MAINT_INVALIDATE,
                             maint_scope_e'(action.value), action.target, tenant, 400000);
      end
      default: ;
    endcase
    requests = row_lookups + row_stepped + row_raw - requests;
    $display("%s: %s at cycle %0d, %s, took %0d cycles with %0d requests on the row link", Name,
             action_text(action), started,
             action.during ? "under traffic" : "with the chain drained", cycle - started, requests);

    // An action meant for traffic that saw none shows a harness fault, not a design fault
    if (action.during && requests == 0)
      fail($sformatf("%s: %s saw no traffic on the row link", Name, action_text(action)));
  endtask

  function automatic string action_text(input action_t action);
    maint_scope_e scope;
    scope = maint_scope_e'(action.value);
    case (action.kind)
      ACT_LR: return $sformatf("LR %h", action.value);
      ACT_EPS: return $sformatf("EPS %h", action.value);
      ACT_INIT: return $sformatf("INIT of table %0d to %h", action.target, action.value);
      ACT_WRITE: return $sformatf("WRITE of word %h to %h", action.target, action.value);
      ACT_PAUSE: return $sformatf("CTRL.enable cleared for %0d cycles", action.target);
      ACT_FAIL:
      return $sformatf(
          "memory reads of table %0d row %h failing with %s",
          action.target,
          action.value,
          action.resp == AXI_SLVERR ? "SLVERR" : "DECERR"
      );
      ACT_FLUSH:
      return $sformatf("cache flush of scope %s, table %0d", scope.name(), action.target);
      default:
      return $sformatf("cache invalidate of scope %s, table %0d", scope.name(), action.target);
    endcase
  endfunction

  // Wait until the Adagrad engine reads idle, with every credit home
  task automatic wait_idle(input string when);
    logic [31:0] status;
    longint unsigned started;
    started = cycle;
    do
      u_apb_ada.read(AdaRegStatus, status);
    while (status != AdaStatusIdleValue && cycle - started < 20000);
    if (status != AdaStatusIdleValue)
      fail($sformatf(
           "%s: Adagrad engine STATUS %h %s, expected %h", Name, status, when, AdaStatusIdleValue));
  endtask

  // Send one run, with its actions under traffic, and wait until its bags are out
  task automatic send_run(input int run);
    int last_bag;
    longint unsigned started;
    foreach (actions[index])
      if (actions[index].run == run && !actions[index].during) run_action(actions[index]);
    started  = cycle;
    last_bag = run_first_bag[run] + run_bags[run];
    $display("%s: run %0d: bags %0d to %0d at cycle %0d", Name, run, run_first_bag[run],
             last_bag - 1, cycle);
    released_run = run;
    fork
      foreach (actions[index]) begin
        if (actions[index].run == run && actions[index].during) begin
          wait (bags_out >= run_first_bag[run] + actions[index].bags);
          if (bags_out >= last_bag)
            fail($sformatf(
                 "%s: run %0d ended before its action at %0d bags", Name, run, actions[index].bags
                 ));
          run_action(actions[index]);
        end
      end
      while (bags_out < last_bag && cycle - started < 400_000) @(posedge clk);
    join
    if (bags_out < last_bag)
      fail($sformatf(
           "%s: run %0d: %0d of %0d bags out after %0d cycles",
           Name,
           run,
           bags_out,
           last_bag,
           cycle - started
           ));
    repeat (50) @(posedge clk);
    wait_idle($sformatf("after run %0d", run));
    $display("%s: run %0d took %0d cycles", Name, run, cycle - started);
  endtask

  // Every updated row against the generator, and every other written line against the default
  task automatic check_image();
    int mismatches, written;
    pool_row_t seen[longint unsigned];
    foreach (image_rows[addr]) seen[addr] = u_mem.peek_row(AddrW'(addr));
    check_row_image(Name, image_rows, seen, mismatches, written);
    foreach (failing_rows[addr]) begin
      if (image_rows.exists(addr) || u_mem.row_written(AddrW'(addr))) begin
        mismatches++;
        fail($sformatf("%s: failing row at %h was written or is expected updated", Name, addr));
      end
    end
    $display(
        "%s: memory image: %0d rows expected updated, %0d lines written, %0d failing rows unwritten, %0d mismatches",
        Name, image_rows.num(), written, failing_rows.num(), mismatches);
  endtask

  // Every word of every state region, read back with READ
  task automatic check_state();
    int mismatches;
    foreach (state_words[word]) begin
      logic [31:0] status, value;
      state_command(2, 0, word, 1, status);
      u_apb_ada.read(AdaRegStateRdata, value);
      if (value != state_words[word] || status[AdaStateStatusCorrected] ||
          status[AdaStateStatusUncorrectable]) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf(
               "%s: state word %h reads %h with STATE_STATUS %h, expected %h",
               Name,
               word,
               value,
               status,
               state_words[word]
               ));
      end
    end
    $display("%s: state: %0d words read, %0d mismatches", Name, state_words.num(), mismatches);
  endtask

  task automatic read_ada_counter(input ada_counter_e counter, output logic [31:0] value);
    u_apb_ada.read(AdaRegCounterBase + ApbAddrW'(AdaCounterStride * int'(counter)), value);
  endtask

  // Counters of the three blocks after the trace
  task automatic check_counters();
    logic [31:0] value, lookups, updates, raw, stalls, hits, misses, wb_bytes;
    int forward_bags, backward_bags;
    longint unsigned expected_errors;
    expected_errors = expected_error_lookups + expected_error_stepped + expected_error_raw;

    // Adagrad engine
    read_ada_counter(ACTR_LOOKUPS, lookups);
    read_ada_counter(ACTR_UPDATES, updates);
    read_ada_counter(ACTR_RAW_UPDATES, raw);
    read_ada_counter(ACTR_STALLS, stalls);
    if (lookups != 32'(expected_lookups) || updates != 32'(expected_stepped) || raw != 32'(expected_raw))
      fail($sformatf(
           "%s: Adagrad engine counted %0d lookups, %0d stepped and %0d raw updates, expected %0d, %0d, %0d",
           Name,
           lookups,
           updates,
           raw,
           expected_lookups,
           expected_stepped,
           expected_raw
           ));
    if (row_lookups != expected_lookups || row_stepped != expected_stepped || row_raw != expected_raw)
      fail($sformatf(
           "%s: row link carried %0d lookups, %0d stepped and %0d raw updates, expected %0d, %0d, %0d",
           Name,
           row_lookups,
           row_stepped,
           row_raw,
           expected_lookups,
           expected_stepped,
           expected_raw
           ));
    u_apb_ada.read_expect(AdaRegCounterBase + ApbAddrW'(AdaCounterStride * int'(ACTR_OWN_RSPS)), '0,
                          '1);
    u_apb_ada.read_expect(AdaRegCounterBase + ApbAddrW'(AdaCounterStride * int'(ACTR_ROW_ERRORS)),
                          32'(expected_error_stepped), '1);
    u_apb_ada.read_expect(AdaRegErrCount, 32'(expected_error_stepped), '1);

    // The first ROW_POISON, its tag not checked, the table field zero, overflow after a second
    if (expected_error_stepped == 0) begin
      u_apb_ada.read_expect(AdaRegErrStatus, '0, '1);
    end else begin
      logic [31:0] expected_log;
      expected_log = (32'(1) << AdaErrStatusValid) | (32'(3) << AdaErrStatusCodeLsb) |
          (32'(expected_error_stepped > 1) << AdaErrStatusOverflow);
      u_apb_ada.read_expect(AdaRegErrStatus, expected_log, ~(32'h7F << AdaErrStatusTagLsb));
    end
    u_apb_ada.read_expect(AdaRegEccCorrected, '0, '1);
    u_apb_ada.read_expect(AdaRegStatus, AdaStatusIdleValue, '1);

    // Pooling engine
    u_apb_pool.read(PoolRegStatus, value);
    if (value !== {1'b0, 3'h0, 4'(DefaultPayCredits), 8'(DefaultReqCredits), 15'h0, 1'b1})
      fail($sformatf(
           "%s: pooling engine STATUS %h after the trace, expected idle with every credit",
           Name,
           value
           ));
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_FWD_BAGS, value);
    forward_bags = value;
    u_apb_pool.read(PoolRegCounterBase + 4 * PCTR_BWD_BAGS, value);
    backward_bags = value;
    if (forward_bags + backward_bags != bags_total || backward_bags != grads_total)
      fail($sformatf(
           "%s: pooling engine counted %0d forward and %0d backward bags, the trace has %0d and %0d",
           Name,
           forward_bags,
           backward_bags,
           bags_total - grads_total,
           grads_total
           ));
    u_apb_pool.read_expect(PoolRegCounterBase + 4 * PCTR_ROWS, 32'(expected_lookups), '1);
    u_apb_pool.read_expect(PoolRegCounterBase + 4 * PCTR_UPDATES,
                           32'(expected_stepped + expected_raw), '1);
    u_apb_pool.read_expect(PoolRegCounterBase + 4 * PCTR_ERR_BAGS, 32'(expected_error_bags), '1);
    u_apb_pool.read_expect(PoolRegErrCount, 32'(expected_errors), '1);

    // Links and cache
    if (host_expected.size() != 0 || row_expected.size() != 0 || stepped_payloads.size() != 0 ||
        host_rows.size() != 0 || row_update_stepped.size() != 0)
      fail($sformatf(
           "%s: left over: %0d host and %0d row requests, %0d stepped payloads, %0d host payloads, %0d updates without payload",
           Name,
           host_expected.size(),
           row_expected.size(),
           stepped_payloads.size(),
           host_rows.size(),
           row_update_stepped.size()
           ));
    foreach (tag_waiting[tag])
      if (tag_waiting[tag]) fail($sformatf("%s: tag %0d has no response", Name, tag));
    if (row_responses != expected_lookups + expected_stepped + expected_raw)
      fail($sformatf(
           "%s: cache sent %0d responses for %0d requests",
           Name,
           row_responses,
           expected_lookups + expected_stepped + expected_raw
           ));
    if (row_poison_responses != expected_errors || host_poison_responses != expected_errors)
      fail($sformatf(
           "%s: %0d POISON responses on the row link and %0d on the host link, expected %0d",
           Name,
           row_poison_responses,
           host_poison_responses,
           expected_errors
           ));

    // Each failed fill is one event, and one fill can serve several requests of its row
    u_apb_cache.read(RegErrCount, value);
    $display("%s: failing rows: %0d POISON responses on each link, cache ERR_COUNT %0d", Name,
             row_poison_responses, value);
    if (expected_errors == 0 ? value != 0 : value == 0 || value > 32'(expected_errors))
      fail($sformatf(
           "%s: cache ERR_COUNT %0d, expected %s",
           Name,
           value,
           expected_errors == 0 ? "0" : $sformatf(
               "1 to %0d", expected_errors
           )
           ));
    if (expected_errors != 0 &&
        (irq !== 1'b1 || pool_irq !== 1'b1 || ada_irq !== 1'(expected_error_stepped != 0)))
      fail($sformatf(
           "%s: error interrupts after the failing reads: cache %b, pooling engine %b, Adagrad engine %b",
           Name,
           irq,
           pool_irq,
           ada_irq
           ));
    u_apb_cache.read_counter(tenant, CTR_DECERR, value);
    if (value != 0) fail($sformatf("%s: cache counted %0d DECERR", Name, value));
    u_apb_cache.read_counter(tenant, CTR_HIT, hits);
    u_apb_cache.read_counter(tenant, CTR_MISS, misses);
    u_apb_cache.read_counter(tenant, CTR_WB_ROW, wb_bytes);
    $display("%s: Adagrad engine: %0d lookups, %0d stepped and %0d raw updates, %0d stall cycles",
             Name, lookups, updates, raw, stalls);
    $display(
        "%s: pooling engine: %0d forward and %0d backward bags; cache: %0d hits, %0d misses, %0d write-back bytes",
        Name, forward_bags, backward_bags, hits, misses, wb_bytes);
    $display("%s: memory: %0d read bursts, %0d write bursts", Name, u_mem.read_bursts,
             u_mem.write_bursts);
    if (misses == 0 || wb_bytes == 0)
      fail($sformatf("%s: the trace caused no miss or no write-back", Name));
  endtask

  initial begin
    string path;
    path = "dv/tests/cases/ada/ada_sys.txt";
    void'($value$plusargs("case=%s", path));
    start();
    load_case(path);
    configure();
    foreach (run_bags[run]) send_run(run);

    // Write every dirty row back, then compare the memory and the state with the generator
    run_action('{ACT_FLUSH, run_bags.size(), 1'b0, 0, 0, 32'(SCOPE_ALL), 2'b00});
    check_image();
    check_state();
    check_counters();
    if (error_count == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL, %0d errors", Name, error_count);
    $finish;
  end

endmodule

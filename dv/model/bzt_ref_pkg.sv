// Transaction-level reference model

package bzt_ref_pkg;

  import bzt_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_word_add(input int format, input int unsigned row,
                                                          input int unsigned grad);

  typedef bit [4*DataW-1:0] ref_row_t;

  // Memory as the model first sees a row
  virtual class bzt_mem_view;
    pure virtual function ref_row_t read_row(input logic [AddrW-1:0] addr);
  endclass

  typedef struct {
    bit          enable;
    format_e     format;
    int unsigned owner;
    logic [AddrW-1:0] base;
    longint unsigned  rows;
  } ref_desc_t;

  typedef struct {
    longint unsigned serial;
    int unsigned     tenant;
    key_t            key;
    logic [AddrW-1:0] addr;
    tag_t            tag;
    opcode_e         opcode;
    format_e         format;
    status_e         status;
    bit              maybe_poison;
    ref_row_t        data;
    longint unsigned accept_cycle;
    bit              deferred;
    ref_row_t        payload;
  } expect_t;

  // Versions of rows in the scope of one maintenance command, taken when it was written
  class bzt_ref_snapshot;
    string       what;
    int unsigned version[longint unsigned];
  endclass

  // Add a payload to a row in its format
  function automatic ref_row_t row_add(input format_e format, input ref_row_t row, input ref_row_t grad);
    ref_row_t sum;
    for (int word = 0; word < 64; word++) begin
      sum[word*32+:32] = bzt_ref_word_add(int'(format), row[word*32+:32], grad[word*32+:32]);
    end
    return sum;
  endfunction

  class bzt_ref_model;

    int unsigned     num_tenants;
    ref_desc_t       desc[NumTables];
    bzt_mem_view     mem;

    // Row values in acceptance order, by row address
    ref_row_t        image[longint unsigned];
    format_e         image_format[longint unsigned];

    // Keys whose requests must return POISON, by key
    bit              poison_keys[longint unsigned];

    // Keys whose lookups may return POISON or the row, as timing decides
    bit              maybe_poison_keys[longint unsigned];

    expect_t         pending[MaxTenants][$];
    longint unsigned serial;
    int unsigned     errors;

    // Keys whose writes to HBM fail. Their status and value are decided when the response
    // arrives, from the values the row can hold at that point.
    bit              uncertain_keys[longint unsigned];
    bit              uncertain_tables[int];
    ref_row_t        uncertain_values[longint unsigned][$];
    int unsigned     table_window[NumTables];
    int unsigned     uncertain_resets;
    int unsigned     uncertain_answered[2];

    // Row versions and the values since the oldest open snapshot
    int              image_table[longint unsigned];
    int unsigned     row_version[longint unsigned];
    ref_row_t        history[longint unsigned][$];
    int unsigned     history_first[longint unsigned];
    bzt_ref_snapshot snapshots[$];
    int unsigned     snapshot_checks;

    // Per-tenant counts since the last reset
    longint unsigned count_decerr[MaxTenants];
    longint unsigned count_tagged[MaxTenants];
    longint unsigned count_okay[MaxTenants];
    bit              keys_okay[MaxTenants][longint unsigned];

    // Coverage of what was accepted and answered
    int unsigned     accepted[2][3];
    int unsigned     answered[2][3];
    int unsigned     accepted_format[2][2];
    int unsigned     order_checks;
    longint unsigned latency_sum;
    longint unsigned latency_max;
    longint unsigned latency_count;

    function new(input int unsigned tenants);
      num_tenants = tenants;
      clear_descriptors();
    endfunction

    function void clear_descriptors();
      foreach (desc[index]) desc[index] = '{1'b0, FMT_FP32, 0, '0, 0};
    endfunction

    function void error(input string message);
      errors++;
      $error("ref: %s", message);
    endfunction

    function void set_descriptor(input int table_id, input bit enable, input format_e format,
                                 input int unsigned owner, input logic [AddrW-1:0] base,
                                 input longint unsigned rows);
      desc[table_id].enable = enable;
      desc[table_id].format = format;
      desc[table_id].owner = owner;
      desc[table_id].base = base;
      desc[table_id].rows = rows;
    endfunction

    function logic [AddrW-1:0] row_addr(input int table_id, input row_t row);
      return desc[table_id].base + (AddrW'(row) << 8);
    endfunction

    function status_e decode(input int unsigned tenant, input int table_id, input row_t row);
      if (!desc[table_id].enable || desc[table_id].owner != tenant ||
          longint'(row) >= desc[table_id].rows) begin
        return ST_DECERR;
      end
      return ST_OKAY;
    endfunction

    // Row value, read from memory the first time the model needs it
    function ref_row_t row_value(input logic [AddrW-1:0] addr, input format_e format);
      longint unsigned index;
      index = addr >> 8;
      if (!image.exists(index)) image[index] = mem.read_row(addr);
      image_format[index] = format;
      return image[index];
    endfunction

    function void poison_key(input key_t key, input bit poisoned);
      if (poisoned) poison_keys[longint'(key)] = 1'b1;
      else if (poison_keys.exists(longint'(key))) poison_keys.delete(longint'(key));
    endfunction

    function void maybe_poison_key(input key_t key, input bit maybe);
      if (maybe) maybe_poison_keys[longint'(key)] = 1'b1;
      else if (maybe_poison_keys.exists(longint'(key))) maybe_poison_keys.delete(longint'(key));
    endfunction

    // Take the model's copy of a row from memory again
    function void forget_row(input logic [AddrW-1:0] addr);
      if (image.exists(addr >> 8)) image.delete(addr >> 8);
    endfunction

    // A request accepted at the port
    function void accept(input int unsigned tenant, input int table_id, input row_t row,
                         input tag_t tag, input opcode_e opcode, input ref_row_t payload,
                         input longint unsigned cycle);
      expect_t item;
      item.serial = serial++;
      item.tenant = tenant;
      item.key.table_id = table_t'(table_id);
      item.key.row = row;
      item.tag = tag;
      item.opcode = opcode;
      item.format = desc[table_id].format;
      item.addr = row_addr(table_id, row);
      item.accept_cycle = cycle;
      item.data = '0;
      item.status = decode(tenant, table_id, row);
      if (item.status == ST_OKAY && poison_keys.exists(longint'(item.key))) item.status = ST_POISON;
      item.maybe_poison = item.status == ST_OKAY && opcode == OP_LOOKUP &&
                          maybe_poison_keys.exists(longint'(item.key));

      if (item.status == ST_OKAY && (uncertain_keys.exists(longint'(item.key)) ||
                                     uncertain_tables.exists(table_id))) begin
        item.deferred = 1'b1;
        item.payload = payload;

        // Take the first value when the row is first used, because a write-back of a later
        // update can reach HBM before that update's response arrives
        if (!uncertain_values.exists(longint'(item.key)) || uncertain_values[longint'(item.key)].size() == 0) begin
          add_candidate(longint'(item.key), mem.read_row(item.addr));
        end
      end else if (item.status == ST_OKAY) begin
        ref_row_t value;
        value = row_value(item.addr, item.format);
        image_table[item.addr >> 8] = table_id;
        if (opcode == OP_UPDATE) begin
          image[item.addr >> 8] = row_add(item.format, value, payload);
          note_update(item.addr >> 8);
        end else begin
          item.data = value;
        end
      end
      accepted[opcode][item.status]++;
      accepted_format[opcode][item.format]++;
      pending[tenant].push_back(item);
    endfunction

    function bit tag_busy(input int unsigned tenant, input tag_t tag);
      foreach (pending[tenant][index]) if (pending[tenant][index].tag == tag) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned outstanding(input int unsigned tenant);
      return pending[tenant].size();
    endfunction

    function int unsigned outstanding_all();
      int unsigned total;
      total = 0;
      for (int tenant = 0; tenant < MaxTenants; tenant++) total += pending[tenant].size();
      return total;
    endfunction

    // A whole response seen at the port
    function void respond(input int unsigned tenant, input tag_t tag, input opcode_e opcode,
                          input status_e status, input ref_row_t data, input int beats,
                          input longint unsigned first_cycle);
      int found;
      expect_t item;
      string name;
      found = -1;
      foreach (pending[tenant][index]) begin
        if (pending[tenant][index].tag == tag) begin
          found = index;
          break;
        end
      end
      if (found < 0) begin
        error($sformatf("response tenant %0d tag %0d opcode %0d status %0d matches no accepted request",
                        tenant, tag, opcode, status));
        return;
      end
      item = pending[tenant][found];
      name = $sformatf("tenant %0d tag %0d %s table %0d row %0d", tenant, tag,
                       item.opcode == OP_UPDATE ? "update" : "lookup", item.key.table_id,
                       item.key.row);

      // Per-row order
      for (int index = 0; index < found; index++) begin
        if (pending[tenant][index].key == item.key) begin
          error($sformatf("%s answered before tag %0d, accepted earlier for the same row", name,
                          pending[tenant][index].tag));
        end
      end
      order_checks++;

      if (opcode != item.opcode) error($sformatf("%s: opcode %0d", name, opcode));
      if (item.deferred) begin
        item.status = status == ST_POISON ? ST_POISON : ST_OKAY;
        resolve_uncertain(item, status, data, name);
      end
      if (item.maybe_poison && status == ST_POISON) begin
        item.status = ST_POISON;
      end
      if (status != item.status) begin
        error($sformatf("%s: status expected %0d seen %0d", name, item.status, status));
      end
      if (beats != (item.opcode == OP_UPDATE ? 1 : 4)) error($sformatf("%s: %0d beats", name, beats));
      if (!item.deferred && item.status == ST_OKAY && item.opcode == OP_LOOKUP && status == ST_OKAY &&
          data !== item.data) begin
        for (int word = 0; word < 64; word++) begin
          if (data[word*32+:32] !== item.data[word*32+:32]) begin
            error($sformatf("%s: data word %0d expected %h seen %h", name, word,
                            item.data[word*32+:32], data[word*32+:32]));
            break;
          end
        end
      end
      if ((item.opcode == OP_UPDATE || item.status == ST_DECERR) && data != '0) begin
        error($sformatf("%s: data not zero", name));
      end

      if (first_cycle > item.accept_cycle) begin
        latency_sum += first_cycle - item.accept_cycle;
        latency_count++;
        if (first_cycle - item.accept_cycle > latency_max) latency_max = first_cycle - item.accept_cycle;
      end
      answered[item.opcode][item.status]++;
      if (status == ST_DECERR) count_decerr[tenant]++;
      else count_tagged[tenant]++;
      if (status == ST_OKAY) begin
        count_okay[tenant]++;
        keys_okay[tenant][longint'(item.key)] = 1'b1;
      end
      pending[tenant].delete(found);
    endfunction

    // Reset of the block: requests in flight are lost and HBM keeps what it had
    function void reset_all();
      for (int tenant = 0; tenant < MaxTenants; tenant++) pending[tenant].delete();
      image.delete();
      image_format.delete();
      poison_keys.delete();
      maybe_poison_keys.delete();
      clear_descriptors();
      uncertain_keys.delete();
      uncertain_tables.delete();
      uncertain_values.delete();
      foreach (table_window[index]) table_window[index] = 0;
      image_table.delete();
      row_version.delete();
      history.delete();
      history_first.delete();
      snapshots.delete();
      reset_counts();
    endfunction

    function void reset_counts();
      for (int tenant = 0; tenant < MaxTenants; tenant++) begin
        count_decerr[tenant] = 0;
        count_tagged[tenant] = 0;
        count_okay[tenant] = 0;
        keys_okay[tenant].delete();
      end
    endfunction

    // Distinct keys of a tenant answered OKAY since the last reset
    function longint unsigned keys_okay_count(input int unsigned tenant);
      return keys_okay[tenant].num();
    endfunction

    // Count an update of a row, and keep its value while a snapshot is open
    function void note_update(input longint unsigned index);
      row_version[index] = row_version.exists(index) ? row_version[index] + 1 : 1;
      if (snapshots.size() > 0 && history.exists(index)) history[index].push_back(image[index]);
    endfunction

    function bit table_in_scope(input int table_id, input maint_scope_e scope, input int scope_table,
                                input int unsigned scope_tenant);
      case (scope)
        SCOPE_ALL: return 1'b1;
        SCOPE_TENANT: return desc[table_id].owner == scope_tenant;
        default: return table_id == scope_table;
      endcase
    endfunction

    // Open a snapshot of every row in scope before a maintenance command is written
    function bzt_ref_snapshot begin_snapshot(input string what, input maint_scope_e scope,
                                             input int scope_table, input int unsigned scope_tenant);
      bzt_ref_snapshot snap;
      snap = new();
      snap.what = what;
      foreach (image[index]) begin
        int unsigned version;
        if (!image_table.exists(index)) continue;
        if (!table_in_scope(image_table[index], scope, scope_table, scope_tenant)) continue;
        version = row_version.exists(index) ? row_version[index] : 0;
        snap.version[index] = version;
        if (!history.exists(index)) begin
          history[index].push_back(image[index]);
          history_first[index] = version;
        end
      end
      snapshots.push_back(snap);
      return snap;
    endfunction

    // After the command completes, every row in scope holds in HBM a value it had at or after
    // the command was written
    function int unsigned end_snapshot(input bzt_ref_snapshot snap);
      int unsigned mismatches;
      mismatches = 0;
      foreach (snap.version[index]) begin
        ref_row_t seen;
        bit matched;
        seen = mem.read_row(AddrW'(index) << 8);
        matched = 1'b0;
        for (int step = int'(snap.version[index] - history_first[index]); step < history[index].size();
             step++) begin
          if (step >= 0 && history[index][step] === seen) matched = 1'b1;
        end
        if (!matched) begin
          mismatches++;
          if (mismatches <= 4) begin
            error($sformatf("%s: row address %h holds in HBM no value it had since the command (version %0d, now %0d)",
                            snap.what, AddrW'(index) << 8, snap.version[index],
                            row_version.exists(index) ? row_version[index] : 0));
          end
        end
      end
      snapshot_checks++;
      $display("ref: %s compared %0d rows with their values since the command, %0d differ", snap.what,
               snap.version.num(), mismatches);
      foreach (snapshots[index]) begin
        if (snapshots[index] == snap) begin
          snapshots.delete(index);
          break;
        end
      end
      if (snapshots.size() == 0) begin
        history.delete();
        history_first.delete();
      end
      return mismatches;
    endfunction

    // Drop a snapshot of a command that was refused
    function void cancel_snapshot(input bzt_ref_snapshot snap);
      foreach (snapshots[index]) begin
        if (snapshots[index] == snap) begin
          snapshots.delete(index);
          break;
        end
      end
      if (snapshots.size() == 0) begin
        history.delete();
        history_first.delete();
      end
    endfunction

    // Mark a key whose writes fail
    function void uncertain_key(input key_t key);
      uncertain_keys[longint'(key)] = 1'b1;
    endfunction

    // Mark a table that can be poisoned whole, when its owner's share of the poison store fills.
    // Its rows whose writes succeed keep their values while the table answers POISON.
    function void uncertain_table(input int table_id);
      uncertain_tables[table_id] = 1'b1;
    endfunction

    // After a final flush, HBM holds one of the values each row of an uncertain table can hold
    function int unsigned check_uncertain(input string what);
      int unsigned rows, mismatches;
      rows = 0;
      mismatches = 0;
      foreach (uncertain_values[key]) begin
        key_t full;
        ref_row_t seen;
        bit matched;
        full = key_t'(key);
        if (uncertain_keys.exists(key)) continue;
        seen = mem.read_row(row_addr(int'(full.table_id), full.row));
        matched = 1'b0;
        foreach (uncertain_values[key][index]) if (uncertain_values[key][index] === seen) matched = 1'b1;
        rows++;
        if (!matched) begin
          mismatches++;
          if (mismatches <= 4) begin
            error($sformatf("%s: table %0d row %0d holds in HBM none of its %0d possible values", what,
                            full.table_id, full.row, uncertain_values[key].size()));
          end
        end
      end
      $display("ref: %s compared %0d rows of tables that can be poisoned whole, %0d differ", what, rows,
               mismatches);
      return mismatches;
    endfunction

    function void add_candidate(input longint unsigned key, input ref_row_t value);
      foreach (uncertain_values[key][index]) if (uncertain_values[key][index] === value) return;
      uncertain_values[key].push_back(value);
      if (uncertain_values[key].size() > 64) void'(uncertain_values[key].pop_front());
    endfunction

    // A maintenance command that can drop rows of these tables opens or closes
    function void maint_window(input bit open, input maint_scope_e scope, input int scope_table,
                               input int unsigned scope_tenant);
      for (int table_id = 0; table_id < NumTables; table_id++) begin
        if (!table_in_scope(table_id, scope, scope_table, scope_tenant)) continue;
        if (open) begin
          table_window[table_id]++;
        end else if (table_window[table_id] > 0) begin
          table_window[table_id]--;
          foreach (uncertain_keys[key]) begin
            key_t full;
            full = key_t'(key);
            if (int'(full.table_id) == table_id) begin
              add_candidate(key, mem.read_row(row_addr(table_id, full.row)));
            end
          end
        end
      end
    endfunction

    // Status and value of a key whose writes fail. Such a row holds the value built by the
    // updates answered OKAY, or HBM's value once the block has dropped it after a failed write
    // or a maintenance command.
    function void resolve_uncertain(input expect_t item, input status_e status, input ref_row_t data,
                                    input string name);
      longint unsigned key;
      ref_row_t stored;
      ref_row_t next[$];
      bit matched;
      key = longint'(item.key);
      stored = mem.read_row(item.addr);
      uncertain_answered[status == ST_POISON]++;
      if (status == ST_POISON) begin
        if (uncertain_keys.exists(key)) add_candidate(key, stored);
        return;
      end
      if (status != ST_OKAY) return;
      if (uncertain_keys.exists(key) && table_window[item.key.table_id] > 0) add_candidate(key, stored);
      if (item.opcode == OP_LOOKUP) begin
        matched = 1'b0;
        foreach (uncertain_values[key][index]) if (uncertain_values[key][index] === data) matched = 1'b1;
        if (!matched) begin
          error($sformatf("%s: data matches none of the %0d values the row can hold", name,
                          uncertain_values[key].size()));
        end
        if (data === stored && uncertain_values[key][$] !== stored) uncertain_resets++;
        uncertain_values[key].delete();
        uncertain_values[key].push_back(data);
      end else begin
        foreach (uncertain_values[key][index]) next.push_back(row_add(item.format, uncertain_values[key][index],
                                                                      item.payload));
        uncertain_values[key] = next;
      end
    endfunction

    // Memory must equal the model for every row the model holds
    function int unsigned check_image(input string what);
      int unsigned rows;
      int unsigned mismatches;
      rows = 0;
      mismatches = 0;
      foreach (image[index]) begin
        ref_row_t seen;
        seen = mem.read_row(AddrW'(index) << 8);
        rows++;
        if (seen !== image[index]) begin
          mismatches++;
          if (mismatches <= 8) begin
            for (int word = 0; word < 64; word++) begin
              if (seen[word*32+:32] !== image[index][word*32+:32]) begin
                error($sformatf("%s: row address %h word %0d expected %h seen %h", what,
                                AddrW'(index) << 8, word, image[index][word*32+:32],
                                seen[word*32+:32]));
                break;
              end
            end
          end
        end
      end
      $display("ref: %s compared %0d rows, %0d differ", what, rows, mismatches);
      return mismatches;
    endfunction

    function void report(input string name);
      $display("%s: accepted lookups OKAY %0d POISON %0d DECERR %0d, updates OKAY %0d POISON %0d DECERR %0d",
               name, accepted[0][0], accepted[0][1], accepted[0][2], accepted[1][0],
               accepted[1][1], accepted[1][2]);
      $display("%s: formats lookups FP32 %0d BF16 %0d, updates FP32 %0d BF16 %0d, order checks %0d",
               name, accepted_format[0][0], accepted_format[0][1], accepted_format[1][0],
               accepted_format[1][1], order_checks);
      if (latency_count > 0) begin
        $display("%s: response latency mean %0d max %0d cycles over %0d responses", name,
                 latency_sum / latency_count, latency_max, latency_count);
      end
    endfunction

  endclass

  bzt_ref_model ref_model;

endpackage

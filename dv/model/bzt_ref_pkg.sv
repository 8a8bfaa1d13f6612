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
  } expect_t;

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

      if (item.status == ST_OKAY) begin
        ref_row_t value;
        value = row_value(item.addr, item.format);
        if (opcode == OP_UPDATE) image[item.addr >> 8] = row_add(item.format, value, payload);
        else item.data = value;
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
      if (item.maybe_poison && status == ST_POISON) begin
        item.status = ST_POISON;
      end
      if (status != item.status) begin
        error($sformatf("%s: status expected %0d seen %0d", name, item.status, status));
      end
      if (beats != (item.opcode == OP_UPDATE ? 1 : 4)) error($sformatf("%s: %0d beats", name, beats));
      if (item.status == ST_OKAY && item.opcode == OP_LOOKUP && status == ST_OKAY && data !== item.data) begin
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

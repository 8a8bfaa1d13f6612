// Pooling engine reference model

package bzt_pool_ref_pkg;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_word_add(
    input int format,
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);

  typedef bit [4*DataW-1:0] pool_row_t;
  typedef bit [Bf16PerBeat*BeatsPerRow-1:0][Fp32W-1:0] pool_acc_t;

  localparam int unsigned RowWords = 4 * DataW / 32;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  function automatic int elements_of(input format_e format);
    return format == FMT_BF16 ? 2 * RowWords : RowWords;
  endfunction

  // Element of a row widened to FP32
  function automatic bit [31:0] element(input format_e format, input pool_row_t row,
                                        input int index);
    if (format == FMT_BF16) return {row[index*16+:16], 16'h0000};
    return row[index*32+:32];
  endfunction

  function automatic bit [31:0] fp32_mul(input bit [31:0] left, input bit [31:0] right);
    return bzt_ref_fp32_mul(left, right);
  endfunction

  function automatic bit [31:0] fp32_add(input bit [31:0] left, input bit [31:0] right);
    return bzt_ref_fp32_add(left, right);
  endfunction

  function automatic bit [15:0] bf16_round(input bit [31:0] value);
    return 16'(bzt_ref_bf16_round(value));
  endfunction

  // Add one weighted row into the accumulators of a bag
  function automatic pool_acc_t acc_add(input format_e format, input pool_acc_t acc,
                                        input bit [31:0] weight, input pool_row_t row);
    for (int index = 0; index < elements_of(format); index++) begin
      acc[index] = fp32_add(acc[index], fp32_mul(weight, element(format, row, index)));
    end
    return acc;
  endfunction

  // Pooled row in the bag's format
  function automatic pool_row_t acc_result(input format_e format, input pool_acc_t acc);
    pool_row_t row;
    row = '0;
    for (int index = 0; index < elements_of(format); index++) begin
      if (format == FMT_BF16) row[index*16+:16] = bf16_round(acc[index]);
      else row[index*32+:32] = acc[index];
    end
    return row;
  endfunction

  // Backward payload of one update
  function automatic pool_row_t scale_row(input format_e format, input bit [31:0] weight,
                                          input pool_row_t grad);
    pool_row_t row;
    row = '0;
    for (int index = 0; index < elements_of(format); index++) begin
      bit [31:0] product;
      product = fp32_mul(weight, element(format, grad, index));
      if (format == FMT_BF16) row[index*16+:16] = bf16_round(product);
      else row[index*32+:32] = product;
    end
    return row;
  endfunction

  // Row server's update of a row in the table's format
  function automatic pool_row_t row_add(input format_e format, input pool_row_t row,
                                        input pool_row_t payload);
    pool_row_t sum;
    for (int word = 0; word < RowWords; word++) begin
      sum[word*32+:32] = bzt_ref_word_add(int'(format), row[word*32+:32], payload[word*32+:32]);
    end
    return sum;
  endfunction

  function automatic status_e worst(input status_e left, input status_e right);
    if (left == ST_DECERR || right == ST_DECERR) return ST_DECERR;
    if (left == ST_POISON || right == ST_POISON) return ST_POISON;
    return ST_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Row contents
  // ---------------------------------------------------------------------------

  function automatic longint unsigned mix64(input longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Half word that reads as a modest value in BF16, and as the upper half of one in FP32
  function automatic bit [15:0] default_half(input bit [15:0] bits);
    return {bits[0], 8'(8'd118 + 8'(bits[3:1])), bits[10:4]};
  endfunction

  // Contents of a row never written, shared by the row server and the model
  function automatic pool_row_t default_row(input table_t table_id, input row_t row);
    pool_row_t data;
    for (int word = 0; word < RowWords; word++) begin
      longint unsigned z;
      z = mix64({table_id, row, 6'(word)});
      data[word*32+:32] = {default_half(z[31:16]), default_half(z[15:0])};
    end
    return data;
  endfunction

  function automatic longint unsigned key_of(input table_t table_id, input row_t row);
    return {table_id, row};
  endfunction

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------

  class bzt_pool_fwd_case;
    format_e format;
    bit [31:0] weights[$];
    pool_row_t rows[$];
    pool_row_t out;
  endclass

  class bzt_pool_bwd_case;
    format_e format;
    bit [31:0] weight;
    pool_row_t grad;
    pool_row_t payload;
  endclass

  // Next line of a case file that is not a comment, or an empty string at its end
  function automatic string case_line(input int handle);
    string line;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) return "";
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if (line.len() > 1) return line;
    end
    return "";
  endfunction

  function automatic int read_fwd_cases(input string path, ref bzt_pool_fwd_case cases[$]);
    int handle;
    string line;
    handle = $fopen(path, "r");
    if (handle == 0) return -1;
    forever begin
      bzt_pool_fwd_case item;
      int format, entries;
      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(line, "bag %d %d", format, entries) != 2) begin
        $fclose(handle);
        return -1;
      end
      item = new();
      item.format = format_e'(format);
      for (int index = 0; index < entries; index++) begin
        bit [31:0] weight;
        pool_row_t row;
        line = case_line(handle);
        if ($sscanf(line, "%h %h", weight, row) != 2) begin
          $fclose(handle);
          return -1;
        end
        item.weights.push_back(weight);
        item.rows.push_back(row);
      end
      line = case_line(handle);
      if ($sscanf(line, "out %h", item.out) != 1) begin
        $fclose(handle);
        return -1;
      end
      cases.push_back(item);
    end
    $fclose(handle);
    return cases.size();
  endfunction

  function automatic int read_bwd_cases(input string path, ref bzt_pool_bwd_case cases[$]);
    int handle;
    string line;
    handle = $fopen(path, "r");
    if (handle == 0) return -1;
    forever begin
      bzt_pool_bwd_case item;
      int format;
      line = case_line(handle);
      if (line == "") break;
      item = new();
      if ($sscanf(line, "upd %d %h %h %h", format, item.weight, item.grad, item.payload) != 4) begin
        $fclose(handle);
        return -1;
      end
      item.format = format_e'(format);
      cases.push_back(item);
    end
    $fclose(handle);
    return cases.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned serial;
    bag_id_t         bag_id;
    direction_e      direction;
    format_e         format;
    status_e         status;
    bit              closed;
    int              entries;
    int              pending;
    int              grad_index;
    pool_acc_t       acc;
    longint unsigned first_cycle;
  } ref_bag_t;

  typedef struct {
    longint unsigned entry;
    slot_id_t        slot;
    opcode_e         opcode;
    table_t          table_id;
    row_t            row;
    bit [31:0]       weight;
    longint unsigned bag;
    pool_row_t       payload;
  } ref_req_t;

  typedef struct {
    pool_err_e code;
    slot_id_t  tag;
    table_t    table_id;
    row_t      row;
    bag_id_t   bag_id;
  } ref_err_t;

  class bzt_pool_ref_model;

    // Build
    bit                     training;
    int unsigned            num_slots;
    int unsigned            num_tenants;

    // Registers as software wrote them
    tenant_t                tenant;
    logic            [63:0] format_bits;

    // Framing
    bit                     in_bag;
    longint unsigned        entry_serial;
    longint unsigned        bag_serial;
    longint unsigned        out_next;
    int                     out_beat;
    int                     backward_bags;
    ref_bag_t               bags[longint unsigned];

    // Row port
    ref_req_t               expected_requests          [       $];
    ref_req_t               accepted[longint unsigned];
    longint unsigned        request_serial;
    pool_row_t              expected_payloads          [       $];
    int                     payload_beat;
    pool_row_t              grad_rows                  [       $];
    int                     grad_base;

    // Rows as the model sees them, by key
    pool_row_t              image[longint unsigned];

    // Counts since the last reset
    longint unsigned        count_fwd_bags;
    longint unsigned        count_bwd_bags;
    longint unsigned        count_rows;
    longint unsigned        count_updates;
    longint unsigned        count_err_bags;
    longint unsigned        count_errors;
    ref_err_t               error_events               [       $];
    int unsigned            refused                    [      16];
    int unsigned            row_status                 [       2] [4];

    // Outputs seen, by bag id, for tests that check them directly
    pool_row_t              seen_rows                  [bag_id_t];
    status_e                seen_status                [bag_id_t];
    longint unsigned        seen_cycle                 [bag_id_t];

    // Results
    int unsigned            errors;
    int unsigned            bags_checked;
    int unsigned            payloads_checked;
    bit                     check_error_data                           = 1'b1;

    function new(input bit is_training, input int unsigned slots, input int unsigned tenants);
      training = is_training;
      num_slots = slots;
      num_tenants = tenants;
      tenant = '0;
      format_bits = '0;
      reset();
    endfunction

    function void error(input string message);
      errors++;
      if (errors <= 40) $error("pool_ref: %s", message);
    endfunction

    // Engine and row server reset together. Rows keep their values.
    function void reset();
      in_bag = 1'b0;
      entry_serial = 0;
      bag_serial = 0;
      out_next = 0;
      out_beat = 0;
      backward_bags = 0;
      bags.delete();
      expected_requests.delete();
      accepted.delete();
      expected_payloads.delete();
      payload_beat = 0;
      grad_rows.delete();
      grad_base = 0;
      tenant = '0;
      format_bits = '0;
      count_fwd_bags = 0;
      count_bwd_bags = 0;
      count_rows = 0;
      count_updates = 0;
      count_err_bags = 0;
      count_errors = 0;
      error_events.delete();
    endfunction

    function pool_row_t row_value(input table_t table_id, input row_t row);
      longint unsigned key;
      key = key_of(table_id, row);
      if (!image.exists(key)) image[key] = default_row(table_id, row);
      return image[key];
    endfunction

    function void set_row(input table_t table_id, input row_t row, input pool_row_t value);
      image[key_of(table_id, row)] = value;
    endfunction

    function void error_event(input pool_err_e code, input slot_id_t tag, input table_t table_id,
                              input row_t row, input bag_id_t bag_id);
      ref_err_t event_record;
      event_record.code = code;
      event_record.tag = tag;
      event_record.table_id = table_id;
      event_record.row = row;
      event_record.bag_id = bag_id;
      error_events.push_back(event_record);
      count_errors++;
    endfunction

    // Index entry taken on the index port
    function void entry(input pool_entry_t value, input bit last, input longint unsigned cycle);
      ref_bag_t  bag;
      ref_req_t  request;
      pool_err_e refusal;
      slot_id_t  slot;

      // Frame the bag
      if (!in_bag) begin
        bag.serial = bag_serial;
        bag.closed = 1'b0;
        bag.entries = 0;
        bag.pending = 0;
        bag.acc = '0;
        bag.bag_id = value.bag_id;
        bag.direction = training ? value.direction : DIR_FORWARD;
        bag.format = format_e'(format_bits[value.table_id]);
        bag.status = ST_OKAY;
        bag.grad_index = -1;
        bag.first_cycle = cycle;
        if (bag.direction == DIR_BACKWARD) bag.grad_index = backward_bags++;
        bags[bag_serial] = bag;
        in_bag = 1'b1;
      end
      slot = slot_id_t'(entry_serial % num_slots);
      bags[bag_serial].entries++;

      // Refusals in the order of the specification
      refusal = POOL_ERR_NONE;
      if (!value.empty) begin
        if (!training && value.direction == DIR_BACKWARD) refusal = POOL_ERR_BACKWARD;
        else if (value.direction != bags[bag_serial].direction) refusal = POOL_ERR_DIRECTION;
        else if (format_e'(format_bits[value.table_id]) != bags[bag_serial].format)
          refusal = POOL_ERR_FORMAT;
      end

      if (refusal != POOL_ERR_NONE) begin
        bags[bag_serial].status = ST_DECERR;
        refused[refusal]++;
        error_event(refusal, '0, value.table_id, value.row, bags[bag_serial].bag_id);
      end else if (!value.empty) begin
        request.entry = entry_serial;
        request.slot = slot;
        request.opcode = bags[bag_serial].direction == DIR_BACKWARD ? OP_UPDATE : OP_LOOKUP;
        request.table_id = value.table_id;
        request.row = value.row;
        request.weight = value.weight;
        request.bag = bag_serial;
        expected_requests.push_back(request);
        bags[bag_serial].pending++;
      end

      entry_serial++;
      if (last) begin
        bags[bag_serial].closed = 1'b1;
        bag_serial++;
        in_bag = 1'b0;
      end
    endfunction

    // Gradient row taken on the gradient port
    function void grad_row(input pool_row_t row);
      grad_rows.push_back(row);
    endfunction

    // Request taken by the row server. Returns the handle of the request.
    function longint unsigned request(input tenant_t req_tenant, input table_t table_id,
                                      input row_t row, input slot_id_t tag, input opcode_e opcode);
      ref_req_t expected;
      longint unsigned handle;
      handle = request_serial++;
      if (expected_requests.size() == 0) begin
        error($sformatf(
              "request tag %0d table %0d row %0d opcode %0d with no entry waiting to send one",
              tag,
              table_id,
              row,
              opcode
              ));
        expected.entry = 0;
        expected.slot = tag;
        expected.weight = '0;
        expected.payload = '0;
        expected.table_id = table_id;
        expected.row = row;
        expected.opcode = opcode;
        expected.bag = ~64'd0;
        accepted[handle] = expected;
        return handle;
      end
      expected = expected_requests.pop_front();
      if (req_tenant != tenant || table_id != expected.table_id || row != expected.row || tag != expected.slot ||
          opcode != expected.opcode) begin
        error($sformatf(
              {
                "request of entry %0d: expected tenant %0d table %0d row %0d tag %0d opcode %0d, ",
                "seen tenant %0d table %0d row %0d tag %0d opcode %0d"
              },
              expected.entry,
              tenant,
              expected.table_id,
              expected.row,
              expected.slot,
              expected.opcode,
              req_tenant,
              table_id,
              row,
              tag,
              opcode
              ));
      end
      if (expected.opcode == OP_UPDATE) begin
        ref_bag_t bag;
        int index;
        count_updates++;
        bag   = bags[expected.bag];
        index = bag.grad_index - grad_base;
        if (index < 0 || index >= grad_rows.size()) begin
          error($sformatf(
                "update of entry %0d (bag id %h) presented before its gradient row was taken",
                expected.entry,
                bag.bag_id
                ));
          expected.payload = '0;
        end else begin
          expected.payload = scale_row(bag.format, expected.weight, grad_rows[index]);
        end
        expected_payloads.push_back(expected.payload);
      end else begin
        count_rows++;
      end
      accepted[handle] = expected;
      return handle;
    endfunction

    // Request carried out by the row server, in acceptance order, with the status it answers
    function void execute(input longint unsigned handle, input status_e status,
                          input format_e row_format);
      ref_req_t request;
      longint unsigned key;
      if (!accepted.exists(handle)) begin
        error($sformatf("row server carried out unknown request %0d", handle));
        return;
      end
      request = accepted[handle];
      accepted.delete(handle);
      if (!bags.exists(request.bag)) return;
      key = key_of(request.table_id, request.row);
      row_status[request.opcode][status]++;
      if (request.opcode == OP_LOOKUP) begin
        pool_row_t data;
        data = status == ST_DECERR ? '0 : row_value(request.table_id, request.row);
        bags[request.bag].acc =
            acc_add(bags[request.bag].format, bags[request.bag].acc, request.weight, data);
      end else if (status == ST_OKAY) begin
        image[key] = row_add(row_format, row_value(request.table_id, request.row), request.payload);
      end
      bags[request.bag].status = worst(bags[request.bag].status, status);
      bags[request.bag].pending--;
      if (status != ST_OKAY) begin
        error_event(status == ST_POISON ? POOL_ERR_ROW_POISON : POOL_ERR_ROW_DECERR, request.slot,
                    request.table_id, request.row, bags[request.bag].bag_id);
      end
    endfunction

    // Payload beat taken by the row server
    function void payload(input tenant_t tid, input data_t data, input bit last);
      if (expected_payloads.size() == 0) begin
        error($sformatf("payload beat with no update waiting for one"));
        return;
      end
      if (tid != tenant)
        error($sformatf("payload beat with tenant %0d, expected %0d", tid, tenant));
      if (data !== expected_payloads[0][payload_beat*DataW+:DataW]) begin
        error($sformatf(
              "payload %0d beat %0d: expected %h seen %h",
              payloads_checked,
              payload_beat,
              expected_payloads[0][payload_beat*DataW+:DataW],
              data
              ));
      end
      if (last != (payload_beat == BeatsPerRow - 1)) begin
        error($sformatf("payload %0d beat %0d: TLAST %0d", payloads_checked, payload_beat, last));
      end
      payload_beat++;
      if (payload_beat == BeatsPerRow) begin
        payload_beat = 0;
        payloads_checked++;
        void'(expected_payloads.pop_front());
      end
    endfunction

    // Beat taken on the output port
    function void output_beat(input data_t data, input bit last, input pool_out_user_t user,
                              input longint unsigned cycle);
      ref_bag_t bag;
      int beats;
      data_t expected;
      if (!bags.exists(out_next) || !bags[out_next].closed) begin
        error($sformatf("output beat (bag id %h) with no whole bag to send", user.bag_id));
        return;
      end
      bag = bags[out_next];
      if (bag.pending != 0) begin
        error($sformatf(
              "output of bag id %h before %0d of its rows were answered", bag.bag_id, bag.pending));
      end
      beats = bag.direction == DIR_FORWARD ? BeatsPerRow : 1;
      expected = bag.direction == DIR_FORWARD ?
          acc_result(bag.format, bag.acc) [out_beat*DataW+:DataW] : '0;
      if (user.bag_id != bag.bag_id || user.direction != bag.direction || user.status != bag.status) begin
        error($sformatf(
              "bag %0d beat %0d: expected TUSER bag id %h direction %0d status %0d, seen %h %0d %0d",
              bag.serial,
              out_beat,
              bag.bag_id,
              bag.direction,
              bag.status,
              user.bag_id,
              user.direction,
              user.status
              ));
      end
      if (data !== expected && (bag.status == ST_OKAY || check_error_data)) begin
        error($sformatf(
              "bag %0d (bag id %h, %s, %0d entries, status %0d) beat %0d: expected %h seen %h",
              bag.serial,
              bag.bag_id,
              bag.format == FMT_BF16 ? "BF16" : "FP32",
              bag.entries,
              bag.status,
              out_beat,
              expected,
              data
              ));
      end
      if (last != (out_beat == beats - 1)) begin
        error($sformatf("bag %0d beat %0d: TLAST %0d", bag.serial, out_beat, last));
      end
      if (out_beat == 0) begin
        seen_rows[bag.bag_id]  = '0;
        seen_cycle[bag.bag_id] = cycle;
      end
      seen_rows[bag.bag_id][out_beat*DataW+:DataW] = data;
      seen_status[bag.bag_id] = user.status;
      out_beat++;
      if (out_beat == beats || last) begin
        out_beat = 0;
        bags_checked++;
        if (bag.direction == DIR_FORWARD) count_fwd_bags++;
        else count_bwd_bags++;
        if (bag.status != ST_OKAY) count_err_bags++;
        if (bag.direction == DIR_BACKWARD) begin
          // Drop the gradient rows of this bag and the bags before it
          while (grad_base <= bag.grad_index && grad_rows.size() > 0) begin
            void'(grad_rows.pop_front());
            grad_base++;
          end
        end
        bags.delete(out_next);
        out_next++;
      end
    endfunction

    function bit busy();
      return bags.size() > 0 || expected_requests.size() > 0 || expected_payloads.size() > 0;
    endfunction

    function void report(input string name);
      $display(
          "%s: model checked %0d bags and %0d payloads, %0d lookups, %0d updates, %0d error events",
          name, bags_checked, payloads_checked, count_rows, count_updates, count_errors);
      $display("%s: lookups OKAY %0d POISON %0d DECERR %0d, updates OKAY %0d POISON %0d DECERR %0d",
               name, row_status[OP_LOOKUP][ST_OKAY], row_status[OP_LOOKUP][ST_POISON],
               row_status[OP_LOOKUP][ST_DECERR], row_status[OP_UPDATE][ST_OKAY],
               row_status[OP_UPDATE][ST_POISON], row_status[OP_UPDATE][ST_DECERR]);
      $display("%s: refused FORMAT %0d DIRECTION %0d BACKWARD %0d", name, refused[POOL_ERR_FORMAT],
               refused[POOL_ERR_DIRECTION], refused[POOL_ERR_BACKWARD]);
    endfunction

  endclass

  // The model of the running test, shared by the harness and the row server
  bzt_pool_ref_model pool_ref;

endpackage

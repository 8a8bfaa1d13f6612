// Adagrad engine reference model

package bzt_ada_ref_pkg;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_scale(
    input int unsigned value,
    input int shift
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_sqrt(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_fp32_div(
    input int unsigned dividend,
    input int unsigned divisor
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_neg(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_word_add(
    input int format,
    input int unsigned row,
    input int unsigned grad
  );

  localparam int unsigned AdaRowWords = BeatsPerRow * DataW / 32;
  localparam int unsigned AdaMaxElements = 2 * AdaRowWords;
  localparam int unsigned AdaMaxLevels = $clog2(AdaMaxElements);

  typedef bit [BeatsPerRow*DataW-1:0] ada_row_t;

  // Every intermediate value of one stepped update
  typedef struct {
    format_e   format;
    bit [31:0] squares[AdaMaxElements];
    bit [31:0] levels[AdaMaxLevels][AdaMaxElements/2];
    int        num_levels;
    bit [31:0] sum;
    bit [31:0] g;
    bit [31:0] m;
    bit [31:0] root;
    bit [31:0] divisor;
    bit [31:0] k;
    bit [31:0] products[AdaMaxElements];
    ada_row_t  payload;
  } ada_step_t;

  // ---------------------------------------------------------------------------
  // Arithmetic, every operation in the C routine
  // ---------------------------------------------------------------------------

  function automatic int ada_elements(input format_e format);
    return format == FMT_BF16 ? AdaMaxElements : AdaRowWords;
  endfunction

  // Element of a row widened exactly to FP32
  function automatic bit [31:0] ada_element(input format_e format, input ada_row_t row,
                                            input int index);
    if (format == FMT_BF16) return {row[index*16+:16], 16'h0000};
    return row[index*32+:32];
  endfunction

  // k = lr / (sqrt(m) + eps)
  function automatic bit [31:0] ada_rate(input bit [31:0] m, input bit [31:0] lr,
                                         input bit [31:0] eps);
    return bzt_ref_fp32_div(lr, bzt_ref_fp32_add(bzt_ref_fp32_sqrt(m), eps));
  endfunction

  // Payload -(k x g), rounded once more to BF16 for a BF16 row
  function automatic ada_row_t ada_payload(input format_e format, input bit [31:0] k,
                                           input ada_row_t grad);
    ada_row_t payload;
    payload = '0;
    for (int index = 0; index < ada_elements(format); index++) begin
      bit [31:0] value;
      value = bzt_ref_fp32_neg(bzt_ref_fp32_mul(k, ada_element(format, grad, index)));
      if (format == FMT_BF16) payload[index*16+:16] = 16'(bzt_ref_bf16_round(value));
      else payload[index*32+:32] = value;
    end
    return payload;
  endfunction

  // One stepped update of state word m with gradient row grad
  function automatic ada_step_t ada_step(input format_e format, input bit [31:0] m,
                                         input bit [31:0] lr, input bit [31:0] eps,
                                         input ada_row_t grad);
    ada_step_t result;
    int count;
    result.format = format;
    count = ada_elements(format);

    // Squares
    for (int index = 0; index < count; index++) begin
      bit [31:0] element;
      element = ada_element(format, grad, index);
      result.squares[index] = bzt_ref_fp32_mul(element, element);
    end

    // Pairwise sum, level by level
    result.num_levels = 0;
    for (int width = count / 2; width >= 1; width /= 2) begin
      for (int index = 0; index < width; index++) begin
        bit [31:0] left, right;
        left = result.num_levels == 0 ? result.squares[2*index] :
            result.levels[result.num_levels-1][2*index];
        right = result.num_levels == 0 ? result.squares[2*index+1] :
            result.levels[result.num_levels-1][2*index+1];
        result.levels[result.num_levels][index] = bzt_ref_fp32_add(left, right);
      end
      result.num_levels++;
    end
    result.sum = result.levels[result.num_levels-1][0];

    // Mean square, state and factor
    result.g = bzt_ref_fp32_scale(result.sum, format == FMT_BF16 ? 7 : 6);
    result.m = bzt_ref_fp32_add(m, result.g);
    result.root = bzt_ref_fp32_sqrt(result.m);
    result.divisor = bzt_ref_fp32_add(result.root, eps);
    result.k = bzt_ref_fp32_div(lr, result.divisor);

    // Payload
    for (int index = 0; index < count; index++)
    result.products[index] = bzt_ref_fp32_mul(result.k, ada_element(format, grad, index));
    result.payload = ada_payload(format, result.k, grad);
    return result;
  endfunction

  // Row server's update of a row in its format, for row-server models
  function automatic ada_row_t ada_row_add(input format_e format, input ada_row_t row,
                                           input ada_row_t payload);
    ada_row_t sum;
    for (int word = 0; word < AdaRowWords; word++)
    sum[word*32+:32] = bzt_ref_word_add(int'(format), row[word*32+:32], payload[word*32+:32]);
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          adagrad;
    format_e     format;
    int unsigned base;
    int unsigned rows;
  } ada_ref_table_t;

  // Request the engine will send downstream
  typedef struct {
    req_t            req;
    ada_kind_e       kind;
    ada_row_t        payload;
    bit              payload_known;
    longint unsigned serial;
    longint unsigned wait_settled;
    string           what;
  } ada_ref_fwd_t;

  // Response the engine makes itself
  typedef struct {
    tag_t            tag;
    status_e         status;
    longint unsigned serial;
    longint unsigned forwarded_before;
  } ada_ref_own_t;

  // Beat of the row server on its way to the host
  typedef struct {
    tenant_t         tid;
    data_t           data;
    bit              last;
    rsp_user_t       user;
    longint unsigned response;
  } ada_ref_beat_t;

  typedef struct {
    ada_err_e code;
    tag_t     tag;
    table_t   table_id;
    row_t     row;
  } ada_ref_event_t;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // A test keeps one model and tells it what happened at the engine's ports,
  // in the order it happened. Within one cycle, admissions go first, so that
  // a register write or state command in its access cycle applies to the
  // requests admitted after that cycle.
  //
  //   reset()                        reset of the engine, host and row server
  //   write_register(addr, data)     APB write in its wait cycle, returns PSLVERR
  //   state_done()                   STATE_STATUS.busy fell
  //   take_request(req)              host request handshake, returns the refusal
  //   take_payload_beat(tid, data)   host payload handshake, returns the refusal
  //   admit()                        pulse on host_req_credit_o
  //   grant_response_credit(tenant)  pulse on one bit of host_rsp_credit_i
  //   return_row_credits(req, pay)   pulses on row_req_credit_i, row_pay_credit_i
  //   row_response_beat(...)         row response handshake
  //
  // It checks the outputs with check_row_request, check_row_payload_beat,
  // check_host_response_beat and check_state_read, and counts mismatches in
  // errors. corrupt_word injects a store fault, state_word reads the store,
  // settle() says every admitted update has written its word, and idle(),
  // counter(), err_status(), err_row(), irq() and report() give the totals.
  class bzt_ada_ref_model;

    // Build
    int unsigned            state_rows;
    int unsigned            num_tenants;
    int unsigned            req_credit_start;
    int unsigned            pay_credit_start;

    // Registers as software wrote them
    bit                     enable;
    tenant_t                tenant;
    bit              [31:0] lr;
    bit              [31:0] eps;
    bit              [31:0] state_init;
    bit              [31:0] state_addr;
    bit              [31:0] state_wdata;
    bit              [ 1:0] irq_enable;
    bit              [ 1:0] irq_status;
    ada_ref_table_t         tables                      [     NumTables];

    // State store: known words, injected faults, and the values a READ may
    // return since the store last settled
    bit              [31:0] store[int unsigned];
    bit                     uncorrectable[int unsigned];
    bit                     correctable[int unsigned];
    bit              [31:0] history[int unsigned]                        [$];
    bit                     state_busy;
    bit                     fence;
    bit                     read_pending;
    bit              [31:0] read_window                 [             $];
    bit                     read_known;
    bit                     read_uncorrectable;
    bit                     read_corrected;

    // Upstream: requests taken, payload rows whole and the row being received
    req_t                   taken                       [             $];
    ada_row_t               ready_rows                  [             $];
    ada_row_t               partial_row;
    int                     partial_beats;
    bit                     dropping;

    // Downstream and responses
    ada_ref_fwd_t           forwards                    [             $];
    ada_ref_fwd_t           payloads                    [             $];
    int                     payload_beat;
    ada_ref_own_t           owns                        [             $];
    ada_ref_beat_t          host_beats                  [             $];
    bit                     tag_stepped                 [       1<<TagW];
    longint unsigned        admitted;
    longint unsigned        forwarded_admitted;
    longint unsigned        own_barrier;
    longint unsigned        forwarded_sent;
    longint unsigned        settled;
    longint unsigned        host_settled;
    bit                     row_in_response;
    longint unsigned        row_response_index;
    bit                     row_response_stray;
    bit                     host_in_response;
    int unsigned            req_credits;
    int unsigned            pay_credits;
    int unsigned            rsp_credits                 [     MaxTenants];

    // Counters, error events since the last clear, and the model's own count
    // of mismatches
    longint unsigned        counters                    [AdaNumCounters];
    longint unsigned        ecc_corrected;
    longint unsigned        err_count;
    ada_ref_event_t         events                      [             $];
    int unsigned            errors;
    longint unsigned        checked_requests;
    longint unsigned        checked_payloads;
    longint unsigned        checked_responses;

    function new(input int unsigned rows = MaxStateRows, input int unsigned tenants = MaxTenants,
                 input int unsigned req_start = AdaDefaultReqCredits,
                 input int unsigned pay_start = AdaDefaultPayCredits);
      state_rows = rows;
      num_tenants = tenants;
      req_credit_start = req_start;
      pay_credit_start = pay_start;
      errors = 0;
      reset();
    endfunction

    // A test of the model itself sets quiet to count mismatches it provokes
    bit quiet = 1'b0;

    function void error(input string message);
      errors++;
      if (!quiet && errors <= 40) $error("ada_ref: %s", message);
    endfunction

    // Engine, host and row server reset together. Every state word is unknown.
    function void reset();
      enable = 1'b0;
      tenant = '0;
      lr = '0;
      eps = '0;
      state_init = '0;
      state_addr = '0;
      state_wdata = '0;
      irq_enable = '0;
      irq_status = '0;
      foreach (tables[index]) tables[index] = '{1'b0, FMT_FP32, 0, 0};
      store.delete();
      uncorrectable.delete();
      correctable.delete();
      history.delete();
      state_busy = 1'b0;
      fence = 1'b0;
      read_pending = 1'b0;
      read_window.delete();
      taken.delete();
      ready_rows.delete();
      partial_beats = 0;
      dropping = 1'b0;
      forwards.delete();
      payloads.delete();
      payload_beat = 0;
      owns.delete();
      host_beats.delete();
      foreach (tag_stepped[index]) tag_stepped[index] = 1'b0;
      admitted = 0;
      forwarded_admitted = 0;
      own_barrier = 0;
      forwarded_sent = 0;
      settled = 0;
      host_settled = 0;
      row_in_response = 1'b0;
      host_in_response = 1'b0;
      req_credits = req_credit_start;
      pay_credits = pay_credit_start;
      foreach (rsp_credits[index]) rsp_credits[index] = 0;
      foreach (counters[index]) counters[index] = 0;
      ecc_corrected = 0;
      err_count = 0;
      events.delete();
    endfunction

    function void log_event(input ada_err_e code, input tag_t tag = '0, input table_t table_id = '0,
                            input row_t row = '0);
      events.push_back('{code, tag, table_id, row});
      if (err_count != 32'hFFFF_FFFF) err_count++;
      irq_status[AdaIrqError] = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // State store
    // -------------------------------------------------------------------------

    function void write_word(input int unsigned word, input bit [31:0] value);
      store[word] = value;
      uncorrectable.delete(word);
      correctable.delete(word);
      history[word] = '{value};
    endfunction

    // Every admitted update has made its state write, as after a fence or
    // when STATUS.idle has been read
    function void settle();
      foreach (history[word]) history[word] = '{store[word]};
    endfunction

    // Fault injected into a word: uncorrectable, or one bit in error
    function void corrupt_word(input int unsigned word, input bit is_uncorrectable);
      if (is_uncorrectable) uncorrectable[word] = 1'b1;
      else if (!uncorrectable.exists(word)) correctable[word] = 1'b1;
    endfunction

    // Value of a word after every admitted update; 0 when unknown or uncorrectable
    function bit state_word(input int unsigned word, output bit [31:0] value);
      value = store.exists(word) ? store[word] : '0;
      return store.exists(word) && !uncorrectable.exists(word);
    endfunction

    // Result of the last READ, when STATE_STATUS.busy has fallen
    function void check_state_read(input bit [31:0] rdata, input bit corrected,
                                   input bit is_uncorrectable);
      bit found;
      if (!read_pending) begin
        error("state read result with no READ issued");
        return;
      end
      read_pending = 1'b0;
      if (!read_known) return;
      if (read_uncorrectable) begin
        if (!is_uncorrectable)
          error($sformatf("READ of word %0d: uncorrectable not flagged", state_addr));
        return;
      end
      if (is_uncorrectable) error($sformatf("READ of word %0d: flagged uncorrectable", state_addr));
      if (read_window.size() == 1 && corrected !== read_corrected)
        error($sformatf(
              "READ of word %0d: corrected %0d, expected %0d", state_addr, corrected, read_corrected
              ));
      found = 1'b0;
      foreach (read_window[index]) if (read_window[index] == rdata) found = 1'b1;
      if (!found)
        error($sformatf(
              "READ of word %0d: %h is not the value after any prefix of its updates (%p)",
              state_addr,
              rdata,
              read_window
              ));
    endfunction

    // STATE_STATUS.busy fell
    function void state_done();
      if (!state_busy) error("state command ended with none busy");
      state_busy = 1'b0;
      fence = 1'b0;
      irq_status[AdaIrqStateDone] = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    // APB write in its wait cycle. Returns the expected PSLVERR.
    function bit write_register(input bit [11:0] addr, input bit [31:0] data,
                                input bit [3:0] strobes = 4'hF);
      bit [11:0] offset;
      if (strobes != 4'hF) return 1'b1;
      offset = {addr[11:2], 2'b00};

      // Table registers
      if (offset >= AdaRegTableBase && offset < AdaRegTableBase + NumTables * AdaTableStride) begin
        int table_id;
        bit [11:0] field;
        table_id = (offset - AdaRegTableBase) / AdaTableStride;
        field = (offset - AdaRegTableBase) % AdaTableStride;
        if (field == AdaRegTableCtrl) begin
          tables[table_id].adagrad = data[AdaTableCtrlAdagrad];
          tables[table_id].format  = format_e'(data[AdaTableCtrlFormat]);
        end else if (field == AdaRegTableStateBase) begin
          if (longint'(data[17:0]) + tables[table_id].rows > state_rows) return 1'b1;
          tables[table_id].base = data[17:0];
        end else if (field == AdaRegTableStateRows) begin
          if (longint'(tables[table_id].base) + data[18:0] > state_rows) return 1'b1;
          tables[table_id].rows = data[18:0];
        end
        return 1'b0;
      end

      // Counters, cleared by any write
      if (offset >= AdaRegCounterBase && offset < AdaRegCounterBase + AdaNumCounters * 4) begin
        counters[(offset-AdaRegCounterBase)/AdaCounterStride] = 0;
        return 1'b0;
      end

      case (offset)
        AdaRegId, AdaRegConfig, AdaRegStatus, AdaRegErrStatus, AdaRegErrRow, AdaRegErrCount,
            AdaRegStateRdata, AdaRegStateStatus:
        return 1'b1;
        AdaRegIrqStatus: irq_status &= ~data[AdaIrqBits-1:0];
        AdaRegIrqEnable: irq_enable = data[AdaIrqBits-1:0];
        AdaRegCtrl: enable = data[0];
        AdaRegTenant: begin
          if (!idle() || data[2:0] >= num_tenants) begin
            log_event(ADA_ERR_TENANT);
            return 1'b1;
          end
          // Each tenant keeps the response credits granted for it
          tenant = data[2:0];
        end
        AdaRegLr: lr = data;
        AdaRegEps: eps = data;
        AdaRegErrClear: begin
          events.delete();
          err_count = 0;
        end
        AdaRegStateCmd: return state_command(state_op_e'(data[1:0]), data[13:8]);
        AdaRegStateAddr: state_addr = data[17:0];
        AdaRegStateWdata: state_wdata = data;
        AdaRegStateInit: state_init = data;
        AdaRegEccCorrected: ecc_corrected = 0;
        default: ;
      endcase
      return 1'b0;
    endfunction

    // State command taken. INIT and WRITE are fences: the updates admitted
    // before have stepped, so the store settles and the command writes now.
    function bit state_command(input state_op_e op, input table_t table_id);
      if (state_busy || op == STATE_OP_NONE) return 1'b1;
      if (op != STATE_OP_INIT && state_addr >= state_rows) return 1'b1;
      state_busy = 1'b1;
      case (op)
        STATE_OP_INIT: begin
          settle();
          fence = 1'b1;
          for (
              int unsigned word = tables[table_id].base;
              word < tables[table_id].base + tables[table_id].rows;
              word++
          )
          write_word(word, state_init);
        end
        STATE_OP_WRITE: begin
          settle();
          fence = 1'b1;
          write_word(state_addr, state_wdata);
        end
        default: begin
          read_pending = 1'b1;
          read_known = store.exists(state_addr) || uncorrectable.exists(state_addr);
          read_uncorrectable = uncorrectable.exists(state_addr);
          read_corrected = correctable.exists(state_addr);
          read_window.delete();
          if (history.exists(state_addr)) read_window = history[state_addr];
        end
      endcase
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Host side
    // -------------------------------------------------------------------------

    // Request handshake. Returns the refusal, or ADA_ERR_NONE if taken.
    function ada_err_e take_request(input req_t req);
      if (req.tenant != tenant) begin
        log_event(ADA_ERR_REQ_TENANT, req.tag, req.table_id, req.row);
        return ADA_ERR_REQ_TENANT;
      end
      if (taken.size() >= AdaIntakeDepth) begin
        log_event(ADA_ERR_NO_CREDIT, req.tag, req.table_id, req.row);
        return ADA_ERR_NO_CREDIT;
      end
      taken.push_back(req);
      return ADA_ERR_NONE;
    endfunction

    function int rows_held();
      return ready_rows.size() + ((partial_beats > 0 && !dropping) ? 1 : 0);
    endfunction

    // Payload beat handshake. Returns the refusal logged at this beat.
    function ada_err_e take_payload_beat(input tenant_t tid, input data_t data);
      ada_err_e refusal;
      refusal = ADA_ERR_NONE;
      if (tid != tenant) begin
        log_event(ADA_ERR_PAY_TENANT);
        return ADA_ERR_PAY_TENANT;
      end
      if (partial_beats == 0) begin
        dropping = rows_held() >= AdaPendingRows;
        partial_row = '0;
        if (dropping) begin
          log_event(ADA_ERR_NO_PAY_CREDIT);
          refusal = ADA_ERR_NO_PAY_CREDIT;
        end
      end
      partial_row[partial_beats*DataW+:DataW] = data;
      partial_beats++;
      if (partial_beats == BeatsPerRow) begin
        if (!dropping) ready_rows.push_back(partial_row);
        partial_beats = 0;
        dropping = 1'b0;
      end
      return refusal;
    endfunction

    function void take_payload_row(input tenant_t tid, input ada_row_t row);
      for (int beat = 0; beat < BeatsPerRow; beat++)
      void'(take_payload_beat(tid, row[beat*DataW+:DataW]));
    endfunction

    function ada_kind_e kind_of(input req_t req);
      if (req.opcode == OP_LOOKUP) return ADA_KIND_LOOKUP;
      if (!tables[req.table_id].adagrad) return ADA_KIND_RAW;
      if (req.row >= tables[req.table_id].rows) return ADA_KIND_RANGE;
      return ADA_KIND_STEP;
    endfunction

    // Admission of the oldest request taken, at its credit pulse
    function ada_kind_e admit();
      req_t         req;
      ada_kind_e    kind;
      ada_row_t     grad;
      ada_ref_fwd_t forward;
      int unsigned  word;
      if (taken.size() == 0) begin
        error("request credit returned with no request taken");
        return ADA_KIND_LOOKUP;
      end
      req  = taken.pop_front();
      kind = kind_of(req);
      if (!enable) error($sformatf("tag %0d admitted while CTRL.enable is clear", req.tag));
      grad = '0;
      if (req.opcode == OP_UPDATE) begin
        if (ready_rows.size() == 0)
          error($sformatf("update tag %0d admitted before its payload row was whole", req.tag));
        else grad = ready_rows.pop_front();
        if (fence && tables[req.table_id].adagrad)
          error($sformatf(
                "update tag %0d of Adagrad table %0d admitted during a fence", req.tag, req.table_id
                ));
      end

      forward.req = req;
      forward.req.tenant = tenant;
      forward.kind = kind;
      forward.payload = grad;
      forward.payload_known = 1'b1;
      forward.serial = admitted++;
      forward.wait_settled = own_barrier;
      forward.what = $sformatf("tag %0d table %0d row %0d", req.tag, req.table_id, req.row);
      case (kind)
        ADA_KIND_RANGE: begin
          own_response(req.tag, ST_DECERR, forward.serial);
          log_event(ADA_ERR_STATE_RANGE, req.tag, req.table_id, req.row);
          return kind;
        end
        ADA_KIND_STEP: begin
          word = tables[req.table_id].base + req.row;
          if (uncorrectable.exists(word)) begin
            own_response(req.tag, ST_POISON, forward.serial);
            log_event(ADA_ERR_STATE_POISON, req.tag, req.table_id, req.row);
            return kind;
          end
          if (!store.exists(word)) begin
            error($sformatf(
                  "stepped update %s of state word %0d, which is unknown", forward.what, word));
            forward.payload_known = 1'b0;
          end else begin
            ada_step_t result;
            if (correctable.exists(word)) begin
              correctable.delete(word);
              if (ecc_corrected != 32'hFFFF_FFFF) ecc_corrected++;
            end
            result = ada_step(tables[req.table_id].format, store[word], lr, eps, grad);
            store[word] = result.m;
            history[word].push_back(result.m);
            forward.payload = result.payload;
            forward.what =
                $sformatf("%s (word %0d, m %h, k %h)", forward.what, word, result.m, result.k);
          end
        end
        default: ;
      endcase
      forwards.push_back(forward);
      forwarded_admitted++;
      return kind;
    endfunction

    function void own_response(input tag_t tag, input status_e status,
                               input longint unsigned serial);
      // Later requests wait until the responses ahead of this one are in
      owns.push_back('{tag, status, serial, forwarded_admitted});
      own_barrier = forwarded_admitted;
    endfunction

    // A pulse on any tenant's bit is counted for that tenant. A tenant of -1
    // is the one served.
    function void grant_response_credit(input int tenant_index = -1);
      int unsigned index;
      index = tenant_index < 0 ? int'(tenant) : tenant_index;
      if (index >= num_tenants) begin
        error($sformatf("response credit of tenant %0d, beyond the %0d built", index, num_tenants));
        return;
      end
      if (rsp_credits[index] < AdaRspCreditMax) rsp_credits[index]++;
    endfunction

    // Response credits of the tenant served, as STATUS reads them
    function int unsigned rsp_credits_held();
      return rsp_credits[tenant];
    endfunction

    // -------------------------------------------------------------------------
    // Row side
    // -------------------------------------------------------------------------

    // A credit returned beyond those spent is logged once for the cycle, and
    // the count stays at its start value
    function void return_row_credits(input int unsigned requests, input int unsigned rows);
      if (req_credits + requests > req_credit_start || pay_credits + rows > pay_credit_start)
        log_event(ADA_ERR_CREDIT_SURPLUS);
      req_credits = req_credits + requests > req_credit_start ? req_credit_start :
          req_credits + requests;
      pay_credits = pay_credits + rows > pay_credit_start ? pay_credit_start : pay_credits + rows;
    endfunction

    // Request accepted on the row request port
    function void check_row_request(input req_t req);
      ada_ref_fwd_t expected;
      if (forwards.size() == 0) begin
        error($sformatf(
              "row request tag %0d table %0d row %0d opcode %0d with none due",
              req.tag,
              req.table_id,
              req.row,
              req.opcode
              ));
        return;
      end
      expected = forwards.pop_front();
      checked_requests++;
      if (req !== expected.req)
        error($sformatf(
              {
                "row request %0d: expected tenant %0d %s opcode %0d, ",
                "seen tenant %0d tag %0d table %0d row %0d opcode %0d"
              },
              expected.serial,
              expected.req.tenant,
              expected.what,
              expected.req.opcode,
              req.tenant,
              req.tag,
              req.table_id,
              req.row,
              req.opcode
              ));
      if (settled < expected.wait_settled)
        error($sformatf(
              "row request %s sent before the responses ahead of an own response (%0d of %0d)",
              expected.what,
              settled,
              expected.wait_settled
              ));

      // Credits
      if (req_credits == 0)
        error($sformatf("row request %s without a request credit", expected.what));
      else req_credits--;
      if (rsp_credits[tenant] == 0)
        error($sformatf("row request %s without a response credit", expected.what));
      else rsp_credits[tenant]--;
      if (expected.req.opcode == OP_UPDATE) begin
        if (pay_credits == 0) error($sformatf("update %s without a payload credit", expected.what));
        else pay_credits--;
        payloads.push_back(expected);
      end

      tag_stepped[expected.req.tag] = expected.kind == ADA_KIND_STEP;
      case (expected.kind)
        ADA_KIND_LOOKUP: counters[ACTR_LOOKUPS]++;
        ADA_KIND_STEP: counters[ACTR_UPDATES]++;
        default: counters[ACTR_RAW_UPDATES]++;
      endcase
      forwarded_sent++;
    endfunction

    // Beat accepted on the row payload port
    function void check_row_payload_beat(input tenant_t tid, input data_t data, input bit last);
      if (payloads.size() == 0) begin
        error("row payload beat with no update sent");
        return;
      end
      if (tid != tenant) error($sformatf("payload of %s with TID %0d", payloads[0].what, tid));
      if (payloads[0].payload_known && data !== payloads[0].payload[payload_beat*DataW+:DataW])
        error($sformatf(
              "payload of %s beat %0d: expected %h seen %h",
              payloads[0].what,
              payload_beat,
              payloads[0].payload[payload_beat*DataW+:DataW],
              data
              ));
      if (last != (payload_beat == BeatsPerRow - 1))
        error($sformatf("payload of %s beat %0d: TLAST %0d", payloads[0].what, payload_beat, last));
      payload_beat++;
      if (payload_beat == BeatsPerRow) begin
        payload_beat = 0;
        checked_payloads++;
        void'(payloads.pop_front());
      end
    endfunction

    // Beat taken on the row response port. A response is settled at its last
    // beat. One that starts while none is owed is a stray: its beats are
    // dropped and it is logged once, at its last beat.
    function void row_response_beat(input tenant_t tid, input data_t data, input bit last,
                                    input rsp_user_t user);
      if (tid != tenant) return;
      if (!row_in_response) begin
        row_response_index = settled;
        row_response_stray = forwarded_sent == settled;
      end
      row_in_response = !last;
      if (row_response_stray) begin
        if (last) log_event(ADA_ERR_RSP_STRAY, user.tag);
        return;
      end
      host_beats.push_back('{tid, data, last, user, row_response_index});
      if (!last) return;
      settled++;
      if (user.status != ST_OKAY && tag_stepped[user.tag]) begin
        counters[ACTR_ROW_ERRORS]++;
        log_event(user.status == ST_POISON ? ADA_ERR_ROW_POISON : ADA_ERR_ROW_DECERR, user.tag);
      end
    endfunction

    // Beat on the host response port: the next beat of the row server's
    // responses, or the oldest own response once every response ahead of it
    // has passed
    function void check_host_response_beat(input tenant_t tid, input data_t data, input bit last,
                                           input rsp_user_t user);
      bit take_own;
      take_own = owns.size() > 0 && !host_in_response && host_settled >= owns[0].forwarded_before;
      checked_responses += last;

      if (take_own) begin
        ada_ref_own_t own;
        rsp_user_t expected_user;
        own = owns.pop_front();
        expected_user.tag = own.tag;
        expected_user.opcode = OP_UPDATE;
        expected_user.status = own.status;
        if (tid != tenant || data !== '0 || !last || user !== expected_user)
          error($sformatf(
                {
                  "host response: expected own response tag %0d status %0d, ",
                  "seen TID %0d TLAST %0d TUSER %h data %h"
                },
                own.tag,
                own.status,
                tid,
                last,
                user,
                data
                ));
        if (rsp_credits[tenant] == 0)
          error($sformatf("own response tag %0d without a response credit", own.tag));
        else rsp_credits[tenant]--;
        counters[ACTR_OWN_RSPS]++;
        return;
      end

      if (host_beats.size() == 0) begin
        error($sformatf("host response beat (TUSER %h, TLAST %0d) with none due", user, last));
        return;
      end
      if (tid !== host_beats[0].tid || data !== host_beats[0].data ||
          last !== host_beats[0].last || user !== host_beats[0].user)
        error($sformatf(
              {
                "host response: expected the row server's beat TID %0d TLAST %0d TUSER %h data %h, ",
                "seen TID %0d TLAST %0d TUSER %h data %h"
              },
              host_beats[0].tid,
              host_beats[0].last,
              host_beats[0].user,
              host_beats[0].data,
              tid,
              last,
              user,
              data
              ));
      if (host_beats[0].last) host_settled++;
      host_in_response = !host_beats[0].last;
      void'(host_beats.pop_front());
    endfunction

    // -------------------------------------------------------------------------
    // Totals
    // -------------------------------------------------------------------------

    // Nothing taken, admitted, owed or due, as STATUS.idle reads
    function bit idle();
      return taken.size() == 0 && ready_rows.size() == 0 && partial_beats == 0 &&
          forwards.size() == 0 && payloads.size() == 0 && owns.size() == 0 &&
          host_beats.size() == 0 && forwarded_sent == settled &&
          req_credits == req_credit_start && pay_credits == pay_credit_start;
    endfunction

    function longint unsigned counter(input ada_counter_e which);
      return counters[which];
    endfunction

    // ERR_STATUS and ERR_ROW when the events since the last clear came in
    // separate cycles
    function bit [31:0] err_status();
      if (events.size() == 0) return '0;
      return (32'(events[0].table_id) << AdaErrStatusTableLsb) |
          (32'(events[0].tag) << AdaErrStatusTagLsb) |
          (32'(events[0].code) << AdaErrStatusCodeLsb) |
          (32'(events.size() > 1) << AdaErrStatusOverflow) | 32'h1;
    endfunction

    function bit [31:0] err_row();
      return events.size() == 0 ? '0 : 32'(events[0].row);
    endfunction

    function bit irq();
      return |(irq_status & irq_enable);
    endfunction

    // Events since the last clear, one field at a time, because some
    // simulators cannot format a queue of structs with %p
    function string events_text();
      string text;
      text = "";
      foreach (events[index])
        text = {text, index > 0 ? ", " : "", $sformatf("%s tag %0d table %0d row %0d",
                                                       events[index].code.name(), events[index].tag,
                                                       events[index].table_id, events[index].row)};
      return {"{", text, "}"};
    endfunction

    function void report(input string name);
      $display(
          "%s: model checked %0d row requests, %0d payloads, %0d host responses, %0d mismatches",
          name, checked_requests, checked_payloads, checked_responses, errors);
      $display("%s: lookups %0d, stepped %0d, raw %0d, own responses %0d, row errors %0d", name,
               counters[ACTR_LOOKUPS], counters[ACTR_UPDATES], counters[ACTR_RAW_UPDATES],
               counters[ACTR_OWN_RSPS], counters[ACTR_ROW_ERRORS]);
      $display("%s: %0d error events", name, err_count);
    endfunction

  endclass

endpackage

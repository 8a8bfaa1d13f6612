// Row server with the cache's host protocol

module bzt_pool_server
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;
#(
    parameter int NumTenants = 8,
    parameter int NumSlots   = 128,
    parameter bit Training   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  tenant_t                   req_tenant_i,
    input  table_t                    req_table_i,
    input  row_t                      req_row_i,
    input  slot_id_t                  req_tag_i,
    input  logic                      req_opcode_i,
    output logic     [NumTenants-1:0] req_credit_o,

    input  logic                     pay_tvalid_i,
    output logic                     pay_tready_o,
    input  data_t                    pay_tdata_i,
    input  tenant_t                  pay_tid_i,
    input  logic                     pay_tlast_i,
    output logic    [NumTenants-1:0] pay_credit_o,

    output logic                       rsp_tvalid_o,
    input  logic                       rsp_tready_i,
    output data_t                      rsp_tdata_o,
    output tenant_t                    rsp_tid_o,
    output logic                       rsp_tlast_o,
    output rsp_user_t                  rsp_tuser_o,
    input  logic      [NumTenants-1:0] rsp_credit_i
);

  // Settings, changed by tests at any time
  int              latency_min = 20;
  int              latency_max = 400;
  int              credit_delay_min = 3;
  int              credit_delay_max = 3;
  int              issue_gap = 1;
  // Edges from the one that takes an update's last payload beat to the one that returns its credits.
  // At zero the credits pulse in the cycle after that beat.
  int              payload_credit_gap = 2;
  // Count the latency from the cycle of the request's credit return instead of from its acceptance
  bit              latency_from_credit;
  int              req_ready_percent = 100;
  int              pay_ready_percent = 100;
  int              poison_percent = 0;
  int              decerr_percent = 0;
  int              inject_percent = 0;
  int              force_inject = -1;
  int              force_length = 0;
  // No injected response while the engine's tenant may be changing
  bit              inject_hold;
  bit              decerr_table            [NumTables];
  bit              poison_row              [longint unsigned];
  format_e         table_format            [NumTables];

  // Delay of one request, added to the drawn latency, for tests that order responses
  int              extra_latency           [longint unsigned];
  // Latency of one request in place of the drawn one
  int              fixed_latency           [longint unsigned];
  // Edges from each request's credit return to its response's last beat, by serial, kept while the
  // latency counts from the credit return
  longint unsigned response_delay          [longint unsigned];

  // Measurements
  longint unsigned rsp_beats;
  longint unsigned rsp_first_cycle;
  longint unsigned rsp_last_cycle;
  longint unsigned pay_beats;
  longint unsigned pay_first_cycle;
  longint unsigned pay_last_cycle;
  longint unsigned last_response_end;
  longint unsigned requests_taken;
  longint unsigned answered_count;
  longint unsigned injected                [        4];
  int unsigned     max_outstanding;
  int unsigned     max_credits_held;

  // Row memory, by key
  pool_row_t       mem                     [longint unsigned];

  function automatic pool_row_t peek_row(input table_t table_id, input row_t row);
    longint unsigned key;
    key = key_of(table_id, row);
    return mem.exists(key) ? mem[key] : default_row(table_id, row);
  endfunction

  function automatic void set_row(input table_t table_id, input row_t row, input pool_row_t value);
    mem[key_of(table_id, row)] = value;
  endfunction

  typedef struct {
    longint unsigned serial;
    longint unsigned handle;
    tenant_t         tenant;
    table_t          table_id;
    row_t            row;
    slot_id_t        tag;
    opcode_e         opcode;
    status_e         status;
    longint unsigned accept_cycle;
    longint unsigned issue_cycle;
    longint unsigned ready_cycle;
    longint unsigned credit_cycle;
    pool_row_t       data;
  } srv_req_t;

  typedef struct {
    pool_row_t       data;
    longint unsigned done_cycle;
  } srv_payload_t;

  // Injected responses
  typedef enum int {
    INJECT_TAG = 0,
    INJECT_OPCODE = 1,
    INJECT_LENGTH = 2,
    INJECT_TENANT = 3
  } inject_e;

  srv_req_t        queue               [NumTenants] [$];
  srv_req_t        done                [         $];
  srv_payload_t    payloads            [NumTenants] [$];
  pool_row_t       pay_row             [NumTenants];
  int              pay_beat            [NumTenants];
  int              pay_rows_held       [NumTenants];
  int              pay_started         [NumTenants];
  int              updates_taken       [NumTenants];
  int              credits_held        [NumTenants];
  int              credits_pending     [NumTenants];
  longint unsigned serial;
  longint unsigned last_issue;
  longint unsigned now;
  int              cycles_out_of_reset;

  // Responses sent, newest last, for injected responses that name an answered tag
  srv_req_t        answered            [         $];

  // Beats that a test places on the response port as they are, between the server's own responses. A
  // beat with hold set stays until it is taken, and one without it for one cycle only.
  typedef struct {
    tenant_t   tenant;
    rsp_user_t user;
    bit        last;
    data_t     data;
    bit        hold;
  } raw_beat_t;

  raw_beat_t       raw_beats           [         $];
  bit              raw_sending;
  longint unsigned raw_taken;

  // Response being sent
  bit              sending;
  bit              sending_injected;
  srv_req_t        current;
  int              current_beat;
  int              current_length;
  bit              current_opcode;
  tenant_t         current_tenant;

  function automatic srv_req_t blank_request();
    srv_req_t request;
    request.serial = 0;
    request.handle = 0;
    request.tenant = '0;
    request.table_id = '0;
    request.row = '0;
    request.tag = '0;
    request.opcode = OP_LOOKUP;
    request.status = ST_OKAY;
    request.accept_cycle = 0;
    request.issue_cycle = 0;
    request.ready_cycle = 0;
    request.credit_cycle = 0;
    request.data = '0;
    return request;
  endfunction

  function automatic int draw(input int low, input int high);
    return high > low ? $urandom_range(low, high) : low;
  endfunction

  function automatic bit chance(input int percent);
    return percent > 0 && $urandom_range(1, 100) <= percent;
  endfunction

  // Oldest response not yet started, so that responses to one row leave in order
  function automatic bit first_of_row(input int index);
    for (int other = 0; other < index; other++) begin
      if (done[other].tenant == done[index].tenant && done[other].table_id == done[index].table_id &&
          done[other].row == done[index].row) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Request taken
  task automatic take_request();
    srv_req_t request;
    int tenant;
    tenant = int'(req_tenant_i);
    requests_taken++;
    if (tenant >= NumTenants) begin
      fail($sformatf("server: request for tenant %0d", tenant));
      return;
    end
    if (queue[tenant].size() >= int'(ReqQueueDepth)) begin
      fail($sformatf(
           "server: request of tenant %0d tag %0d without a request credit", tenant, req_tag_i));
    end
    if (int'(req_tag_i) >= NumSlots)
      fail($sformatf("server: request tag %0d not below %0d", req_tag_i, NumSlots));
    if (!Training && req_opcode_i) fail("server: update request from the inference top");
    request = blank_request();
    request.serial = serial++;
    request.tenant = tenant_t'(tenant);
    request.table_id = req_table_i;
    request.row = req_row_i;
    request.tag = req_tag_i;
    request.opcode = opcode_e'(req_opcode_i);
    request.accept_cycle = now;
    request.issue_cycle = now + longint'(draw(credit_delay_min, credit_delay_max));
    request.status = ST_OKAY;
    if (decerr_table[req_table_i] || chance(decerr_percent)) request.status = ST_DECERR;
    else if (poison_row.exists(key_of(req_table_i, req_row_i)) || chance(poison_percent))
      request.status = ST_POISON;
    if (pool_ref != null) begin
      request.handle = pool_ref.request(request.tenant, request.table_id, request.row, request.tag,
                                        request.opcode);
    end
    if (request.opcode == OP_UPDATE) updates_taken[tenant]++;
    queue[tenant].push_back(request);
  endtask

  // Payload beat taken
  task automatic take_payload();
    int tenant;
    tenant = int'(pay_tid_i);
    pay_beats++;
    if (pay_beats == 1) pay_first_cycle = now;
    pay_last_cycle = now;
    if (!Training) fail("server: payload beat from the inference top");
    if (tenant >= NumTenants) begin
      fail($sformatf("server: payload beat for tenant %0d", tenant));
      return;
    end
    if (pool_ref != null) pool_ref.payload(pay_tid_i, pay_tdata_i, pay_tlast_i);
    if (pay_beat[tenant] == 0) begin
      if (pay_rows_held[tenant] >= int'(PayloadRows)) begin
        fail($sformatf("server: payload of tenant %0d without a payload credit", tenant));
      end
      if (pay_started[tenant] >= updates_taken[tenant]) begin
        fail($sformatf(
             "server: payload of tenant %0d starts before its update request was taken", tenant));
      end
      pay_rows_held[tenant]++;
      pay_started[tenant]++;
    end
    pay_row[tenant][pay_beat[tenant]*DataW+:DataW] = pay_tdata_i;
    if (pay_tlast_i != (pay_beat[tenant] == BeatsPerRow - 1)) begin
      fail($sformatf(
           "server: payload beat %0d of tenant %0d with TLAST %0d",
           pay_beat[tenant],
           tenant,
           pay_tlast_i
           ));
    end
    pay_beat[tenant]++;
    if (pay_beat[tenant] == BeatsPerRow) begin
      srv_payload_t complete;
      complete.data = pay_row[tenant];
      complete.done_cycle = now;
      payloads[tenant].push_back(complete);
      pay_beat[tenant] = 0;
    end
  endtask

  // Issue the head of one tenant's queue, as the cache does once its payload is in
  task automatic issue(output logic [NumTenants-1:0] req_credit,
                       output logic [NumTenants-1:0] pay_credit);
    req_credit = '0;
    pay_credit = '0;
    if (now < last_issue + longint'(issue_gap)) return;
    for (int step = 0; step < NumTenants; step++) begin
      int tenant;
      srv_req_t request;
      tenant = (int'(now) + step) % NumTenants;
      if (queue[tenant].size() == 0) continue;
      request = queue[tenant][0];
      if (now < request.issue_cycle) continue;
      if (request.opcode == OP_UPDATE &&
          (payloads[tenant].size() == 0 ||
           now < payloads[tenant][0].done_cycle + longint'(payload_credit_gap))) begin
        continue;
      end
      void'(queue[tenant].pop_front());
      req_credit[tenant] = 1'b1;
      last_issue = now;
      if (request.opcode == OP_UPDATE) begin
        srv_payload_t payload;
        payload = payloads[tenant].pop_front();
        pay_credit[tenant] = 1'b1;
        pay_rows_held[tenant]--;
        if (request.status == ST_OKAY) begin
          set_row(
              request.table_id, request.row, row_add(
              table_format[request.table_id], peek_row(request.table_id, request.row), payload.data
              ));
        end
        request.data = '0;
      end else begin
        request.data = request.status == ST_DECERR ? '0 : peek_row(request.table_id, request.row);
      end
      if (pool_ref != null)
        pool_ref.execute(request.handle, request.status, table_format[request.table_id]);
      request.credit_cycle = now;
      request.ready_cycle = latency_from_credit ? now : request.accept_cycle;
      request.ready_cycle += longint'(fixed_latency.exists(request.serial) ?
                                      fixed_latency[request.serial] : draw(latency_min, latency_max));
      if (extra_latency.exists(request.serial))
        request.ready_cycle += longint'(extra_latency[request.serial]);
      if (request.ready_cycle <= now) request.ready_cycle = now + 1;
      done.push_back(request);
      break;
    end
  endtask

  // Outstanding request of the engine's tenant with no response started, or -1
  function automatic int outstanding_index(input tenant_t tenant);
    int candidates[$];
    foreach (done[index]) if (done[index].tenant == tenant) candidates.push_back(index);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // Start an injected response that the engine must drop or ignore
  function automatic bit start_injected(input tenant_t tenant);
    int choice;
    int index;
    if (inject_hold) return 1'b0;
    choice = force_inject >= 0 ? force_inject : $urandom_range(0, 3);
    current = blank_request();
    current.tenant = tenant;
    current.status = ST_OKAY;
    case (inject_e'(choice))
      INJECT_TAG: begin
        // A tag answered after the oldest request still waiting cannot be reused before that one is answered
        longint unsigned oldest;
        int picks[$];
        oldest = ~64'd0;
        foreach (done[other])
        if (done[other].tenant == tenant && done[other].serial < oldest)
          oldest = done[other].serial;
        foreach (queue[tenant][other])
        if (queue[tenant][other].serial < oldest) oldest = queue[tenant][other].serial;
        foreach (answered[other])
        if (answered[other].tenant == tenant && answered[other].serial > oldest)
          picks.push_back(other);
        if (oldest == ~64'd0 || picks.size() == 0) return 1'b0;
        index = picks[$urandom_range(0, picks.size()-1)];
        current.tag = answered[index].tag;
        current_opcode = answered[index].opcode;
        current_length = answered[index].opcode == OP_LOOKUP ? BeatsPerRow : 1;
        if (pool_ref != null) pool_ref.error_event(POOL_ERR_RSP_TAG, current.tag, '0, '0, '0);
      end
      INJECT_OPCODE: begin
        index = outstanding_index(tenant);
        if (index < 0) return 1'b0;
        current.tag = done[index].tag;
        current_opcode = !done[index].opcode;
        current_length = current_opcode == OP_LOOKUP ? BeatsPerRow : 1;
        if (pool_ref != null) pool_ref.error_event(POOL_ERR_RSP_OPCODE, current.tag, '0, '0, '0);
      end
      INJECT_LENGTH: begin
        index = outstanding_index(tenant);
        if (index < 0) return 1'b0;
        current.tag = done[index].tag;
        current_opcode = done[index].opcode;
        if (done[index].opcode == OP_LOOKUP)
          current_length = $urandom_range(0, 1) ? $urandom_range(1, 3) : 5;
        else current_length = 2;
        if (force_length > 0) current_length = force_length;
        if (pool_ref != null) pool_ref.error_event(POOL_ERR_RSP_LENGTH, current.tag, '0, '0, '0);
      end
      default: begin
        if (NumTenants < 2) return 1'b0;
        current.tenant = tenant_t'((int'(tenant) + $urandom_range(1, NumTenants - 1)) % NumTenants);
        current.tag = slot_id_t'($urandom_range(0, NumSlots - 1));
        current_opcode = Training ? $urandom_range(0, 1) : 1'b0;
        current_length = current_opcode == OP_LOOKUP ? BeatsPerRow : 1;
      end
    endcase
    current.data = {$urandom(), $urandom(), $urandom(), $urandom()};
    injected[choice]++;
    return 1'b1;
  endfunction

  // Pick the next response: a completed one of a tenant that holds a credit, oldest completion first
  function automatic bit start_response();
    int pick;
    longint unsigned best;
    pick = -1;
    best = ~64'd0;
    foreach (done[index]) begin
      if (done[index].ready_cycle <= now && done[index].ready_cycle < best &&
          credits_held[done[index].tenant] > 0 && first_of_row(
              index
          )) begin
        best = done[index].ready_cycle;
        pick = index;
      end
    end
    if (pick < 0) return 1'b0;
    current = done[pick];
    done.delete(pick);
    credits_held[current.tenant]--;
    current_opcode = current.opcode;
    current_length = current.opcode == OP_LOOKUP ? BeatsPerRow : 1;
    return 1'b1;
  endfunction

  // Status 3 stands for DECERR on some responses, and other beats than the last carry any status
  task automatic present_beat();
    status_e status;
    status = current.status;
    if (status == ST_DECERR && current.serial[0]) status = status_e'(2'd3);
    rsp_tvalid_o <= 1'b1;
    rsp_tdata_o <= current_beat < BeatsPerRow && current_opcode == OP_LOOKUP ?
                   current.data[current_beat*DataW+:DataW] : '0;
    rsp_tid_o <= current.tenant;
    rsp_tlast_o <= current_beat == current_length - 1;
    rsp_tuser_o <= '{
        tag: current.tag,
        opcode: opcode_e'(current_opcode),
        status: current_beat == current_length - 1 ? status : status_e'($urandom_range(0, 3))
    };
  endtask

  // Present the first raw beat now. A test calls this as reset is released, so that the beat is on the
  // port in the first cycle after reset.
  task automatic present_raw_now();
    if (raw_beats.size() == 0) return;
    raw_sending  = 1'b1;
    rsp_tvalid_o = 1'b1;
    rsp_tdata_o  = raw_beats[0].data;
    rsp_tid_o    = raw_beats[0].tenant;
    rsp_tlast_o  = raw_beats[0].last;
    rsp_tuser_o  = raw_beats[0].user;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      req_credit_o <= '0;
      pay_tready_o <= 1'b0;
      pay_credit_o <= '0;
      rsp_tvalid_o <= 1'b0;
      rsp_tdata_o <= '0;
      rsp_tid_o <= '0;
      rsp_tlast_o <= 1'b0;
      rsp_tuser_o <= '0;
      foreach (queue[tenant]) queue[tenant].delete();
      foreach (payloads[tenant]) payloads[tenant].delete();
      done.delete();
      answered.delete();
      pay_beat = '{default: 0};
      pay_rows_held = '{default: 0};
      pay_started = '{default: 0};
      updates_taken = '{default: 0};
      credits_held = '{default: 0};
      credits_pending = '{default: 0};
      sending = 1'b0;
      raw_sending = 1'b0;
      last_issue = 0;
      cycles_out_of_reset = 0;
    end else begin
      logic [NumTenants-1:0] req_credit, pay_credit;
      int outstanding;
      bit port_held, own_taken;
      now++;
      cycles_out_of_reset++;

      // Take the transfers of this edge. The payload goes first, so that a payload that starts in the
      // cycle in which its update is taken is seen to start before it.
      if (pay_tvalid_i && pay_tready_o) take_payload();
      if (req_valid_i && req_ready_o) take_request();

      // Response credits count from the cycle after their pulse
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        credits_held[tenant] += credits_pending[tenant];
        credits_pending[tenant] = rsp_credit_i[tenant];
        if (credits_held[tenant] > 255) credits_held[tenant] = 255;
      end
      outstanding = 0;
      foreach (done[index]) outstanding++;
      foreach (queue[tenant]) outstanding += queue[tenant].size();
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      foreach (credits_held[tenant]) begin
        if (credits_held[tenant] + credits_pending[tenant] > int'(max_credits_held)) begin
          max_credits_held = credits_held[tenant] + credits_pending[tenant];
        end
        if (credits_held[tenant] + credits_pending[tenant] > NumSlots) begin
          fail($sformatf(
               "server: %0d response credits of tenant %0d granted and unspent, over %0d",
               credits_held[tenant] + credits_pending[tenant],
               tenant,
               NumSlots
               ));
        end
      end

      // Raw beats end when taken, or after one cycle without hold
      port_held = rsp_tvalid_o && !rsp_tready_i;
      own_taken = rsp_tvalid_o && rsp_tready_i && !raw_sending;
      if (raw_sending) begin
        if (rsp_tvalid_o && rsp_tready_i) raw_taken++;
        if (!port_held || !raw_beats[0].hold) begin
          void'(raw_beats.pop_front());
          raw_sending = 1'b0;
          port_held = 1'b0;
        end
      end

      // Response beats
      if (own_taken) begin
        rsp_beats++;
        if (rsp_beats == 1) rsp_first_cycle = now;
        rsp_last_cycle = now;
        current_beat++;
        if (current_beat == current_length) begin
          sending = 1'b0;
          if (!sending_injected) begin
            last_response_end = now;
            if (latency_from_credit) response_delay[current.serial] = now - current.credit_cycle;
            answered.push_back(current);
            answered_count++;
            if (answered.size() > 4 * NumSlots) void'(answered.pop_front());
          end
        end
      end
      if (raw_sending) begin
        // The raw beat stays on the port
      end else if (!sending && raw_beats.size() > 0) begin
        raw_sending  = 1'b1;
        rsp_tvalid_o <= 1'b1;
        rsp_tdata_o  <= raw_beats[0].data;
        rsp_tid_o    <= raw_beats[0].tenant;
        rsp_tlast_o  <= raw_beats[0].last;
        rsp_tuser_o  <= raw_beats[0].user;
      end else if (!sending) begin
        sending_injected = 1'b0;
        if ((force_inject >= 0 || chance(
                inject_percent
            )) && pool_ref != null && start_injected(
                pool_ref.tenant
            )) begin
          force_inject = -1;
          sending = 1'b1;
          sending_injected = 1'b1;
        end else if (start_response()) begin
          sending = 1'b1;
        end
        current_beat = 0;
      end
      if (!raw_sending) begin
        if (sending && !port_held) present_beat();
        else if (!sending) rsp_tvalid_o <= 1'b0;
      end

      // Issue and credit returns
      issue(req_credit, pay_credit);
      req_credit_o <= req_credit;
      pay_credit_o <= Training ? pay_credit : '0;

      req_ready_o  <= chance(req_ready_percent);
      pay_tready_o <= Training && cycles_out_of_reset > 0 && chance(pay_ready_percent);
    end
  end

endmodule

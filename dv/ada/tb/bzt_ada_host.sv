// Host model of the Adagrad engine

module bzt_ada_host
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;
#(
    parameter int NumTenants = 8
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                     req_valid_o,
    output tenant_t                  req_tenant_o,
    output table_t                   req_table_o,
    output row_t                     req_row_o,
    output tag_t                     req_tag_o,
    output logic                     req_opcode_o,
    input  logic    [NumTenants-1:0] req_credit_i,

    output logic                     pay_tvalid_o,
    input  logic                     pay_tready_i,
    output data_t                    pay_tdata_o,
    output tenant_t                  pay_tid_o,
    output logic                     pay_tlast_o,
    input  logic    [NumTenants-1:0] pay_credit_i,

    input  logic                       rsp_tvalid_i,
    output logic                       rsp_tready_o,
    input  data_t                      rsp_tdata_i,
    input  tenant_t                    rsp_tid_i,
    input  logic                       rsp_tlast_i,
    input  rsp_user_t                  rsp_tuser_i,
    output logic      [NumTenants-1:0] rsp_credit_o
);

  localparam int NumTags = 1 << TagW;

  // Settings, changed by tests at any time
  int              tenant = 0;
  int              request_percent = 100;
  int              payload_percent = 100;
  int              ready_percent = 100;
  int              credit_percent = 100;
  int              credit_limit = 128;
  // Payload rows that may be queued ahead of their update requests, and the
  // largest random wait before the first beat of a row
  int              payload_ahead = 0;
  int              payload_delay = 0;
  bit              paused;

  // Work
  ada_host_item_t  items                [$];
  ada_host_row_t   rows                 [$];

  // Credits held, and response credits granted and not yet spent for the
  // tenant served; those of the other tenants are kept for a later switch
  int              request_credits;
  int              payload_credits;
  int              granted;
  int              granted_kept         [NumTenants];
  // Response credits that a test asks for, per tenant, sent one a cycle
  int              grants_asked         [NumTenants];

  // Requests sent and not answered, by tag
  typedef struct {
    bit              busy;
    table_t          table_id;
    row_t            row;
    opcode_e         opcode;
    longint unsigned serial;
  } outstanding_t;

  outstanding_t    outstanding          [NumTags];
  int              outstanding_count;
  int              tag_next;
  longint unsigned serial;
  int              early_rows;
  int              pay_beat;

  // Response being received
  int              rsp_beats;
  tag_t            rsp_tag;
  opcode_e         rsp_opcode;
  tenant_t         rsp_tid;

  // Measurements
  longint unsigned requests_sent;
  longint unsigned rows_sent;
  longint unsigned responses;
  longint unsigned responses_by_status  [4];
  int unsigned     max_outstanding;

  function automatic bit chance(input int percent);
    return percent >= 100 || (percent > 0 && $urandom_range(1, 100) <= percent);
  endfunction

  function automatic void clear();
    items.delete();
    rows.delete();
    foreach (outstanding[tag]) outstanding[tag].busy = 1'b0;
    outstanding_count = 0;
    early_rows = 0;
    pay_beat = 0;
    rsp_beats = 0;
    request_credits = ReqQueueDepth;
    payload_credits = PayloadRows;
    granted = 0;
    foreach (granted_kept[index]) granted_kept[index] = 0;
    foreach (grants_asked[index]) grants_asked[index] = 0;
  endfunction

  // Tenant changed while the engine was idle: every request and payload
  // credit is back, and the response credits granted for each tenant stay
  // with it
  function automatic void set_tenant(input int value);
    if (outstanding_count != 0 || rows.size() != 0)
      fail($sformatf("host: tenant changed with %0d requests outstanding", outstanding_count));
    granted_kept[tenant] = granted;
    tenant = value;
    request_credits = ReqQueueDepth;
    payload_credits = PayloadRows;
    granted = granted_kept[tenant];
  endfunction

  // Response credits granted and not yet spent for any tenant
  function automatic int granted_for(input int tenant_index);
    return tenant_index == tenant ? granted : granted_kept[tenant_index];
  endfunction

  // Grant count response credits for a tenant, served or not
  function automatic void grant_for(input int tenant_index, input int count);
    grants_asked[tenant_index] += count;
  endfunction

  function automatic bit grants_pending();
    foreach (grants_asked[index]) if (grants_asked[index] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit busy();
    return items.size() > 0 || rows.size() > 0 || outstanding_count > 0 || req_valid_o ||
        pay_tvalid_o;
  endfunction

  function automatic int free_tag();
    for (int step = 0; step < NumTags; step++) begin
      int tag;
      tag = (tag_next + step) % NumTags;
      if (!outstanding[tag].busy) return tag;
    end
    return -1;
  endfunction

  function automatic bit own(input ada_host_item_t item);
    return item.tenant < 0 || item.tenant == tenant;
  endfunction

  function automatic bit can_present(input ada_host_item_t item);
    if (!own(item)) return 1'b1;
    if (!item.beyond_credit && request_credits <= 0) return 1'b0;
    return outstanding_count < NumTags;
  endfunction

  function automatic void queue_row(input ada_tb_row_t data, input tenant_t tid, input bit stray);
    ada_host_row_t row;
    row.data = data;
    row.tid = tid;
    row.stray = stray;
    row.release_cycle = cycle + longint'(payload_delay > 0 ? $urandom_range(0, payload_delay) : 0);
    rows.push_back(row);
  endfunction

  // Present one request now, and queue its payload unless it went ahead
  function automatic void present(input ada_host_item_t item);
    int tag;
    req_valid_o  <= 1'b1;
    req_table_o  <= item.table_id;
    req_row_o    <= item.row;
    req_opcode_o <= item.opcode;
    if (!own(item)) begin
      req_tenant_o <= tenant_t'(item.tenant);
      req_tag_o <= tag_t'($urandom());
      return;
    end
    tag = free_tag();
    tag_next = (tag + 1) % NumTags;
    req_tenant_o <= tenant_t'(tenant);
    req_tag_o <= tag_t'(tag);
    outstanding[tag] = '{1'b1, item.table_id, item.row, item.opcode, serial++};
    outstanding_count++;
    if (outstanding_count > int'(max_outstanding)) max_outstanding = outstanding_count;
    request_credits--;
    requests_sent++;
    if (item.opcode == OP_UPDATE && !item.beyond_credit) begin
      if (item.payload_queued) early_rows--;
      else queue_row(item.payload, tenant_t'(tenant), 1'b0);
    end
  endfunction

  // Present the head request in this cycle, when a test places it by hand
  function automatic void present_head();
    if (items.size() == 0) begin
      fail("host: no request to present");
      return;
    end
    present(items.pop_front());
  endfunction

  // The engine refused a request of this tenant: no credit and no response will come
  function automatic void refused(input req_t req);
    if (int'(req.tenant) != tenant || !outstanding[req.tag].busy) return;
    outstanding[req.tag].busy = 1'b0;
    outstanding_count--;
    request_credits++;
  endfunction

  // Queue payloads of the next updates ahead of their requests
  function automatic void queue_early();
    if (early_rows >= payload_ahead) return;
    foreach (items[index]) begin
      if (own(items[index]) && items[index].opcode == OP_UPDATE && !items[index].beyond_credit &&
          !items[index].payload_queued) begin
        items[index].payload_queued = 1'b1;
        queue_row(items[index].payload, tenant_t'(tenant), 1'b0);
        early_rows++;
        return;
      end
    end
  endfunction

  // Offer the first payload beat in this cycle, when a test places it by hand
  function automatic void offer_row_now();
    if (rows.size() == 0 || pay_beat != 0) return;
    pay_tvalid_o <= 1'b1;
    pay_tdata_o  <= rows[0].data[DataW-1:0];
    pay_tid_o    <= rows[0].tid;
    pay_tlast_o  <= 1'b0;
  endfunction

  // Grant one response credit in this cycle
  function automatic void grant_now();
    rsp_credit_o <= NumTenants'(1) << tenant;
    granted++;
  endfunction

  // A whole response: its request must be outstanding and the oldest of its row
  function automatic void response_done(input status_e status);
    outstanding_t request;
    responses++;
    responses_by_status[status]++;
    if (int'(rsp_tid) != tenant) begin
      fail($sformatf("host: response of tenant %0d, the engine serves %0d", rsp_tid, tenant));
      return;
    end
    request = outstanding[rsp_tag];
    if (!request.busy) begin
      fail($sformatf("host: response tag %0d with no request outstanding", rsp_tag));
      return;
    end
    if (rsp_opcode != request.opcode)
      fail($sformatf("host: response tag %0d has opcode %0d, the request %0d", rsp_tag, rsp_opcode,
                     request.opcode));
    if (rsp_beats != (request.opcode == OP_LOOKUP ? BeatsPerRow : 1))
      fail($sformatf("host: response tag %0d of %0d beats", rsp_tag, rsp_beats));
    foreach (outstanding[other]) begin
      if (outstanding[other].busy && outstanding[other].table_id == request.table_id &&
          outstanding[other].row == request.row && outstanding[other].serial < request.serial) begin
        fail($sformatf(
             "host: response tag %0d (table %0d row %0d) overtakes tag %0d, sent before it to that row",
             rsp_tag, request.table_id, request.row, other));
      end
    end
    outstanding[rsp_tag].busy = 1'b0;
    outstanding_count--;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o  <= 1'b0;
      req_tenant_o <= '0;
      req_table_o  <= '0;
      req_row_o    <= '0;
      req_tag_o    <= '0;
      req_opcode_o <= 1'b0;
      pay_tvalid_o <= 1'b0;
      pay_tdata_o  <= '0;
      pay_tid_o    <= '0;
      pay_tlast_o  <= 1'b0;
      rsp_tready_o <= 1'b0;
      rsp_credit_o <= '0;
      foreach (outstanding[tag]) outstanding[tag].busy = 1'b0;
      outstanding_count = 0;
      early_rows = 0;
      pay_beat = 0;
      rsp_beats = 0;
      request_credits = ReqQueueDepth;
      payload_credits = PayloadRows;
      granted = 0;
      foreach (granted_kept[index]) granted_kept[index] = 0;
      foreach (grants_asked[index]) grants_asked[index] = 0;
    end else begin
      // Credits returned, at the engine's tenant only
      if (req_credit_i[tenant]) request_credits++;
      if (pay_credit_i[tenant]) payload_credits++;
      if (request_credits > int'(ReqQueueDepth))
        fail($sformatf("host: request credits over %0d", ReqQueueDepth));
      if (payload_credits > int'(PayloadRows))
        fail($sformatf("host: payload credits over %0d", PayloadRows));

      // Response beats. A response spends a credit at its first beat.
      if (rsp_tvalid_i && rsp_tready_o) begin
        if (rsp_beats == 0) begin
          if (granted <= 0) fail("host: response started without a response credit");
          else granted--;
          rsp_tag = rsp_tuser_i.tag;
          rsp_opcode = rsp_tuser_i.opcode;
          rsp_tid = rsp_tid_i;
        end else if (rsp_tuser_i.tag != rsp_tag || rsp_tid_i != rsp_tid) begin
          fail($sformatf("host: response tag %0d interleaved with tag %0d", rsp_tag,
                         rsp_tuser_i.tag));
        end
        rsp_beats++;
        if (rsp_tlast_i) begin
          response_done(rsp_tuser_i.status);
          rsp_beats = 0;
        end else if (rsp_beats > BeatsPerRow) begin
          fail($sformatf("host: response tag %0d longer than a row", rsp_tag));
        end
      end

      // Payload beats
      if (pay_tvalid_o && pay_tready_i) begin
        if (pay_beat == 0 && !rows[0].stray) payload_credits--;
        pay_beat++;
        if (pay_beat == BeatsPerRow) begin
          pay_beat = 0;
          void'(rows.pop_front());
          rows_sent++;
        end
      end
      if (!pay_tvalid_o || pay_tready_i) begin
        pay_tvalid_o <= 1'b0;
        if (rows.size() > 0 &&
            (pay_beat > 0 || ((rows[0].stray || payload_credits > 0) && rows[0].release_cycle <= cycle)) &&
            chance(payload_percent)) begin
          pay_tvalid_o <= 1'b1;
          pay_tdata_o  <= rows[0].data[pay_beat*DataW+:DataW];
          pay_tid_o    <= rows[0].tid;
          pay_tlast_o  <= pay_beat == BeatsPerRow - 1;
        end
      end

      // Requests, one a cycle, each presented for one cycle as to the cache
      req_valid_o <= 1'b0;
      if (!paused && items.size() > 0) begin
        if (items[0].gap > 0) items[0].gap--;
        else if (can_present(items[0]) && chance(request_percent)) present(items.pop_front());
      end
      queue_early();

      // Response ready and credits, the tenant served at random and any
      // tenant on request
      begin
        logic [NumTenants-1:0] grants;
        grants = '0;
        if (granted < credit_limit && chance(credit_percent)) begin
          grants[tenant] = 1'b1;
          granted++;
        end
        for (int index = 0; index < NumTenants; index++) begin
          if (grants_asked[index] == 0 || grants[index]) continue;
          grants[index] = 1'b1;
          grants_asked[index]--;
          if (index == tenant) granted++;
          else granted_kept[index]++;
        end
        rsp_tready_o <= chance(ready_percent);
        rsp_credit_o <= grants;
      end
    end
  end

endmodule

// Host side of the request, payload and response ports

module bzt_host_port
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
#(
  parameter int NumTenants = 8,
  parameter bit Training = 1'b1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  output logic                  req_valid_i,
  output tenant_t               req_tenant_i,
  output table_t                req_table_i,
  output row_t                  req_row_i,
  output tag_t                  req_tag_i,
  output logic                  req_opcode_i,
  input  logic [NumTenants-1:0] req_credit_o,

  output logic                  pay_tvalid_i,
  input  logic                  pay_tready_o,
  output data_t                 pay_tdata_i,
  output tenant_t               pay_tid_i,
  output logic                  pay_tlast_i,
  input  logic [NumTenants-1:0] pay_credit_o,

  input  logic                  rsp_tvalid_o,
  output logic                  rsp_tready_i,
  input  data_t                 rsp_tdata_o,
  input  tenant_t               rsp_tid_o,
  input  logic                  rsp_tlast_o,
  input  rsp_user_t             rsp_tuser_o,
  output logic [NumTenants-1:0] rsp_credit_i
);

  // Settings
  int  ready_percent = 100;
  bit  random_order = 1'b1;

  // Measurements
  longint unsigned beats_taken;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned responses;

  // Direct drive of the request and payload ports by a test, for requests and beats that
  // the host models would not send
  bit      direct_req_valid;
  req_t    direct_req;
  bit      direct_pay_valid;
  tenant_t direct_pay_tid;
  data_t   direct_pay_data;
  bit      direct_pay_last;

  logic [NumTenants-1:0] req_offer, req_grant, pay_offer, pay_grant;
  logic [NumTenants-1:0] rsp_first_valid, rsp_first_taken, host_credit;
  req_t                  req_of[NumTenants];
  data_t                 pay_data_of[NumTenants];
  logic                  pay_last_of[NumTenants];
  int                    req_start, pay_start;

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_host
    bzt_host #(.Tenant(tenant)) u_host (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_offer_o      (req_offer[tenant]),
      .req_o            (req_of[tenant]),
      .req_grant_i      (req_grant[tenant]),
      .req_credit_i     (req_credit_o[tenant]),
      .pay_offer_o      (pay_offer[tenant]),
      .pay_data_o       (pay_data_of[tenant]),
      .pay_last_o       (pay_last_of[tenant]),
      .pay_grant_i      (pay_grant[tenant]),
      .pay_credit_i     (Training ? pay_credit_o[tenant] : 1'b0),
      .rsp_credit_o     (host_credit[tenant]),
      .rsp_first_valid_i(rsp_first_valid[tenant]),
      .rsp_first_taken_i(rsp_first_taken[tenant])
    );
  end

  assign rsp_credit_i = host_credit;

  // Pick one request and one payload beat a cycle, from a rotating start
  always_comb begin
    req_grant = '0;
    pay_grant = '0;
    for (int step = 0; step < NumTenants; step++) begin
      int tenant;
      tenant = (req_start + step) % NumTenants;
      if (req_offer[tenant] && req_grant == '0) req_grant[tenant] = 1'b1;
    end
    for (int step = 0; step < NumTenants; step++) begin
      int tenant;
      tenant = (pay_start + step) % NumTenants;
      if (Training && pay_offer[tenant] && pay_tready_o && pay_grant == '0) pay_grant[tenant] = 1'b1;
    end
  end

  always_comb begin
    req_valid_i = 1'b0;
    req_tenant_i = '0;
    req_table_i = '0;
    req_row_i = '0;
    req_tag_i = '0;
    req_opcode_i = 1'b0;
    pay_tvalid_i = 1'b0;
    pay_tdata_i = '0;
    pay_tid_i = '0;
    pay_tlast_i = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (req_grant[tenant]) begin
        req_valid_i = 1'b1;
        req_tenant_i = req_of[tenant].tenant;
        req_table_i = req_of[tenant].table_id;
        req_row_i = req_of[tenant].row;
        req_tag_i = req_of[tenant].tag;
        req_opcode_i = req_of[tenant].opcode;
      end
      if (pay_grant[tenant]) begin
        pay_tvalid_i = 1'b1;
        pay_tdata_i = pay_data_of[tenant];
        pay_tid_i = tenant_t'(tenant);
        pay_tlast_i = pay_last_of[tenant];
      end
    end

    // Take the direct inputs over the host models
    if (direct_req_valid) begin
      req_valid_i = 1'b1;
      req_tenant_i = direct_req.tenant;
      req_table_i = direct_req.table_id;
      req_row_i = direct_req.row;
      req_tag_i = direct_req.tag;
      req_opcode_i = direct_req.opcode;
    end
    if (Training && direct_pay_valid) begin
      pay_tvalid_i = 1'b1;
      pay_tdata_i = direct_pay_data;
      pay_tid_i = direct_pay_tid;
      pay_tlast_i = direct_pay_last;
    end
  end

  // Response capture
  logic      in_response;
  int        cycles_out_of_reset;
  bit        first_pending;
  tenant_t   response_tid;
  rsp_user_t response_user;
  int        response_beats;
  ref_row_t  response_data;
  longint unsigned response_first_cycle;

  always_comb begin
    rsp_first_valid = '0;
    rsp_first_taken = '0;
    if (rsp_tvalid_o && !in_response && int'(rsp_tid_o) < NumTenants) begin
      rsp_first_valid[rsp_tid_o] = 1'b1;
      rsp_first_taken[rsp_tid_o] = rsp_tready_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_tready_i <= 1'b0;
      in_response = 1'b0;
      cycles_out_of_reset = 0;
      first_pending = 1'b0;
      response_beats = 0;
      req_start = 0;
      pay_start = 0;
    end else begin
      if (Training && cycles_out_of_reset > 0 && !pay_tready_o) fail("port: pay_tready_o low after the first cycle out of reset");
      if ((direct_req_valid && req_grant != '0) || (direct_pay_valid && pay_grant != '0)) begin
        fail("port: a host model and the direct inputs drive the port in one cycle");
      end
      cycles_out_of_reset++;
      if (rsp_tvalid_o && response_beats == 0 && !first_pending) begin
        response_first_cycle = cycle;
        first_pending = 1'b1;
      end

      if (rsp_tvalid_o && rsp_tready_i) begin
        if (response_beats == 0) begin
          first_pending = 1'b0;
          response_tid = rsp_tid_o;
          response_user = rsp_tuser_o;
          response_data = '0;
          if (int'(rsp_tid_o) >= NumTenants) fail($sformatf("port: response for tenant %0d", rsp_tid_o));
        end else if (rsp_tid_o != response_tid || rsp_tuser_o.tag != response_user.tag ||
                     rsp_tuser_o.opcode != response_user.opcode) begin
          fail($sformatf("port: response of tenant %0d tag %0d interleaved with tenant %0d tag %0d",
                         response_tid, response_user.tag, rsp_tid_o, rsp_tuser_o.tag));
        end
        if (response_beats < BeatsPerRow) response_data[response_beats*DataW+:DataW] = rsp_tdata_o;
        response_beats++;
        beats_taken++;
        if (beats_taken == 1) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        in_response = !rsp_tlast_o;
        if (rsp_tlast_o) begin
          responses++;
          if (int'(response_tid) < NumTenants) begin
            ref_model.respond(int'(response_tid), response_user.tag, response_user.opcode,
                              rsp_tuser_o.status, response_data, response_beats,
                              response_first_cycle);
          end
          response_beats = 0;
        end else if (response_beats > BeatsPerRow) begin
          fail($sformatf("port: response of tenant %0d tag %0d longer than a row", response_tid,
                         response_user.tag));
        end
      end

      rsp_tready_i <= $urandom_range(1, 100) <= ready_percent;
      req_start <= random_order ? $urandom_range(0, NumTenants - 1) : (req_start + 1) % NumTenants;
      pay_start <= random_order ? $urandom_range(0, NumTenants - 1) : (pay_start + 1) % NumTenants;
    end
  end

  // Response held until taken
  a_rsp_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               rsp_tvalid_o && !rsp_tready_i |=> rsp_tvalid_o &&
                               $stable({rsp_tid_o, rsp_tlast_o, rsp_tuser_o.tag, rsp_tuser_o.opcode,
                                        rsp_tdata_o[63:0]}))
    else fail("port: response beat dropped or changed before TREADY");

endmodule

// Host model of one tenant

module bzt_host
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
#(
  parameter int Tenant = 0
) (
  input  logic    clk_i,
  input  logic    rst_ni,

  // Request offer to the port
  output logic    req_offer_o,
  output req_t    req_o,
  input  logic    req_grant_i,
  input  logic    req_credit_i,

  // Payload beat offer to the port
  output logic    pay_offer_o,
  output data_t   pay_data_o,
  output logic    pay_last_o,
  input  logic    pay_grant_i,
  input  logic    pay_credit_i,

  // Response credits and first beats of this tenant
  output logic    rsp_credit_o,
  input  logic    rsp_first_valid_i,
  input  logic    rsp_first_taken_i
);

  // Credits held by the host
  int  request_credits;
  int  payload_credits;
  int  response_credits;

  // Progress
  longint unsigned requests_sent;
  longint unsigned payloads_sent;
  longint unsigned responses_started;
  longint unsigned last_accept_cycle;
  tag_t            next_tag;

  row_data_t payload_queue[$];
  longint unsigned payload_release[$];
  int        early_payloads;
  row_data_t pending_payload;
  int        payload_beat;

  bit        offering;
  bit        held_in_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!held_in_reset) begin
        req_offer_o <= 1'b0;
        req_o <= '0;
        offering = 1'b0;
      end
      pay_offer_o <= 1'b0;
      pay_data_o <= '0;
      pay_last_o <= 1'b0;
      rsp_credit_o <= 1'b0;
      request_credits = ReqQueueDepth;
      payload_credits = PayloadRows;
      response_credits = 0;
      if (!held_in_reset) begin
        payload_queue.delete();
        payload_release.delete();
      end
      early_payloads = 0;
      payload_beat = 0;
      next_tag = tag_t'($urandom());

      // Present the queue head while in reset, so that it is seen in the first cycle after it
      if (host_cfg[Tenant].offer_in_reset && host_queue[Tenant].size() > 0) begin
        host_item_t item;
        item = host_queue[Tenant].pop_front();
        req_offer_o <= 1'b1;
        offering = 1'b1;
        req_o <= '{tenant_t'(Tenant), item.table_id, item.row, next_tag, item.opcode};
        pending_payload = item.payload;
        if (item.opcode == OP_UPDATE) queue_payload(item.payload);
        next_tag++;
        host_cfg[Tenant].offer_in_reset = 1'b0;
        held_in_reset = 1'b1;
      end
    end else begin
      held_in_reset = 1'b0;

      // Check and spend a response credit. A grant in the cycle of the start counts.
      if (rsp_credit_o) response_credits++;
      if (rsp_first_valid_i && response_credits == 0) begin
        fail($sformatf("host %0d: response started without a response credit", Tenant));
      end
      if (rsp_first_taken_i) begin
        response_credits--;
        responses_started++;
      end

      // Take credits returned by the block
      if (req_credit_i) request_credits++;
      if (pay_credit_i) payload_credits++;
      if (!host_direct[Tenant] && request_credits > ReqQueueDepth) begin
        fail($sformatf("host %0d: request credit over %0d", Tenant, ReqQueueDepth));
      end
      if (!host_direct[Tenant] && payload_credits > PayloadRows) begin
        fail($sformatf("host %0d: payload credit over %0d", Tenant, PayloadRows));
      end

      // Request accepted
      if (req_grant_i) begin
        ref_model.accept(Tenant, int'(req_o.table_id), req_o.row, req_o.tag, req_o.opcode,
                         pending_payload, cycle);
        request_credits--;
        requests_sent++;
        host_requests[Tenant]++;
        last_accept_cycle = cycle;
      end

      // Payload beat taken
      if (pay_grant_i) begin
        if (payload_beat == 0) payload_credits--;
        payload_beat++;
        if (payload_beat == BeatsPerRow) begin
          payload_beat = 0;
          void'(payload_queue.pop_front());
          void'(payload_release.pop_front());
          payloads_sent++;
        end
      end

      // Offer the next request
      if (req_grant_i || !req_offer_o) begin
        req_offer_o <= 1'b0;
        offering = 1'b0;
        if (!host_cfg[Tenant].paused && host_queue[Tenant].size() > 0 && request_credits > 0 &&
            host_queue[Tenant][0].gap <= 0 && !ref_model.tag_busy(Tenant, next_tag) &&
            $urandom_range(1, 100) <= host_cfg[Tenant].request_percent) begin
          host_item_t item;
          item = host_queue[Tenant].pop_front();
          req_offer_o <= 1'b1;
          offering = 1'b1;
          req_o.tenant <= tenant_t'(Tenant);
          req_o.table_id <= item.table_id;
          req_o.row <= item.row;
          req_o.tag <= next_tag;
          req_o.opcode <= item.opcode;
          pending_payload = item.payload;
          if (item.opcode == OP_UPDATE && early_payloads > 0) early_payloads--;
          else if (item.opcode == OP_UPDATE) queue_payload(item.payload);
          next_tag++;
        end else if (host_queue[Tenant].size() > 0 && host_queue[Tenant][0].gap > 0) begin
          host_queue[Tenant][0].gap--;
        end
      end

      // Queue the payload of the next update ahead of its request
      if (host_payload_early[Tenant] && early_payloads == 0 && payload_queue.size() < 2 &&
          host_queue[Tenant].size() > 0 && host_queue[Tenant][0].opcode == OP_UPDATE) begin
        queue_payload(host_queue[Tenant][0].payload);
        early_payloads = 1;
      end

      // Offer the next payload beat
      if (pay_grant_i || !pay_offer_o) begin
        pay_offer_o <= 1'b0;
        if (payload_queue.size() > 0 &&
            (payload_beat > 0 || (payload_credits > 0 && payload_release[0] <= cycle)) &&
            $urandom_range(1, 100) <= host_cfg[Tenant].payload_percent) begin
          pay_offer_o <= 1'b1;
          pay_data_o <= payload_queue[0][payload_beat*DataW+:DataW];
          pay_last_o <= payload_beat == BeatsPerRow - 1;
        end
      end

      // Grant response credits
      rsp_credit_o <= response_credits < host_cfg[Tenant].credit_limit &&
                      $urandom_range(1, 100) <= host_cfg[Tenant].credit_percent;
      host_busy[Tenant] = host_queue[Tenant].size() > 0 || offering || payload_queue.size() > 0;
    end
  end

  // Draw a delay only when one is set, so that hosts without one keep their random sequence
  function automatic void queue_payload(input row_data_t payload);
    payload_queue.push_back(payload);
    if (host_payload_delay[Tenant] > 0) begin
      payload_release.push_back(cycle + longint'($urandom_range(0, host_payload_delay[Tenant])));
    end else begin
      payload_release.push_back(cycle);
    end
  endfunction

endmodule

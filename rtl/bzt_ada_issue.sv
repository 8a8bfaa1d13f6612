// Adagrad downstream issue

module bzt_ada_issue
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter  int unsigned NumTenants = MaxTenants,
    parameter  int unsigned ReqCredits = AdaDefaultReqCredits,
    parameter  int unsigned PayCredits = AdaDefaultPayCredits,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Intake
    input  ada_flight_t flight_i,
    output logic        flight_pop_o,

    // Scale
    input  ada_pay_t pay_i,
    output logic     pay_free_o,

    // Rsp
    output ada_fwd_t     fwd_o,
    output ada_own_rsp_t own_o,
    input  logic         own_ready_i,
    input  logic         drained_i,

    // Csr
    input  tenant_t           tenant_i,
    output ada_issue_status_t issue_status_o,
    output logic              ctr_lookup_o,
    output logic              ctr_update_o,
    output logic              ctr_raw_o,
    output logic              ctr_own_o,
    output ada_err_evt_t      err_o,

    // Row requests
    output logic                     row_req_valid_o,
    input  logic                     row_req_ready_i,
    output tenant_t                  row_req_tenant_o,
    output table_t                   row_req_table_o,
    output row_t                     row_req_row_o,
    output tag_t                     row_req_tag_o,
    output logic                     row_req_opcode_o,
    input  logic    [NumTenants-1:0] row_req_credit_i,

    // Row payloads
    output logic                     row_pay_tvalid_o,
    input  logic                     row_pay_tready_i,
    output data_t                    row_pay_tdata_o,
    output tenant_t                  row_pay_tid_o,
    output logic                     row_pay_tlast_o,
    input  logic    [NumTenants-1:0] row_pay_credit_i,

    // Response credits
    input  logic [NumTenants-1:0] host_rsp_credit_i,
    output logic [NumTenants-1:0] row_rsp_credit_o
);

  `include "bzt_assert.svh"

  // The head of the flight queue sits in its own register, so the ring
  // behind it holds one entry fewer than the queue
  localparam int unsigned RingDepth = AdaFlightDepth - 1;
  localparam int unsigned RingCountW = $clog2(RingDepth + 1);

  // Every place that scale counts can be waiting in the flops for its
  // request, so the flops hold them all and the port slice comes on top
  localparam int unsigned FifoDepth = AdaPayQueueBeats;
  localparam int unsigned StartCountW = $clog2(PayCredits + 1);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(BeatsPerRow - 1);

  typedef logic [AdaCreditCountW-1:0] credit_t;
  typedef logic [PayPlaceCountW-1:0] places_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  typedef struct packed {
    ada_kind_e kind;
    tag_t      tag;
    table_t    table_id;
    row_t      row;
  } flight_entry_t;

  typedef struct packed {
    req_t      req;
    ada_kind_e kind;
  } req_slice_t;

  typedef struct packed {
    tenant_t tid;
    logic    last;
    data_t   data;
  } pay_slice_t;

  function automatic logic [NumTenants-1:0] tenant_bit(tenant_t tenant);
    logic [NumTenants-1:0] bits;
    bits = '0;
    bits[tenant_idx_t'(tenant)] = 1'b1;
    return bits;
  endfunction

  function automatic logic [FifoDepth-1:0] rotate(logic [FifoDepth-1:0] pointer,
                                                  int unsigned steps);
    return (pointer << steps) | (pointer >> (FifoDepth - steps));
  endfunction

  // ---------------------------------------------------------------------------
  // Credit inputs and the tenant
  // ---------------------------------------------------------------------------

  logic        [NumTenants-1:0] req_credit_q;
  logic        [NumTenants-1:0] pay_credit_q;
  logic        [NumTenants-1:0] rsp_grant_q;
  tenant_idx_t                  tenant_idx;
  logic                         req_return;
  logic                         pay_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q <= '0;
      pay_credit_q <= '0;
      rsp_grant_q  <= '0;
    end else begin
      req_credit_q <= row_req_credit_i;
      pay_credit_q <= row_pay_credit_i;
      rsp_grant_q  <= host_rsp_credit_i;
    end
  end

  assign tenant_idx = tenant_idx_t'(tenant_i);
  assign req_return = req_credit_q[tenant_idx];
  assign pay_return = pay_credit_q[tenant_idx];

  // ---------------------------------------------------------------------------
  // Flight queue
  // ---------------------------------------------------------------------------

  logic                           head_valid_q;
  flight_entry_t                  head_q;
  flight_entry_t [ RingDepth-1:0] ring_q;
  logic          [ RingDepth-1:0] ring_wr_q;
  logic          [ RingDepth-1:0] ring_rd_q;
  logic          [RingCountW-1:0] ring_count_q;
  flight_entry_t                  flight_in;
  flight_entry_t                  ring_head;
  logic                           pop;
  logic                           head_free;
  logic                           ring_empty;
  logic                           to_head;
  logic                           ring_push;
  logic                           ring_pop;

  assign flight_in = '{
          kind: flight_i.kind,
          tag: flight_i.tag,
          table_id: flight_i.table_id,
          row: flight_i.row
      };

  // Select the ring's oldest entry with the one-hot read pointer
  always_comb begin
    ring_head = '0;
    for (int entry = 0; entry < RingDepth; entry++) begin
      ring_head = ring_head | (ring_q[entry] & {$bits(flight_entry_t) {ring_rd_q[entry]}});
    end
  end

  // Refill the head from the ring, or straight from intake when the ring is
  // empty
  assign head_free  = !head_valid_q || pop;
  assign ring_empty = (ring_count_q == '0);
  assign to_head    = flight_i.valid && head_free && ring_empty;
  assign ring_push  = flight_i.valid && !to_head;
  assign ring_pop   = head_free && !ring_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      ring_wr_q    <= RingDepth'(1);
      ring_rd_q    <= RingDepth'(1);
      ring_count_q <= '0;
    end else begin
      if (head_free) begin
        head_valid_q <= ring_pop || to_head;
      end
      if (ring_push) begin
        ring_wr_q <= {ring_wr_q[RingDepth-2:0], ring_wr_q[RingDepth-1]};
      end
      if (ring_pop) begin
        ring_rd_q <= {ring_rd_q[RingDepth-2:0], ring_rd_q[RingDepth-1]};
      end
      ring_count_q <= ring_count_q + RingCountW'(ring_push) - RingCountW'(ring_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      head_q <= ring_empty ? flight_in : ring_head;
    end
  end

  // Write every entry into the free slot at the write pointer, whether or
  // not it goes to the head, so that the ring's enables do not wait for the
  // send decision. The slot is free, because intake never offers an entry
  // beyond the queue's depth.
  for (genvar entry = 0; entry < RingDepth; entry++) begin : g_ring
    always_ff @(posedge clk_i) begin
      if (flight_i.valid && ring_wr_q[entry]) begin
        ring_q[entry] <= flight_in;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload queue
  // ---------------------------------------------------------------------------

  // The queue holds payload units in admission order of their updates: four
  // beats of a forwarded update, or one own entry. The read pointer is the
  // oldest entry, the claim pointer the first entry of the oldest unit that
  // no request has taken yet.
  data_t   [  FifoDepth-1:0] fifo_data_q;
  beat_t   [  FifoDepth-1:0] fifo_beat_q;
  status_e [  FifoDepth-1:0] fifo_status_q;
  logic    [  FifoDepth-1:0] fifo_own_q;
  logic    [  FifoDepth-1:0] fifo_wr_q;
  logic    [  FifoDepth-1:0] fifo_rd_q;
  logic    [  FifoDepth-1:0] fifo_claim_q;
  places_t                   fifo_count_q;
  places_t                   units_q;
  logic    [StartCountW-1:0] starts_q;
  logic    [StartCountW-1:0] starts_now;
  data_t                     head_data;
  beat_t                     head_beat;
  status_e                   head_status;
  logic                      head_own;
  logic                      head_first;
  logic                      claim_own;
  logic                      fifo_push;
  logic                      unit_push;
  logic                      move;
  logic                      fifo_pop;
  logic                      pay_room;
  logic                      pay_slice_empty;
  logic                      started_q;
  logic                      send_update;
  logic                      own_take;

  always_comb begin
    head_data   = '0;
    head_beat   = '0;
    head_status = ST_OKAY;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      head_data   = head_data | (fifo_data_q[entry] & {DataW{fifo_rd_q[entry]}});
      head_beat   = head_beat | (fifo_beat_q[entry] & {BeatW{fifo_rd_q[entry]}});
      head_status = status_e'(head_status | (fifo_status_q[entry] & {2{fifo_rd_q[entry]}}));
    end
  end

  assign head_own = |(fifo_own_q & fifo_rd_q);
  assign head_first = (head_beat == '0);
  assign claim_own = |(fifo_own_q & fifo_claim_q);

  // Updates accepted on the request port whose beat 0 has not moved on,
  // counting the acceptance registered in the cycle before
  assign starts_now = starts_q + StartCountW'(started_q);

  // Move a beat into the port slice once its update has been accepted.
  // Own entries leave from the head when issue answers their update.
  assign fifo_push = pay_i.valid;
  assign unit_push = pay_i.valid && (pay_i.own || (pay_i.beat == '0));
  assign move = (fifo_count_q != '0) && !head_own && (!head_first || (starts_now != '0)) &&
                pay_room;
  assign fifo_pop = move || own_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= FifoDepth'(1);
      fifo_rd_q    <= FifoDepth'(1);
      fifo_claim_q <= FifoDepth'(1);
      fifo_count_q <= '0;
      units_q      <= '0;
      starts_q     <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= rotate(fifo_wr_q, 1);
      end
      if (fifo_pop) begin
        fifo_rd_q <= rotate(fifo_rd_q, 1);
      end
      if (send_update) begin
        fifo_claim_q <= rotate(fifo_claim_q, BeatsPerRow);
      end else if (own_take) begin
        fifo_claim_q <= rotate(fifo_claim_q, 1);
      end
      fifo_count_q <= fifo_count_q + places_t'(fifo_push) - places_t'(fifo_pop);
      units_q <= units_q + places_t'(unit_push) - places_t'(send_update || own_take);
      starts_q <= starts_now - StartCountW'(move && head_first);
    end
  end

  for (genvar entry = 0; entry < FifoDepth; entry++) begin : g_fifo
    always_ff @(posedge clk_i) begin
      if (fifo_push && fifo_wr_q[entry]) begin
        fifo_data_q[entry]   <= pay_i.data;
        fifo_beat_q[entry]   <= pay_i.own ? beat_t'(0) : pay_i.beat;
        fifo_status_q[entry] <= pay_i.status;
        fifo_own_q[entry]    <= pay_i.own;
      end
    end
  end

  pay_slice_t pay_in;
  pay_slice_t pay_out;

  assign pay_in = '{tid: tenant_i, last: (head_beat == LastBeat), data: head_data};

  bzt_reg_slice #(
      .Width($bits(pay_slice_t))
  ) u_pay_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (move),
      .in_ready_o (pay_room),
      .in_data_i  (pay_in),
      .out_valid_o(row_pay_tvalid_o),
      .out_ready_i(row_pay_tready_i),
      .out_data_o (pay_out)
  );

  assign row_pay_tdata_o = pay_out.data;
  assign row_pay_tid_o   = pay_out.tid;
  assign row_pay_tlast_o = pay_out.last;
  assign pay_slice_empty = !row_pay_tvalid_o && pay_room;

  // ---------------------------------------------------------------------------
  // Send decision
  // ---------------------------------------------------------------------------

  credit_t req_credits_d, req_credits_q;
  credit_t pay_credits_d, pay_credits_q;
  credit_t rsp_credits_q;
  logic rsp_held;
  logic is_lookup;
  logic is_update;
  logic req_room;
  logic req_ok;
  logic send_lookup;
  logic send;
  logic own_q;

  assign is_lookup = head_valid_q && (head_q.kind == ADA_KIND_LOOKUP);
  assign is_update = head_valid_q && (head_q.kind != ADA_KIND_LOOKUP);
  assign req_ok = (req_credits_q != '0) && rsp_held && req_room;

  // A forwarded update needs its first beat queued. An answered update
  // waits until its own entry is at the queue's head and the port slice
  // has drained, so that the entry's free never meets a beat's, and until
  // every forwarded request has its response.
  assign send_lookup = is_lookup && req_ok;
  assign send_update = is_update && req_ok && (pay_credits_q != '0) && (units_q != '0) &&
                       !claim_own;
  assign send = send_lookup || send_update;
  assign own_take = is_update && (fifo_count_q != '0) && head_own && pay_slice_empty &&
                    drained_i && own_ready_i && !own_q && rsp_held;
  assign pop = send || own_take;

  // ---------------------------------------------------------------------------
  // Request slice and the events of an accepted request
  // ---------------------------------------------------------------------------

  req_slice_t                  req_in;
  req_slice_t                  req_out;
  logic                        req_accept;
  logic                        ctr_lookup_q;
  logic                        ctr_update_q;
  logic                        ctr_raw_q;
  logic       [NumTenants-1:0] rsp_credit_q;

  always_comb begin
    req_in              = '0;
    req_in.req.tenant   = tenant_i;
    req_in.req.table_id = head_q.table_id;
    req_in.req.row      = head_q.row;
    req_in.req.tag      = head_q.tag;
    req_in.req.opcode   = (head_q.kind == ADA_KIND_LOOKUP) ? OP_LOOKUP : OP_UPDATE;
    req_in.kind         = head_q.kind;
  end

  bzt_reg_slice #(
      .Width($bits(req_slice_t))
  ) u_req_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (send),
      .in_ready_o (req_room),
      .in_data_i  (req_in),
      .out_valid_o(row_req_valid_o),
      .out_ready_i(row_req_ready_i),
      .out_data_o (req_out)
  );

  assign row_req_tenant_o = req_out.req.tenant;
  assign row_req_table_o  = req_out.req.table_id;
  assign row_req_row_o    = req_out.req.row;
  assign row_req_tag_o    = req_out.req.tag;
  assign row_req_opcode_o = (req_out.req.opcode == OP_UPDATE);

  assign req_accept       = row_req_valid_o && row_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_lookup_q <= 1'b0;
      ctr_update_q <= 1'b0;
      ctr_raw_q    <= 1'b0;
      started_q    <= 1'b0;
      rsp_credit_q <= '0;
    end else begin
      ctr_lookup_q <= req_accept && (req_out.kind == ADA_KIND_LOOKUP);
      ctr_update_q <= req_accept && (req_out.kind == ADA_KIND_STEP);
      ctr_raw_q    <= req_accept && (req_out.kind == ADA_KIND_RAW);
      started_q    <= req_accept && (req_out.kind != ADA_KIND_LOOKUP);
      rsp_credit_q <= req_accept ? tenant_bit(req_out.req.tenant) : '0;
    end
  end

  assign ctr_lookup_o     = ctr_lookup_q;
  assign ctr_update_o     = ctr_update_q;
  assign ctr_raw_o        = ctr_raw_q;
  assign row_rsp_credit_o = rsp_credit_q;

  // ---------------------------------------------------------------------------
  // Credit counts
  // ---------------------------------------------------------------------------

  logic rsp_spend;

  assign rsp_spend = send || own_take;

  // A return that finds its count at the start value returns a credit that
  // was never spent. It is a row-server error, logged and not counted, also
  // when a credit is spent in the same cycle.
  logic req_surplus;
  logic pay_surplus;
  logic req_add;
  logic pay_add;

  assign req_surplus = req_return && (req_credits_q == credit_t'(ReqCredits));
  assign pay_surplus = pay_return && (pay_credits_q == credit_t'(PayCredits));
  assign req_add     = req_return && !req_surplus;
  assign pay_add     = pay_return && !pay_surplus;

  always_comb begin
    req_credits_d = req_credits_q;
    if (req_add && !send) begin
      req_credits_d = req_credits_q + 1'b1;
    end else if (!req_add && send) begin
      req_credits_d = req_credits_q - 1'b1;
    end

    pay_credits_d = pay_credits_q;
    if (pay_add && !send_update) begin
      pay_credits_d = pay_credits_q + 1'b1;
    end else if (!pay_add && send_update) begin
      pay_credits_d = pay_credits_q - 1'b1;
    end
  end

  // Log a cycle with either surplus as one event
  ada_err_evt_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= req_surplus || pay_surplus;
      err_q.code  <= (req_surplus || pay_surplus) ? ADA_ERR_CREDIT_SURPLUS : ADA_ERR_NONE;
    end
  end

  assign err_o = err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q <= credit_t'(ReqCredits);
      pay_credits_q <= credit_t'(PayCredits);
    end else begin
      req_credits_q <= req_credits_d;
      pay_credits_q <= pay_credits_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Response credits, one count per tenant
  // ---------------------------------------------------------------------------

  // Every bit of the credit input counts for its own tenant, and only the
  // tenant served spends, so credits granted before a TENANT write are kept.
  // Each tenant also keeps a registered nonzero flag, so that the send
  // decision reads one bit through the tenant select instead of a count.
  credit_t [NumTenants-1:0] rsp_counts_d;
  credit_t [NumTenants-1:0] rsp_counts_q;
  logic    [NumTenants-1:0] rsp_nonzero_d;
  logic    [NumTenants-1:0] rsp_nonzero_q;
  logic    [NumTenants-1:0] rsp_spend_bit;

  assign rsp_spend_bit = rsp_spend ? tenant_bit(tenant_i) : '0;

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_rsp_count
    always_comb begin
      rsp_counts_d[tenant] = rsp_counts_q[tenant];
      if (rsp_grant_q[tenant] && (rsp_counts_q[tenant] != credit_t'(AdaRspCreditMax))) begin
        rsp_counts_d[tenant] = rsp_counts_q[tenant] + 1'b1;
      end
      if (rsp_spend_bit[tenant]) begin
        rsp_counts_d[tenant] = rsp_counts_q[tenant] - credit_t'(!rsp_grant_q[tenant]);
      end
    end

    // Form the flag from the old count, without waiting for the decrement
    assign rsp_nonzero_d[tenant] = rsp_grant_q[tenant] ||
        (rsp_counts_q[tenant] > credit_t'(1)) ||
        ((rsp_counts_q[tenant] == credit_t'(1)) && !rsp_spend_bit[tenant]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_counts_q  <= '0;
      rsp_nonzero_q <= '0;
    end else begin
      rsp_counts_q  <= rsp_counts_d;
      rsp_nonzero_q <= rsp_nonzero_d;
    end
  end

  assign rsp_held      = rsp_nonzero_q[tenant_idx];
  assign rsp_credits_q = rsp_counts_q[tenant_idx];

  // ---------------------------------------------------------------------------
  // Links to intake, scale, rsp and csr
  // ---------------------------------------------------------------------------

  logic    flight_pop_q;
  logic    fwd_valid_q;
  tag_t    fwd_tag_q;
  logic    fwd_stepped_q;
  tag_t    own_tag_q;
  status_e own_status_q;
  logic    pay_left_q;
  logic    idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_pop_q <= 1'b0;
      fwd_valid_q  <= 1'b0;
      own_q        <= 1'b0;
      pay_left_q   <= 1'b0;
    end else begin
      flight_pop_q <= pop;
      fwd_valid_q  <= send;
      own_q        <= own_take;
      pay_left_q   <= row_pay_tvalid_o && row_pay_tready_i;
    end
  end

  // Fields without reset, qualified by their valid bits
  always_ff @(posedge clk_i) begin
    if (send) begin
      fwd_tag_q     <= head_q.tag;
      fwd_stepped_q <= (head_q.kind == ADA_KIND_STEP);
    end
    if (own_take) begin
      own_tag_q    <= head_q.tag;
      own_status_q <= head_status;
    end
  end

  assign flight_pop_o = flight_pop_q;
  assign pay_free_o = pay_left_q || own_q;
  assign ctr_own_o = own_q;

  assign fwd_o = '{valid: fwd_valid_q, tag: fwd_tag_q, stepped: fwd_stepped_q};
  assign own_o = '{valid: own_q, tag: own_tag_q, status: own_status_q};

  assign idle = !head_valid_q && (ring_count_q == '0) && (fifo_count_q == '0) &&
                !row_req_valid_o && req_room && pay_slice_empty && !own_q &&
                (req_credits_q == credit_t'(ReqCredits)) &&
                (pay_credits_q == credit_t'(PayCredits));

  assign issue_status_o = '{
          idle: idle,
          req_credits: req_credits_q,
          pay_credits: pay_credits_q,
          rsp_credits: rsp_credits_q
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned ModelW = 32;

  // Payload places held against scale's count, beats and units pushed, and
  // the credits that pass through the engine
  logic    [ModelW-1:0] places_held_q;
  beat_t                push_next_q;
  logic    [ModelW-1:0] updates_accepted_q;
  logic    [ModelW-1:0] payloads_started_q;
  beat_t                port_next_q;
  logic    [ModelW-1:0] tenant_received_q [NumTenants];
  logic    [ModelW-1:0] tenant_spent_q    [NumTenants];
  tenant_t              tenant_q;
  logic                 tenant_change;
  logic    [ModelW-1:0] sent_q;
  logic    [ModelW-1:0] granted_q;
  logic    [ModelW-1:0] slice_beats;
  beat_t                claim_beat;
  status_e              claim_status;
  logic                 pay_accept;
  logic                 unit_ready;

  assign pay_accept  = row_pay_tvalid_o && row_pay_tready_i;
  assign slice_beats = ModelW'(row_pay_tvalid_o) + ModelW'(!pay_room);
  assign unit_ready  = (units_q != '0);
  assign tenant_change = (tenant_q != tenant_i);

  always_comb begin
    claim_beat   = '0;
    claim_status = ST_OKAY;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      claim_beat   = claim_beat | (fifo_beat_q[entry] & {BeatW{fifo_claim_q[entry]}});
      claim_status = status_e'(claim_status | (fifo_status_q[entry] & {2{fifo_claim_q[entry]}}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      places_held_q      <= '0;
      push_next_q        <= '0;
      updates_accepted_q <= '0;
      payloads_started_q <= '0;
      port_next_q        <= '0;
      tenant_q           <= '0;
      sent_q             <= '0;
      granted_q          <= '0;
    end else begin
      places_held_q <= places_held_q + ModelW'(fifo_push) - ModelW'(pay_free_o);
      if (fifo_push) begin
        push_next_q <= pay_i.own ? beat_t'(0) : pay_i.beat + 1'b1;
      end
      updates_accepted_q <= updates_accepted_q + ModelW'(started_q);
      if (pay_accept) begin
        port_next_q <= port_next_q + 1'b1;
        payloads_started_q <= payloads_started_q + ModelW'(port_next_q == '0);
      end
      tenant_q  <= tenant_i;
      sent_q    <= sent_q + ModelW'(send);
      granted_q <= granted_q + ModelW'(row_rsp_credit_o != '0);
    end
  end

  // Credits received and spent by each tenant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        tenant_received_q[tenant] <= '0;
        tenant_spent_q[tenant]    <= '0;
      end
    end else begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        tenant_received_q[tenant] <= tenant_received_q[tenant] + ModelW'(rsp_grant_q[tenant] && (
            rsp_spend_bit[tenant] || (rsp_counts_q[tenant] != credit_t'(AdaRspCreditMax))));
        tenant_spent_q[tenant] <= tenant_spent_q[tenant] + ModelW'(rsp_spend_bit[tenant]);
      end
    end
  end

  // Flight queue
  `BZT_ASSERT(RingNoOverflow, ring_push |-> (ring_count_q != RingCountW'(RingDepth)) || ring_pop)
  `BZT_ASSERT(RingNoUnderflow, ring_pop |-> !ring_empty)
  `BZT_ASSERT(FlightHeldBounded, 32'(head_valid_q) + 32'(ring_count_q) <= AdaFlightDepth)
  `BZT_ASSERT(HeadBeforeRing, !head_valid_q |-> ring_empty)
  `BZT_ASSERT_ONEHOT0(RingWriteOneHot, ring_wr_q)
  `BZT_ASSERT_ONEHOT0(RingReadOneHot, ring_rd_q)
  `BZT_ASSERT(RingPointersSet, (ring_wr_q != '0) && (ring_rd_q != '0))
  `BZT_ASSERT(PopHasHead, pop |-> head_valid_q)
  `BZT_ASSERT(FlightKnown, flight_i.valid |-> !$isunknown(flight_i))
  `BZT_ASSERT_KNOWN(FlightValidKnown, flight_i.valid)

  // Payload queue: units in order, within scale's places, beats after their
  // request
  `BZT_ASSERT(FifoNoOverflow, fifo_push |-> (fifo_count_q != places_t'(FifoDepth)) || fifo_pop)
  `BZT_ASSERT(FifoPopHasEntry, fifo_pop |-> (fifo_count_q != '0))
  `BZT_ASSERT(MoveOrOwn, !(move && own_take))
  `BZT_ASSERT(PlacesWithinCount, places_held_q <= ModelW'(AdaPayQueueBeats))
  `BZT_ASSERT(PlacesMatchHeld,
              places_held_q == ModelW'(fifo_count_q) + slice_beats + ModelW'(pay_free_o))
  `BZT_ASSERT(UnitsWithinEntries, units_q <= fifo_count_q)
  `BZT_ASSERT(PayBeatsInOrder, (pay_i.valid && !pay_i.own) |-> (pay_i.beat == push_next_q))
  `BZT_ASSERT(OwnBetweenRows, (pay_i.valid && pay_i.own) |-> (push_next_q == '0))
  `BZT_ASSERT(OwnIsError, (pay_i.valid && pay_i.own) |-> (pay_i.status != ST_OKAY))
  `BZT_ASSERT(PayKnown, pay_i.valid |-> !$isunknown({pay_i.own, pay_i.status, pay_i.beat}))
  `BZT_ASSERT(PayDataKnown, (pay_i.valid && !pay_i.own) |-> !$isunknown(pay_i.data))
  `BZT_ASSERT_KNOWN(PayValidKnown, pay_i.valid)
  `BZT_ASSERT(ClaimAtUnitStart, unit_ready |-> (claim_beat == '0))
  `BZT_ASSERT(OwnAtClaim, own_take |-> (fifo_claim_q == fifo_rd_q))
  `BZT_ASSERT(StartsNoOverflow, started_q |-> (starts_q != '1))
  `BZT_ASSERT(StartsWithinPayCredits, 32'(starts_q) <= PayCredits)
  `BZT_ASSERT(RingPointersMeetEmptyOrFull,
              (ring_wr_q == ring_rd_q) == (ring_empty || (ring_count_q == RingCountW'(RingDepth))))
  `BZT_ASSERT(FifoPointersMeetEmptyOrFull,
              (fifo_wr_q == fifo_rd_q) == ((fifo_count_q == '0) || (fifo_count_q == places_t'(FifoDepth))))
  `BZT_ASSERT(BeatZeroAfterRequest,
              (pay_accept && (port_next_q == '0)) |-> (payloads_started_q < updates_accepted_q))
  `BZT_ASSERT(PortBeatsInOrder, pay_accept |-> (row_pay_tlast_o == (port_next_q == LastBeat)))
  `BZT_ASSERT_ONEHOT0(FifoWriteOneHot, fifo_wr_q)
  `BZT_ASSERT_ONEHOT0(FifoReadOneHot, fifo_rd_q)
  `BZT_ASSERT_ONEHOT0(FifoClaimOneHot, fifo_claim_q)
  `BZT_ASSERT(FifoPointersSet, (fifo_wr_q != '0) && (fifo_rd_q != '0) && (fifo_claim_q != '0))
  `BZT_ASSERT(OneFreeAtATime, !(pay_left_q && own_q))

  // Kinds against their payload units
  `BZT_ASSERT(RawForwarded,
              (is_update && (head_q.kind == ADA_KIND_RAW) && unit_ready) |-> !claim_own)
  `BZT_ASSERT(
      RangeAnswered,
      (is_update && (head_q.kind == ADA_KIND_RANGE) && unit_ready) |-> (claim_own && (claim_status == ST_DECERR)))
  `BZT_ASSERT(
      StepAnsweredPoison,
      (is_update && (head_q.kind == ADA_KIND_STEP) && unit_ready && claim_own) |-> (claim_status == ST_POISON))
  `BZT_ASSERT(RangeNeverSent, send |-> (head_q.kind != ADA_KIND_RANGE))
  `BZT_ASSERT(SendOrOwn, !(send && own_take))

  // Own responses behind the fence, one in flight to rsp
  `BZT_ASSERT(OwnAfterDrain, own_take |-> drained_i && !fwd_valid_q)
  `BZT_ASSERT(OwnIntoRoom, own_o.valid |-> own_ready_i)
  `BZT_ASSERT_KNOWN(DrainedKnown, drained_i)
  `BZT_ASSERT_KNOWN(OwnReadyKnown, own_ready_i)

  // Credits stay between zero and their start values
  `BZT_ASSERT(ReqCreditsBounded, req_credits_q <= credit_t'(ReqCredits))
  `BZT_ASSERT(PayCreditsBounded, pay_credits_q <= credit_t'(PayCredits))
  `BZT_ASSERT(ReqCreditHeld, send |-> (req_credits_q != '0))
  `BZT_ASSERT(PayCreditHeld, send_update |-> (pay_credits_q != '0))
  `BZT_ASSERT(RspCreditHeld, rsp_spend |-> (rsp_credits_q != '0))
  // A surplus return is logged in the next cycle and leaves its count
  // where the spends of the cycle put it
  `BZT_ASSERT(ReqSurplusLogged, req_surplus |=> err_o.valid && (err_o.code == ADA_ERR_CREDIT_SURPLUS))
  `BZT_ASSERT(PaySurplusLogged, pay_surplus |=> err_o.valid && (err_o.code == ADA_ERR_CREDIT_SURPLUS))
  `BZT_ASSERT(ReqSurplusHolds, req_surplus |=> (req_credits_q == credit_t'(ReqCredits) - credit_t'($past(send))))
  `BZT_ASSERT(PaySurplusHolds,
              pay_surplus |=> (pay_credits_q == credit_t'(PayCredits) - credit_t'($past(send_update))))
  `BZT_ASSERT(SurplusOnlyLogged, err_o.valid |-> $past(req_surplus || pay_surplus))
  `BZT_ASSERT(SurplusFields, err_o.valid |-> (err_o.tag == '0) && (err_o.table_id == '0) && (err_o.row == '0))

  // Response credits: each one granted downstream pays for a request that
  // spent one received from upstream
  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_rsp_rules
    `BZT_ASSERT(RspCreditsFromReceived,
                ModelW'(rsp_counts_q[tenant]) + tenant_spent_q[tenant] == tenant_received_q[tenant])
    `BZT_ASSERT(RspNonzeroMatchesCount, rsp_nonzero_q[tenant] == (rsp_counts_q[tenant] != '0))
    `BZT_ASSERT(RspCreditsInRange, 32'(rsp_counts_q[tenant]) <= AdaRspCreditMax)
    `BZT_ASSERT(RspSpendOwnTenant, rsp_spend_bit[tenant] |-> (tenant_idx_t'(tenant) == tenant_idx))
    `BZT_COVER(RspCountsSaturated, rsp_counts_q[tenant] == credit_t'(AdaRspCreditMax))
    `BZT_COVER(RspGrantedToOther, rsp_grant_q[tenant] && (tenant_idx_t'(tenant) != tenant_idx))
  end
  `BZT_ASSERT(GrantsFromSends, granted_q <= sent_q)
  `BZT_ASSERT(GrantAfterAccept, (row_rsp_credit_o != '0) |-> $past(req_accept))
  `BZT_ASSERT(RspCreditTenantOnly, (row_rsp_credit_o & ~tenant_bit(tenant_i)) == '0)
  `BZT_ASSERT_ONEHOT0(RspCreditOneHot, row_rsp_credit_o)

  // Ports: stable under backpressure, counters one a request
  `BZT_ASSERT(ReqStable,
              (row_req_valid_o && !row_req_ready_i) |=> row_req_valid_o && $stable
              ({row_req_tenant_o, row_req_table_o, row_req_row_o, row_req_tag_o, row_req_opcode_o}))
  `BZT_ASSERT(PayStable, (row_pay_tvalid_o && !row_pay_tready_i) |=> row_pay_tvalid_o && $stable
                         ({row_pay_tdata_o, row_pay_tid_o, row_pay_tlast_o}))
  `BZT_ASSERT(ReqTenant, row_req_valid_o |-> (row_req_tenant_o == tenant_i))
  `BZT_ASSERT(PayTenant, row_pay_tvalid_o |-> (row_pay_tid_o == tenant_i))
  `BZT_ASSERT_ONEHOT0(CountersOneHot, {ctr_lookup_o, ctr_update_o, ctr_raw_o})
  `BZT_ASSERT(FwdAfterSend, fwd_o.valid == $past(send))
  `BZT_ASSERT(PopAfterDecision, flight_pop_o == $past(pop))
  `BZT_ASSERT_KNOWN(ReqValidKnown, row_req_valid_o)
  `BZT_ASSERT_KNOWN(PayTvalidKnown, row_pay_tvalid_o)
  `BZT_ASSERT_KNOWN(ReqReadyKnown, row_req_ready_i)
  `BZT_ASSERT_KNOWN(PayTreadyKnown, row_pay_tready_i)
  `BZT_ASSERT_KNOWN(CreditsKnown, {row_req_credit_i, row_pay_credit_i, host_rsp_credit_i})
  `BZT_ASSERT_INIT(
      CreditLimits,
      (ReqCredits >= 1) && (ReqCredits <= 255) && (PayCredits >= 1) && (PayCredits <= 15) && (NumTenants <= MaxTenants))

  `BZT_COVER(FlightFull, 32'(head_valid_q) + 32'(ring_count_q) == AdaFlightDepth)
  `BZT_COVER(PayQueueFull, places_held_q == ModelW'(AdaPayQueueBeats))
  `BZT_COVER(OwnWaitsForDrain, is_update && head_own && (fifo_count_q != '0) && !drained_i)
  `BZT_COVER(OwnTaken, own_take)
  `BZT_COVER(OwnBackToBack, own_take && $past(own_take, 3))
  `BZT_COVER(UpdatesBackToBack, send_update && $past(send_update, BeatsPerRow))
  `BZT_COVER(LookupBetweenBeats, send_lookup && move && !head_first)
  `BZT_COVER(RspCreditsOut, head_valid_q && (rsp_credits_q == '0))
  `BZT_COVER(PayCreditsOut, is_update && (pay_credits_q == '0))
  `BZT_COVER(TenantChange, tenant_change)
  `BZT_COVER(ReqCreditSurplus, req_surplus)
  `BZT_COVER(PayCreditSurplus, pay_surplus)
  `BZT_COVER(BothSurplus, req_surplus && pay_surplus)
  `BZT_COVER(SurplusWithSend, req_surplus && send)
  `BZT_COVER(TenantChangeWithCredits, tenant_change && (rsp_credits_q != '0))
`endif

endmodule

// Request ingress and slot issue

module bzt_ingress
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter bit Training = 1'b1,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Request port
    input  logic                      req_valid_i,
    input  tenant_t                   req_tenant_i,
    input  table_t                    req_table_i,
    input  row_t                      req_row_i,
    input  tag_t                      req_tag_i,
    input  opcode_e                   req_opcode_i,
    output logic     [NumTenants-1:0] req_credit_o,
    output err_evt_t                  err_o,

    // Payload port
    input  logic                      pay_tvalid_i,
    output logic                      pay_tready_o,
    input  data_t                     pay_tdata_i,
    input  tenant_t                   pay_tid_i,
    input  logic                      pay_tlast_i,
    output logic     [NumTenants-1:0] pay_credit_o,
    output err_evt_t                  pay_err_o,

    // Configuration and maintenance
    input  tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input  logic        [NumTenants-1:0] epoch_i,
    output logic        [NumTenants-1:0] accept_o,
    input  logic                         maint_req_i,
    input  logic                         retire_pending_i,

    // Resources taken at issue
    input  logic          [NumTenants-1:0] rsp_can_take_i,
    input  rid_t                           rsp_free_rid_i,
    output rsp_take_t                      rsp_take_o,
    input  logic          [NumTenants-1:0] mshr_can_take_i,
    output mshr_reserve_t                  mshr_reserve_o,
    input  logic                           bank_room_i,

    // Slot, payload move and stall events
    output slot_t                     slot_o,
    output beat_wr_t                  pay_wr_o,
    output logic     [NumTenants-1:0] stall_o
);

  `include "bzt_assert.svh"

  localparam int unsigned QueueIdxW = $clog2(ReqQueueDepth);
  localparam int unsigned QueueCountW = $clog2(ReqQueueDepth + 1);
  localparam int unsigned TimerW = $clog2(SlotCycles);

  typedef struct packed {
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
    logic    epoch;
  } queue_entry_t;

  queue_entry_t [NumTenants-1:0][ReqQueueDepth-1:0] queue_q;
  logic [NumTenants-1:0][QueueIdxW-1:0] wr_ptr_q, rd_ptr_q;
  logic         [NumTenants-1:0][QueueCountW-1:0] count_q;

  logic                                           in_range;
  logic         [TenantIdxW-1:0]                  in_tenant;
  logic                                           accept;
  queue_entry_t                                   in_entry;

  queue_entry_t [NumTenants-1:0]                  head;
  logic         [NumTenants-1:0]                  head_valid;
  logic         [NumTenants-1:0]                  pay_ready;
  logic         [NumTenants-1:0]                  eligible;
  logic                                           any_eligible;

  logic         [NumTenants-1:0][    WeightW-1:0] weight;
  logic [NumTenants-1:0][WeightW-1:0] quantum_d, quantum_q;
  logic  [NumTenants-1:0] with_quantum;
  logic                   new_round;
  logic  [NumTenants-1:0] candidates;
  logic  [TenantIdxW-1:0] rr_ptr_q;
  logic  [TenantIdxW-1:0] pick;

  logic  [    TimerW-1:0] timer_q;
  logic                   slot_open;
  logic                   slot_start;
  logic                   give_maint;
  logic                   issue;
  logic                   maint_turn_q;
  slot_t                  slot_q;

  // Accept a request into its tenant queue
  if (NumTenants == MaxTenants) begin : g_all_tenants
    assign in_range = 1'b1;
  end else begin : g_some_tenants
    assign in_range = (32'(req_tenant_i) < NumTenants);
  end

  assign in_tenant = req_tenant_i[TenantIdxW-1:0];
  assign accept = req_valid_i && in_range && (count_q[in_tenant] != QueueCountW'(ReqQueueDepth));
  assign in_entry = '{
          table_id: req_table_i,
          row: req_row_i,
          tag: req_tag_i,
          opcode: Training ? req_opcode_i : OP_LOOKUP,
          epoch: epoch_i[in_tenant]
      };

  always_comb begin
    accept_o = '0;
    accept_o[in_tenant] = accept;
  end

  // Store the opcode only where updates exist
  if (Training) begin : g_queue_opcode
    always_ff @(posedge clk_i) begin
      if (accept) begin
        queue_q[in_tenant][wr_ptr_q[in_tenant]] <= in_entry;
      end
    end
  end else begin : g_queue_lookup
    typedef struct packed {
      table_t table_id;
      row_t   row;
      tag_t   tag;
      logic   epoch;
    } lookup_entry_t;

    lookup_entry_t [NumTenants-1:0][ReqQueueDepth-1:0] lookup_q;
    logic unused_opcode;

    always_ff @(posedge clk_i) begin
      if (accept) begin
        lookup_q[in_tenant][wr_ptr_q[in_tenant]] <= '{
            table_id: in_entry.table_id,
            row: in_entry.row,
            tag: in_entry.tag,
            epoch: in_entry.epoch
        };
      end
    end

    for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_tenant
      for (genvar entry = 0; entry < ReqQueueDepth; entry++) begin : g_entry
        assign queue_q[tenant][entry] = '{
                table_id: lookup_q[tenant][entry].table_id,
                row: lookup_q[tenant][entry].row,
                tag: lookup_q[tenant][entry].tag,
                opcode: OP_LOOKUP,
                epoch: lookup_q[tenant][entry].epoch
            };
      end
    end

    assign unused_opcode = in_entry.opcode;
  end

  // Find eligible queue heads
  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_heads
    assign head[tenant] = queue_q[tenant][rd_ptr_q[tenant]];
    assign head_valid[tenant] = (count_q[tenant] != '0);
    assign eligible[tenant]   = head_valid[tenant] &&
                                ((head[tenant].opcode == OP_LOOKUP) || pay_ready[tenant]) &&
                                rsp_can_take_i[tenant] && mshr_can_take_i[tenant] && bank_room_i;
    assign weight[tenant]     = (tenant_cfg_i[tenant].weight == '0) ? WeightW'(1) :
                                tenant_cfg_i[tenant].weight;
    assign with_quantum[tenant] = (quantum_q[tenant] != '0);
  end

  assign any_eligible = |eligible;

  // Pick by weighted round robin. A round ends when no eligible tenant
  // has quantum left, and every quantum is then reloaded.
  assign new_round = ((eligible & with_quantum) == '0);
  assign candidates = new_round ? eligible : (eligible & with_quantum);

  always_comb begin
    logic                  found;
    logic [TenantIdxW-1:0] index;
    found = 1'b0;
    pick  = '0;
    index = rr_ptr_q;
    for (int step = 0; step < NumTenants; step++) begin
      if (!found && candidates[index]) begin
        found = 1'b1;
        pick  = index;
      end
      index = (index == TenantIdxW'(NumTenants - 1)) ? '0 : index + 1'b1;
    end
  end

  always_comb begin
    quantum_d = quantum_q;
    if (issue) begin
      if (new_round) begin
        quantum_d = weight;
      end
      quantum_d[pick] = quantum_d[pick] - 1'b1;
    end
  end

  // Open a slot at most every SlotCycles, giving maint every second slot
  // while requests also wait. A retirement or a walk step queues bank
  // operations too, so no slot starts without bank room.
  assign slot_open = (timer_q == '0);
  assign slot_start = slot_open && bank_room_i && (any_eligible || maint_req_i || retire_pending_i);
  assign give_maint = maint_req_i && (!any_eligible || maint_turn_q);
  assign issue = slot_open && any_eligible && !give_maint;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q      <= '0;
      maint_turn_q <= 1'b0;
      quantum_q    <= '0;
      rr_ptr_q     <= '0;
    end else begin
      if (slot_start) begin
        timer_q <= TimerW'(SlotCycles - 1);
        if (give_maint) begin
          maint_turn_q <= 1'b0;
        end else if (issue && maint_req_i) begin
          maint_turn_q <= 1'b1;
        end
      end else if (!slot_open) begin
        timer_q <= timer_q - 1'b1;
      end
      quantum_q <= quantum_d;
      if (issue) begin
        rr_ptr_q <= (pick == TenantIdxW'(NumTenants - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  // Move queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (accept && (in_tenant == TenantIdxW'(tenant))) begin
          wr_ptr_q[tenant] <= wr_ptr_q[tenant] + 1'b1;
        end
        if (issue && (pick == TenantIdxW'(tenant))) begin
          rd_ptr_q[tenant] <= rd_ptr_q[tenant] + 1'b1;
        end
        count_q[tenant] <= count_q[tenant] +
                           QueueCountW'(accept && (in_tenant == TenantIdxW'(tenant))) -
                           QueueCountW'(issue && (pick == TenantIdxW'(tenant)));
      end
    end
  end

  // Take the response row and MSHR reservation in the decision cycle
  assign rsp_take_o = '{
          valid: issue,
          tenant: tenant_t'(pick),
          tag: head[pick].tag,
          opcode: head[pick].opcode
      };

  assign mshr_reserve_o = '{valid: issue, tenant: tenant_t'(pick)};

  // Register the slot, the credit return, the error and the stall events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= '0;
      req_credit_o <= '0;
      err_o        <= '0;
      stall_o      <= '0;
    end else begin
      slot_q.valid <= slot_start;
      slot_q.req_valid <= issue;
      slot_q.maint_valid <= slot_start && give_maint;
      slot_q.issue.tenant <= tenant_t'(pick);
      slot_q.issue.key.table_id <= head[pick].table_id;
      slot_q.issue.key.row <= head[pick].row;
      slot_q.issue.tag <= head[pick].tag;
      slot_q.issue.opcode <= head[pick].opcode;
      slot_q.issue.rid <= rsp_free_rid_i;
      slot_q.issue.epoch <= head[pick].epoch;
      req_credit_o <= NumTenants'(issue) << pick;
      err_o <= '{
          valid: req_valid_i && !accept,
          code: ERR_NO_CREDIT,
          tenant: req_tenant_i,
          key: '{table_id: req_table_i, row: req_row_i}
      };
      stall_o <= head_valid & ~eligible;
    end
  end

  assign slot_o = slot_q;

  // Build the payload buffer only where updates exist
  if (Training) begin : g_payload
    bzt_ingress_payload #(
        .NumTenants(NumTenants)
    ) u_payload (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .pay_tvalid_i (pay_tvalid_i),
        .pay_tready_o (pay_tready_o),
        .pay_tdata_i  (pay_tdata_i),
        .pay_tid_i    (pay_tid_i),
        .pay_tlast_i  (pay_tlast_i),
        .pay_credit_o (pay_credit_o),
        .err_o        (pay_err_o),
        .ready_o      (pay_ready),
        .move_i       (issue && (head[pick].opcode == OP_UPDATE)),
        .move_tenant_i(pick),
        .move_rid_i   (rsp_free_rid_i),
        .pay_wr_o     (pay_wr_o)
    );
  end else begin : g_no_payload
    logic unused_payload;
    assign unused_payload = ^{pay_tvalid_i, pay_tdata_i, pay_tid_i, pay_tlast_i};
    assign pay_tready_o   = 1'b0;
    assign pay_credit_o   = '0;
    assign pay_err_o      = '0;
    assign pay_ready      = '0;
    assign pay_wr_o       = '0;
  end

  // Use only the weights of the tenant configuration
  logic unused_cfg;
  assign unused_cfg = ^tenant_cfg_i;

  `BZT_ASSERT(SlotSpacing, slot_o.valid |-> !$past(slot_o.valid, 1) && !$past(slot_o.valid, 2)
                           && !$past(slot_o.valid, 3))
  `BZT_ASSERT(SlotCarriesOne, slot_o.valid |-> !(slot_o.req_valid && slot_o.maint_valid))
  `BZT_ASSERT(SlotFieldsValid, (slot_o.req_valid || slot_o.maint_valid) |-> slot_o.valid)
  `BZT_ASSERT(IssueEligible, issue |-> eligible[pick])
  `BZT_ASSERT(TakeAllowed,
              rsp_take_o.valid |-> rsp_can_take_i[pick] && mshr_can_take_i[pick] && bank_room_i)
  `BZT_ASSERT(FreeRidInRange, issue |-> (32'(rsp_free_rid_i) < NumRespRows))
  `BZT_ASSERT(UpdateOnlyInTraining, (issue && !Training) |-> (head[pick].opcode == OP_LOOKUP))
  `BZT_ASSERT_KNOWN(SlotValidKnown, slot_o.valid)
  `BZT_ASSERT_KNOWN(AcceptKnown, accept_o)

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_checks
    `BZT_ASSERT(QueueCountInRange, count_q[tenant] <= QueueCountW'(ReqQueueDepth))
    `BZT_ASSERT(QueuePointersAgree,
                QueueIdxW'(wr_ptr_q[tenant] - rd_ptr_q[tenant]) == QueueIdxW'(count_q[tenant]))
  end

endmodule

// Adagrad intake and admission

module bzt_ada_intake
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants
) (
    input logic clk_i,
    input logic rst_ni,

    // Host request port
    input  logic                     host_req_valid_i,
    output logic                     host_req_ready_o,
    input  tenant_t                  host_req_tenant_i,
    input  table_t                   host_req_table_i,
    input  row_t                     host_req_row_i,
    input  tag_t                     host_req_tag_i,
    input  opcode_e                  host_req_opcode_i,
    output logic    [NumTenants-1:0] host_req_credit_o,

    // Host payload port
    input  logic                     host_pay_tvalid_i,
    output logic                     host_pay_tready_o,
    input  data_t                    host_pay_tdata_i,
    input  tenant_t                  host_pay_tid_i,
    input  logic                     host_pay_tlast_i,
    output logic    [NumTenants-1:0] host_pay_credit_o,

    // Settings from csr
    input logic                           enable_i,
    input tenant_t                        tenant_i,
    input ada_table_cfg_t [NumTables-1:0] table_cfg_i,
    input fp32_t                          lr_i,
    input fp32_t                          eps_i,
    input logic                           fence_i,

    // Admitted requests to issue and state
    output ada_flight_t flight_o,
    input  logic        flight_pop_i,
    output ada_admit_t  admit_o,

    // Row reads into norm
    output ada_norm_beat_t norm_beat_o,
    output data_t          norm_data_o,

    // Frame, row reads and releases of scale
    output frame_phase_t phase_o,
    input  ada_grad_rd_t grad_rd_i,
    output data_t        grad_data_o,
    input  logic         release_i,

    // Errors and status to csr
    output ada_err_evt_t req_err_o,
    output ada_err_evt_t pay_err_o,
    output ada_err_evt_t admit_err_o,
    output logic         ctr_stall_o,
    output logic         intake_idle_o
);

  `include "bzt_assert.svh"

  localparam int unsigned QueueCountW = $clog2(AdaIntakeDepth + 1);
  localparam int unsigned BodyDepth = AdaIntakeDepth - 1;
  localparam int unsigned BodyIdxW = $clog2(BodyDepth);

  typedef struct packed {
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
  } intake_entry_t;

  // ---------------------------------------------------------------------------
  // Frame counter
  // ---------------------------------------------------------------------------

  frame_phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign phase_o = phase_q;

  // ---------------------------------------------------------------------------
  // Request input register
  // ---------------------------------------------------------------------------

  logic          in_valid_q;
  tenant_t       in_tenant_q;
  intake_entry_t in_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= host_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_req_valid_i) begin
      in_tenant_q <= host_req_tenant_i;
      in_entry_q <= '{
          table_id: host_req_table_i,
          row: host_req_row_i,
          tag: host_req_tag_i,
          opcode: host_req_opcode_i
      };
    end
  end

  // Drive the ready from the reset itself, because the input register takes
  // a request from the first cycle after reset, as the cache does, and a
  // registered ready could only rise one cycle later. The reset comes from
  // the integrator's synchronizer, so the port still starts at a register.
  assign host_req_ready_o = rst_ni;

  // ---------------------------------------------------------------------------
  // Intake queue
  // ---------------------------------------------------------------------------

  // Keep the head in its own register, so that admission reads it without a
  // pointer, and the entries behind it in a ring. A request is written into
  // the ring whenever it is accepted, so that only the pointers and the head
  // depend on the admission.
  intake_entry_t [  BodyDepth-1:0] body_q;
  logic          [   BodyIdxW-1:0] body_wr_q;
  logic          [   BodyIdxW-1:0] body_rd_q;
  logic          [QueueCountW-1:0] body_count_q;
  logic          [QueueCountW-1:0] count_q;
  intake_entry_t                   head_q;
  intake_entry_t                   head_d;
  intake_entry_t                   body_head;
  logic          [  NumTables-1:0] head_table_q;
  logic                            head_valid_q;
  logic                            body_empty;
  logic                            head_load;
  logic                            to_head;
  logic                            in_own;
  logic                            queue_full;
  logic                            accept;
  logic                            admit;
  ada_err_evt_t                    req_err_q;

  assign in_own = (in_tenant_q == tenant_i);
  assign queue_full = (count_q == QueueCountW'(AdaIntakeDepth));
  assign accept = in_valid_q && in_own && !queue_full;

  assign body_empty = (body_count_q == '0);
  assign head_load = admit || !head_valid_q;
  assign to_head = accept && body_empty && head_load;

  function automatic logic [BodyIdxW-1:0] next_body(input logic [BodyIdxW-1:0] index);
    return (index == BodyIdxW'(BodyDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_wr_q    <= '0;
      body_rd_q    <= '0;
      body_count_q <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (accept && !to_head) begin
        body_wr_q <= next_body(body_wr_q);
      end
      if (head_load && !body_empty) begin
        body_rd_q <= next_body(body_rd_q);
      end
      // Form each count for both outcomes of the admission, which arrives
      // late, and pick one last
      if (head_load) begin
        body_count_q <= body_count_q + QueueCountW'(accept && !body_empty) -
            QueueCountW'(!body_empty);
      end else begin
        body_count_q <= body_count_q + QueueCountW'(accept);
      end
      count_q <= admit ? count_q + QueueCountW'(accept) - 1'b1 : count_q + QueueCountW'(accept);
      if (head_load) begin
        head_valid_q <= !body_empty || accept;
      end
    end
  end

  // Read the oldest ring entry without indexing past the ring's 15 entries
  always_comb begin
    body_head = '0;
    for (int entry = 0; entry < BodyDepth; entry++) begin
      if (body_rd_q == BodyIdxW'(entry)) begin
        body_head = body_q[entry];
      end
    end
  end

  assign head_d = body_empty ? in_entry_q : body_head;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      body_q[body_wr_q] <= in_entry_q;
    end
    if (head_load) begin
      head_q       <= head_d;
      head_table_q <= NumTables'(1) << head_d.table_id;
    end
  end

  // Refuse a request of another tenant first, then one without room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_err_q <= '0;
    end else begin
      req_err_q <= '{
          valid: in_valid_q && !accept,
          code: in_own ? ADA_ERR_NO_CREDIT : ADA_ERR_REQ_TENANT,
          tag: in_entry_q.tag,
          table_id: in_entry_q.table_id,
          row: in_entry_q.row
      };
    end
  end

  assign req_err_o = req_err_q;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  intake_entry_t                     head;
  ada_table_cfg_t                    head_cfg;
  logic                              head_valid;
  logic                              head_update;
  logic                              fence_block;
  logic                              flight_room;
  logic                              row_ready;
  logic                              place_free;
  buf_row_t                          admit_row;
  logic                              update_ready;
  logic                              take;
  logic                              stall;
  logic                              in_range;
  ada_kind_e                         kind;
  state_addr_t                       state_addr;
  logic           [FlightCountW-1:0] flight_free_q;

  assign head = head_q;

  // Select the head's table settings with a one-hot register, which keeps the
  // decode of the table off the admission path
  always_comb begin
    head_cfg = '0;
    for (int index = 0; index < NumTables; index++) begin
      head_cfg |= table_cfg_i[index] & {$bits(ada_table_cfg_t) {head_table_q[index]}};
    end
  end

  assign head_valid = head_valid_q;
  assign head_update = (head.opcode == OP_UPDATE);
  assign fence_block = fence_i && head_cfg.adagrad;
  assign flight_room = (flight_free_q != '0);

  // Admit updates in phase 0 only, with a whole row and a place
  assign update_ready = (phase_q == '0) && row_ready && place_free && !fence_block;
  assign admit = head_valid && enable_i && flight_room && (!head_update || update_ready);
  assign take = admit && head_update;

  // Count a wait for resources, but not for the frame or for enable
  assign stall = head_valid && enable_i &&
                 (!flight_room || (head_update && (!row_ready || !place_free || fence_block)));

  // Decide the kind and the state word from the settings in this cycle
  assign in_range = (head.row < row_t'(head_cfg.state_rows));

  always_comb begin
    if (!head_update) begin
      kind = ADA_KIND_LOOKUP;
    end else if (!head_cfg.adagrad) begin
      kind = ADA_KIND_RAW;
    end else if (!in_range) begin
      kind = ADA_KIND_RANGE;
    end else begin
      kind = ADA_KIND_STEP;
    end
  end

  assign state_addr = head_cfg.state_base + state_addr_t'(head.row);

  // Count free flight queue entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_free_q <= FlightCountW'(AdaFlightDepth);
    end else begin
      flight_free_q <= admit ? flight_free_q + FlightCountW'(flight_pop_i) - 1'b1 :
          flight_free_q + FlightCountW'(flight_pop_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Admission outputs
  // ---------------------------------------------------------------------------

  logic                        flight_valid_q;
  logic                        admit_valid_q;
  logic                        range_valid_q;
  ada_admit_t                  admit_q;
  logic       [NumTenants-1:0] req_credit_q;
  logic       [NumTenants-1:0] pay_credit_q;
  logic                        stall_q;
  logic                        idle_q;
  logic                        buffer_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= 1'b0;
      admit_valid_q  <= 1'b0;
      range_valid_q  <= 1'b0;
      req_credit_q   <= '0;
      pay_credit_q   <= '0;
      stall_q        <= 1'b0;
      idle_q         <= 1'b1;
    end else begin
      flight_valid_q <= admit;
      admit_valid_q  <= take;
      range_valid_q  <= take && (kind == ADA_KIND_RANGE);
      req_credit_q   <= NumTenants'(admit) << tenant_i;
      pay_credit_q   <= NumTenants'(take) << tenant_i;
      stall_q        <= stall;
      idle_q         <= !in_valid_q && (count_q == '0) && buffer_idle;
    end
  end

  // Load the fields every cycle, without reset, to keep the admission off
  // their enables. They are read only with their valid bits.
  always_ff @(posedge clk_i) begin
    admit_q <= '{
        valid: 1'b1,
        kind: kind,
        format: head_cfg.format,
        buf_row: admit_row,
        addr: (kind == ADA_KIND_STEP) ? state_addr : '0,
        lr: lr_i,
        eps: eps_i,
        tag: head.tag,
        table_id: head.table_id,
        row: head.row
    };
  end

  always_comb begin
    flight_o = '{
        valid: flight_valid_q,
        kind: admit_q.kind,
        tag: admit_q.tag,
        table_id: admit_q.table_id,
        row: admit_q.row
    };
    admit_o = admit_q;
    admit_o.valid = admit_valid_q;
    admit_err_o = '{
        valid: range_valid_q,
        code: ADA_ERR_STATE_RANGE,
        tag: admit_q.tag,
        table_id: admit_q.table_id,
        row: admit_q.row
    };
  end

  assign host_req_credit_o = req_credit_q;
  assign host_pay_credit_o = pay_credit_q;
  assign ctr_stall_o       = stall_q;
  assign intake_idle_o     = idle_q;

  // ---------------------------------------------------------------------------
  // Gradient buffer
  // ---------------------------------------------------------------------------

  bzt_ada_intake_buffer u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_pay_tvalid_i(host_pay_tvalid_i),
      .host_pay_tready_o(host_pay_tready_o),
      .host_pay_tdata_i (host_pay_tdata_i),
      .host_pay_tid_i   (host_pay_tid_i),
      .host_pay_tlast_i (host_pay_tlast_i),
      .tenant_i         (tenant_i),
      .pay_err_o        (pay_err_o),
      .row_ready_o      (row_ready),
      .place_free_o     (place_free),
      .admit_row_o      (admit_row),
      .take_i           (take),
      .take_step_i      (take && (kind == ADA_KIND_STEP)),
      .take_format_i    (head_cfg.format),
      .norm_beat_o      (norm_beat_o),
      .norm_data_o      (norm_data_o),
      .grad_rd_i        (grad_rd_i),
      .grad_data_o      (grad_data_o),
      .release_i        (release_i),
      .idle_o           (buffer_idle)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsFitCredits, (NumTenants >= 1) && (NumTenants <= MaxTenants))

  // Queue and flight entries
  `BZT_ASSERT(QueueCountInRange, count_q <= QueueCountW'(AdaIntakeDepth))
  `BZT_ASSERT(QueueNoOverflow, accept |-> !queue_full)
  `BZT_ASSERT(AdmitHasHead, admit |-> head_valid)
  `BZT_ASSERT(BodyCountInRange, body_count_q <= QueueCountW'(BodyDepth))
  `BZT_ASSERT(BodyPointersInRange, (32'(body_wr_q) < BodyDepth) && (32'(body_rd_q) < BodyDepth))
  `BZT_ASSERT(CountMatchesParts, count_q == body_count_q + QueueCountW'(head_valid_q))
  `BZT_ASSERT(HeadFilledFirst, !head_valid_q |-> body_empty)
  `BZT_ASSERT(HeadTableOneHot,
              head_valid_q |-> (head_table_q == (NumTables'(1) << head_q.table_id)))
  `BZT_ASSERT(FlightFreeInRange, flight_free_q <= FlightCountW'(AdaFlightDepth))
  `BZT_ASSERT(FlightPopHasEntry, flight_pop_i |-> (flight_free_q != FlightCountW'(AdaFlightDepth)))

  // Admission rules
  `BZT_ASSERT(AdmitEnabled, admit |-> enable_i && flight_room)
  `BZT_ASSERT(TakeInPhaseZero, take |-> (phase_q == '0) && row_ready && place_free)
  `BZT_ASSERT(TakeNotFenced, take |-> !(fence_i && head_cfg.adagrad))
  `BZT_ASSERT(AdmitAfterPhaseZero, admit_o.valid |-> (phase_q == frame_phase_t'(1)))
  `BZT_ASSERT(AdmitIsFlight, admit_o.valid |-> flight_o.valid && (admit_o.kind == flight_o.kind))
  `BZT_ASSERT(FlightKindMatchesAdmit,
              flight_o.valid && (flight_o.kind != ADA_KIND_LOOKUP) |-> admit_o.valid)
  `BZT_ASSERT(RangeErrorOnRange,
              admit_err_o.valid |-> admit_o.valid && (admit_o.kind == ADA_KIND_RANGE))

  // Credit pulses go to the engine's tenant, the payload credit with its update
  `BZT_ASSERT_ONEHOT0(ReqCreditOneHot, host_req_credit_o)
  `BZT_ASSERT_ONEHOT0(PayCreditOneHot, host_pay_credit_o)
  `BZT_ASSERT(ReqCreditAtAdmit, (host_req_credit_o != '0) == flight_o.valid)
  `BZT_ASSERT(PayCreditAtTake, (host_pay_credit_o != '0) == admit_o.valid)
  `BZT_ASSERT(PayCreditWithReq,
              (host_pay_credit_o != '0) |-> (host_pay_credit_o == host_req_credit_o))

  // Scale reads each beat in its own phase
  `BZT_ASSERT(GradReadPhase,
              grad_rd_i.valid |-> (phase_q == frame_phase_t'(ScaleReadPhase + 32'(grad_rd_i.beat))))

  // The request port takes a request from the first cycle after reset, the
  // payload port from the second
  `BZT_ASSERT(ReqReadyOutOfReset, host_req_ready_o)
  `BZT_ASSERT(ReadyStays, $past(host_pay_tready_o) |-> host_pay_tready_o)
  `BZT_ASSERT(PayReadyAfterReq, host_pay_tready_o |-> $past(host_req_ready_o))
  `BZT_ASSERT(FirstRequestTaken, (in_valid_q && !$past(host_pay_tready_o) && in_own) |-> accept)

  `BZT_ASSERT_KNOWN(ReqValidKnown, host_req_valid_i)
  `BZT_ASSERT_KNOWN(PayValidKnown, host_pay_tvalid_i)
  `BZT_ASSERT_KNOWN(FlightValidKnown, flight_o.valid)
  `BZT_ASSERT_KNOWN(AdmitValidKnown, admit_o.valid)
  `BZT_ASSERT_KNOWN(CreditsKnown, {host_req_credit_o, host_pay_credit_o})
  `BZT_ASSERT_KNOWN(SettingsKnown, {enable_i, fence_i, tenant_i})
  `BZT_ASSERT_KNOWN(FlightPopKnown, flight_pop_i)
  `BZT_ASSERT(AdmitSettingsKnown, admit |-> !$isunknown(head) && !$isunknown(head_cfg))

`ifndef SYNTHESIS
  // Requests taken and not yet admitted, and rows kept whose credit has not
  // been returned, never exceed the host's credits
  intake_entry_t taken_q[$];
  int unsigned req_credits_owed_q;
  int unsigned pay_credits_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q.delete();
      req_credits_owed_q <= 0;
      pay_credits_owed_q <= 0;
    end else begin
      if (admit && (taken_q.size() != 0)) begin
        void'(taken_q.pop_front());
      end
      if (accept) begin
        taken_q.push_back(in_entry_q);
      end
      req_credits_owed_q <= req_credits_owed_q + 32'(accept) - 32'(host_req_credit_o != '0);
      pay_credits_owed_q <= pay_credits_owed_q + 32'(u_buffer.keep && u_buffer.first_beat) -
          32'(host_pay_credit_o != '0);
    end
  end

  // Admission takes the oldest request taken
  `BZT_ASSERT(AdmitInAcceptOrder, admit |-> (taken_q.size() != 0) && (head == taken_q[0]))
  `BZT_ASSERT(QueueMatchesTaken, 32'(count_q) == taken_q.size())
  `BZT_ASSERT(ReqCreditsInRange, req_credits_owed_q <= AdaIntakeDepth)
  `BZT_ASSERT(PayCreditsInRange, pay_credits_owed_q <= AdaPendingRows)
  `BZT_ASSERT(ReqCreditReturnsTaken, (host_req_credit_o != '0) |-> (req_credits_owed_q != 0))
  `BZT_ASSERT(PayCreditReturnsKept, (host_pay_credit_o != '0) |-> (pay_credits_owed_q != 0))
`endif

  `BZT_COVER(LookupBehindLookup, flight_o.valid && admit)
  `BZT_COVER(QueueFull, queue_full)
  `BZT_COVER(RequestRefused, in_valid_q && !accept)
  `BZT_COVER(FirstCycleRequest, in_valid_q && !$past(host_pay_tready_o))
  `BZT_COVER(FenceHoldsUpdate, head_valid && head_update && fence_block && enable_i)
  `BZT_COVER(RangeAdmitted, admit_err_o.valid)

endmodule

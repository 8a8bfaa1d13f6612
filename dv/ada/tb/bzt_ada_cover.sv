// Adagrad engine test plan cover points

// The groups sit in a class, as in the other harnesses' cover points, so that each bound instance
// samples its own variables. Every value is taken at the engine's ports and registers.
package bzt_ada_cover_pkg;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  class bzt_ada_cover_groups;

    // Sample values, set before each sample() call
    format_e format;
    int      table_kind;
    int      place;
    int      kind;

    // Updates at admission by the table's format and Adagrad bit
    covergroup ada_update_cg;
      format_cp: coverpoint format {
        bins fp32 = {FMT_FP32};
        bins bf16 = {FMT_BF16};
      }
      table_cp: coverpoint table_kind {
        bins adagrad = {0};
        bins raw = {1};
      }
      update_x: cross format_cp, table_cp;
    endgroup

    // Updates of Adagrad tables at admission by the row's place in the state region
    covergroup ada_region_cg;
      format_cp: coverpoint format {
        bins fp32 = {FMT_FP32};
        bins bf16 = {FMT_BF16};
      }
      place_cp: coverpoint place {
        bins first_row = {0};
        bins middle = {1};
        bins last_row = {2};
        bins beyond = {3};
      }
      region_x: cross format_cp, place_cp;
    endgroup

    // Requests taken on the row request port
    covergroup ada_request_cg;
      kind_cp: coverpoint kind {
        bins lookup = {0};
        bins stepped_update = {1};
        bins raw_update = {2};
      }
    endgroup

    // State commands taken, and poisoned state used by updates
    covergroup ada_state_cg;
      event_cp: coverpoint kind {
        bins init = {0};
        bins write = {1};
        bins read = {2};
        bins fence_meets_admitted_update = {3};
        bins poison_from_store = {4};
        bins poison_forwarded = {5};
      }
    endgroup

    // Responses of the engine's own, and row server errors on stepped updates
    covergroup ada_response_cg;
      outcome_cp: coverpoint kind {
        bins own_decerr = {0};
        bins own_poison = {1};
        bins row_poison = {2};
        bins row_decerr = {3};
      }
    endgroup

    // Queues and credits at their limits
    covergroup ada_flow_cg;
      event_cp: coverpoint kind {
        bins intake_full = {0};
        bins gradient_buffer_full = {1};
        bins flight_full = {2};
        bins no_request_credit = {3};
        bins no_payload_credit = {4};
      }
    endgroup

    // Register writes refused
    covergroup ada_register_cg;
      write_cp: coverpoint kind {
        bins tenant_refused = {0};
        bins region_refused = {1};
      }
    endgroup

    // Codes read from ERR_STATUS
    covergroup ada_error_log_cg;
      code_cp: coverpoint kind {
        bins state_poison = {ADA_ERR_STATE_POISON};
        bins state_range = {ADA_ERR_STATE_RANGE};
        bins row_poison = {ADA_ERR_ROW_POISON};
        bins row_decerr = {ADA_ERR_ROW_DECERR};
        bins rsp_stray = {ADA_ERR_RSP_STRAY};
        bins no_credit = {ADA_ERR_NO_CREDIT};
        bins no_pay_credit = {ADA_ERR_NO_PAY_CREDIT};
        bins req_tenant = {ADA_ERR_REQ_TENANT};
        bins pay_tenant = {ADA_ERR_PAY_TENANT};
        bins tenant = {ADA_ERR_TENANT};
      }
    endgroup

    function new();
      ada_update_cg = new();
      ada_region_cg = new();
      ada_request_cg = new();
      ada_state_cg = new();
      ada_response_cg = new();
      ada_flow_cg = new();
      ada_register_cg = new();
      ada_error_log_cg = new();
    endfunction

  endclass

endpackage

module bzt_ada_cover
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_ada_cover_pkg::*;
#(
  parameter int unsigned NumTenants = MaxTenants,
  parameter int unsigned ReqCredits = AdaDefaultReqCredits,
  parameter int unsigned PayCredits = AdaDefaultPayCredits
) (
  input logic clk_i,
  input logic rst_ni,

  // Host side
  input logic                  host_req_valid_i,
  input logic                  host_req_ready_i,
  input req_t                  host_req_i,
  input logic [NumTenants-1:0] host_req_credit_i,
  input logic                  host_pay_tvalid_i,
  input logic                  host_pay_tready_i,
  input tenant_t               host_pay_tid_i,
  input logic [NumTenants-1:0] host_pay_credit_i,
  input logic                  host_rsp_tvalid_i,
  input logic                  host_rsp_tready_i,
  input tenant_t               host_rsp_tid_i,
  input logic                  host_rsp_tlast_i,
  input rsp_user_t             host_rsp_tuser_i,

  // Row side
  input logic                  row_req_valid_i,
  input logic                  row_req_ready_i,
  input req_t                  row_req_i,
  input logic [NumTenants-1:0] row_req_credit_i,
  input logic                  row_pay_tvalid_i,
  input logic                  row_pay_tready_i,
  input logic                  row_pay_tlast_i,
  input logic [NumTenants-1:0] row_pay_credit_i,
  input logic                  row_rsp_tvalid_i,
  input logic                  row_rsp_tready_i,
  input tenant_t               row_rsp_tid_i,
  input logic                  row_rsp_tlast_i,
  input rsp_user_t             row_rsp_tuser_i,

  // Registers
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic [ApbAddrW-1:0] paddr_i,
  input logic [31:0]         pwdata_i,
  input logic [3:0]          pstrb_i,
  input logic [31:0]         prdata_i
);

  // An update takes the state from the update before it when that update is
  // of the same word and was admitted at most this many cycles earlier, so
  // that its write comes after this update's read
  localparam int ForwardCycles = AdmitToStateWrite - AdmitToStateRead;

  // Admitted request, kept until it leaves on the row request port or the engine answers it
  typedef struct {
    tag_t      tag;
    ada_kind_e kind;
    bit        forwarded;
  } flight_t;

  // Build the groups at the first clock edge, since only the running harness has a clock
  bzt_ada_cover_groups groups;
  bit built;

  initial begin
    @(posedge clk_i);
    groups = new();
    built = 1'b1;
  end

  // Registers as written at the APB port
  tenant_t      tenant;
  bit           adagrad     [NumTables];
  format_e      formats     [NumTables];
  int unsigned  state_base  [NumTables];
  int unsigned  state_rows  [NumTables];

  // Requests taken into the intake queue and the request of the cycle before
  req_t         intake[$];
  bit           prev_taken;
  req_t         prev_req;

  // Payload rows held for their updates, and the framing of the tenant's beats
  int           rows_held;
  int           pay_beat;
  bit           prev_first_beat;

  // Admitted requests, and updates admitted whose payload has not left or been answered
  flight_t      flight[$];
  int           places;
  int           row_pay_beat;
  longint       cycle;
  longint       last_step_cycle;
  int unsigned  last_step_word;
  bit           any_step;

  // Downstream credits and the kind of the last request sent with each tag
  int           req_credits;
  int           pay_credits;
  bit           req_prev_valid;
  bit           req_prev_taken;
  bit           stepped_tag [1 << TagW];

  // Conditions sampled once each time they begin
  bit           intake_full_q;
  bit           buffer_full_q;
  bit           flight_full_q;
  bit           no_request_credit_q;
  bit           no_payload_credit_q;

  function automatic void sample_event(input int kind, input int group);
    groups.kind = kind;
    case (group)
      0: groups.ada_request_cg.sample();
      1: groups.ada_state_cg.sample();
      2: groups.ada_response_cg.sample();
      3: groups.ada_flow_cg.sample();
      4: groups.ada_register_cg.sample();
      default: groups.ada_error_log_cg.sample();
    endcase
  endfunction

  // Admit the head of the intake queue with the settings in force
  function automatic void admit();
    req_t    head;
    flight_t entry;
    int unsigned word;
    if (intake.size() == 0) return;
    head = intake.pop_front();
    entry.tag = head.tag;
    entry.forwarded = 1'b0;
    if (head.opcode == OP_LOOKUP) entry.kind = ADA_KIND_LOOKUP;
    else if (!adagrad[head.table_id]) entry.kind = ADA_KIND_RAW;
    else if (32'(head.row) >= state_rows[head.table_id]) entry.kind = ADA_KIND_RANGE;
    else entry.kind = ADA_KIND_STEP;

    if (head.opcode == OP_UPDATE) begin
      places++;
      groups.format = formats[head.table_id];
      groups.table_kind = adagrad[head.table_id] ? 0 : 1;
      groups.ada_update_cg.sample();
      if (adagrad[head.table_id]) begin
        if (entry.kind == ADA_KIND_RANGE) groups.place = 3;
        else if (head.row == '0) groups.place = 0;
        else if (32'(head.row) == state_rows[head.table_id] - 1) groups.place = 2;
        else groups.place = 1;
        groups.ada_region_cg.sample();
      end
    end

    // The last stepped update decides whether this one takes its value
    if (entry.kind == ADA_KIND_STEP) begin
      word = state_base[head.table_id] + 32'(head.row);
      entry.forwarded = any_step && last_step_word == word && cycle - last_step_cycle <= ForwardCycles;
      any_step = 1'b1;
      last_step_word = word;
      last_step_cycle = cycle;
    end
    flight.push_back(entry);
  endfunction

  // Register accesses at the access cycle
  function automatic void watch_registers();
    logic [ApbAddrW-1:0] word;
    int table_id;
    word = {paddr_i[ApbAddrW-1:2], 2'b00};
    if (!(psel_i && penable_i && pready_i)) return;

    if (!pwrite_i) begin
      if (word == AdaRegErrStatus && prdata_i[AdaErrStatusValid])
        sample_event(int'(prdata_i[AdaErrStatusCodeLsb+:4]), 5);
      return;
    end
    if (pstrb_i != 4'hF) return;

    if (word >= AdaRegTableBase && word < AdaRegTableBase + ApbAddrW'(NumTables * AdaTableStride)) begin
      table_id = int'(word - AdaRegTableBase) / AdaTableStride;
      case (word - AdaRegTableBase - ApbAddrW'(table_id * AdaTableStride))
        AdaRegTableCtrl: if (!pslverr_i) begin
          adagrad[table_id] = pwdata_i[AdaTableCtrlAdagrad];
          formats[table_id] = format_e'(pwdata_i[AdaTableCtrlFormat]);
        end
        AdaRegTableStateBase:
          if (pslverr_i) sample_event(1, 4);
          else state_base[table_id] = 32'(pwdata_i[StateAddrW-1:0]);
        AdaRegTableStateRows:
          if (pslverr_i) sample_event(1, 4);
          else state_rows[table_id] = 32'(pwdata_i[StateCountW-1:0]);
        default: ;
      endcase
    end

    if (word == AdaRegTenant) begin
      if (pslverr_i) sample_event(0, 4);
      else tenant = tenant_t'(pwdata_i[TenantW-1:0]);
    end

    if (word == AdaRegStateCmd && !pslverr_i) begin
      case (state_op_e'(pwdata_i[1:0]))
        STATE_OP_INIT: sample_event(0, 1);
        STATE_OP_WRITE: sample_event(1, 1);
        STATE_OP_READ: sample_event(2, 1);
        default: ;
      endcase
      // A fence meets a stepped update whose state write is still to come
      if (pwdata_i[0] && any_step && cycle - last_step_cycle < FenceDrainCycles) sample_event(3, 1);
    end
  endfunction

  // Requests and payload rows into the intake, admissions by credit pulse
  function automatic void watch_host();
    bit first_beat;

    // Admissions come before the requests of the cycle before, as the specification counts them
    if (int'(tenant) < NumTenants && host_req_credit_i[tenant]) admit();
    if (int'(tenant) < NumTenants && host_pay_credit_i[tenant] && rows_held > 0) rows_held--;
    if (prev_taken) begin
      if (prev_req.tenant == tenant && intake.size() < AdaIntakeDepth) intake.push_back(prev_req);
    end
    if (prev_first_beat) begin
      if (rows_held < AdaPendingRows) rows_held++;
    end
    if (intake.size() == AdaIntakeDepth && !intake_full_q) sample_event(0, 3);
    intake_full_q = intake.size() == AdaIntakeDepth;

    prev_taken = host_req_valid_i && host_req_ready_i;
    prev_req = host_req_i;
    first_beat = 1'b0;
    if (host_pay_tvalid_i && host_pay_tready_i && host_pay_tid_i == tenant) begin
      first_beat = pay_beat == 0;
      pay_beat = (pay_beat + 1) % BeatsPerRow;
    end
    prev_first_beat = first_beat;
  endfunction

  // Requests, payloads and credits on the row side, and the responses to the host
  function automatic void watch_row_side();
    bit fresh;
    int waiting_updates;

    // Requests leave the flight list in order
    fresh = row_req_valid_i && (!req_prev_valid || req_prev_taken);
    if (fresh) begin
      req_credits--;
      if (row_req_i.opcode == OP_UPDATE) pay_credits--;
    end
    req_prev_valid = row_req_valid_i;
    req_prev_taken = row_req_valid_i && row_req_ready_i;
    if (int'(tenant) < NumTenants && row_req_credit_i[tenant] && req_credits < ReqCredits) req_credits++;
    if (int'(tenant) < NumTenants && row_pay_credit_i[tenant] && pay_credits < PayCredits) pay_credits++;
    if (row_req_valid_i && row_req_ready_i) begin
      foreach (flight[index]) begin
        if (flight[index].tag == row_req_i.tag && flight[index].kind inside {ADA_KIND_LOOKUP, ADA_KIND_STEP,
                                                                               ADA_KIND_RAW}) begin
          stepped_tag[row_req_i.tag] = flight[index].kind == ADA_KIND_STEP;
          sample_event(flight[index].kind == ADA_KIND_LOOKUP ? 0 : flight[index].kind == ADA_KIND_STEP ? 1 : 2,
                       0);
          flight.delete(index);
          break;
        end
      end
    end

    if (row_pay_tvalid_i && row_pay_tready_i) begin
      row_pay_beat = (row_pay_beat + 1) % BeatsPerRow;
      if (row_pay_beat == 0 && places > 0) places--;
    end

    // Responses of the engine's own answer an update that has not left
    if (host_rsp_tvalid_i && host_rsp_tready_i && host_rsp_tlast_i && host_rsp_tid_i == tenant &&
        host_rsp_tuser_i.opcode == OP_UPDATE && host_rsp_tuser_i.status inside {ST_POISON, ST_DECERR}) begin
      foreach (flight[index]) begin
        if (flight[index].tag == host_rsp_tuser_i.tag && flight[index].kind inside {ADA_KIND_STEP,
                                                                                      ADA_KIND_RANGE}) begin
          if (host_rsp_tuser_i.status == ST_DECERR) sample_event(0, 2);
          else begin
            sample_event(1, 2);
            sample_event(flight[index].forwarded ? 5 : 4, 1);
          end
          flight.delete(index);
          if (places > 0) places--;
          break;
        end
      end
    end

    // Row server errors on the last request sent with the tag, when it was a stepped update
    if (row_rsp_tvalid_i && row_rsp_tready_i && row_rsp_tlast_i && row_rsp_tid_i == tenant &&
        stepped_tag[row_rsp_tuser_i.tag]) begin
      if (row_rsp_tuser_i.status == ST_POISON) sample_event(2, 2);
      else if (row_rsp_tuser_i.status != ST_OKAY) sample_event(3, 2);
    end

    // Limits, each sampled in its first cycle
    if (rows_held + places >= AdaBufferRows && !buffer_full_q) sample_event(1, 3);
    buffer_full_q = rows_held + places >= AdaBufferRows;
    if (flight.size() >= AdaFlightDepth && !flight_full_q) sample_event(2, 3);
    flight_full_q = flight.size() >= AdaFlightDepth;

    waiting_updates = 0;
    foreach (flight[index]) if (flight[index].kind inside {ADA_KIND_STEP, ADA_KIND_RAW}) waiting_updates++;
    if (req_credits == 0 && flight.size() > 0 && !no_request_credit_q) sample_event(3, 3);
    no_request_credit_q = req_credits == 0 && flight.size() > 0;
    if (pay_credits == 0 && waiting_updates > 0 && !no_payload_credit_q) sample_event(4, 3);
    no_payload_credit_q = pay_credits == 0 && waiting_updates > 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant = '0;
      adagrad = '{default: 1'b0};
      formats = '{default: FMT_FP32};
      state_base = '{default: 0};
      state_rows = '{default: 0};
      intake.delete();
      prev_taken = 1'b0;
      rows_held = 0;
      pay_beat = 0;
      prev_first_beat = 1'b0;
      flight.delete();
      places = 0;
      row_pay_beat = 0;
      any_step = 1'b0;
      req_credits = ReqCredits;
      pay_credits = PayCredits;
      req_prev_valid = 1'b0;
      req_prev_taken = 1'b0;
      stepped_tag = '{default: 1'b0};
      intake_full_q = 1'b0;
      buffer_full_q = 1'b0;
      flight_full_q = 1'b0;
      no_request_credit_q = 1'b0;
      no_payload_credit_q = 1'b0;
    end else begin
      cycle++;
      if (built) begin
        watch_host();
        watch_registers();
        watch_row_side();
      end
    end
  end

endmodule

bind tb_ada_top bzt_ada_cover #(
  .NumTenants(NumTenants),
  .ReqCredits(ReqCredits),
  .PayCredits(PayCredits)
) u_cover (
  .clk_i            (clk),
  .rst_ni           (rst_n),
  .host_req_valid_i (host_req_valid),
  .host_req_ready_i (host_req_ready),
  .host_req_i       (host_req_now),
  .host_req_credit_i(host_req_credit),
  .host_pay_tvalid_i(host_pay_tvalid),
  .host_pay_tready_i(host_pay_tready),
  .host_pay_tid_i   (host_pay_tid),
  .host_pay_credit_i(host_pay_credit),
  .host_rsp_tvalid_i(host_rsp_tvalid),
  .host_rsp_tready_i(host_rsp_tready),
  .host_rsp_tid_i   (host_rsp_tid),
  .host_rsp_tlast_i (host_rsp_tlast),
  .host_rsp_tuser_i (host_rsp_tuser),
  .row_req_valid_i  (row_req_valid),
  .row_req_ready_i  (row_req_ready),
  .row_req_i        (row_req_now),
  .row_req_credit_i (row_req_credit),
  .row_pay_tvalid_i (row_pay_tvalid),
  .row_pay_tready_i (row_pay_tready),
  .row_pay_tlast_i  (row_pay_tlast),
  .row_pay_credit_i (row_pay_credit),
  .row_rsp_tvalid_i (row_rsp_tvalid),
  .row_rsp_tready_i (row_rsp_tready),
  .row_rsp_tid_i    (row_rsp_tid),
  .row_rsp_tlast_i  (row_rsp_tlast),
  .row_rsp_tuser_i  (row_rsp_tuser),
  .psel_i           (psel),
  .penable_i        (penable),
  .pwrite_i         (pwrite),
  .pready_i         (pready),
  .pslverr_i        (pslverr),
  .paddr_i          (paddr),
  .pwdata_i         (pwdata),
  .pstrb_i          (pstrb),
  .prdata_i         (prdata)
);

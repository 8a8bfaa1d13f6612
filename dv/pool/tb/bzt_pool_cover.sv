// Pooling engine test plan cover points

// The groups sit in a class, as in the cache's cover points, so that each bound instance samples its own
// variables. Every value is taken at the engine's ports.
package bzt_pool_cover_pkg;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  class bzt_pool_cover_groups;

    // Sample values, set before each sample() call
    int         size_class;
    direction_e direction;
    format_e    format;
    status_e    status;
    int         kind;

    // Bags by size, direction and format, at the entry with TLAST
    covergroup pool_bag_cg;
      size_cp: coverpoint size_class {
        bins empty = {0};
        bins one = {1};
        bins within_queue = {2};
        bins beyond_queue = {3};
        bins beyond_64 = {4};
      }
      direction_cp: coverpoint direction {
        bins forward = {DIR_FORWARD};
        bins backward = {DIR_BACKWARD};
      }
      format_cp: coverpoint format {
        bins fp32 = {FMT_FP32};
        bins bf16 = {FMT_BF16};
      }
      size_x: cross size_cp, direction_cp, format_cp;
    endgroup

    // Bag status at the last output beat
    covergroup pool_status_cg;
      direction_cp: coverpoint direction {
        bins forward = {DIR_FORWARD};
        bins backward = {DIR_BACKWARD};
      }
      status_cp: coverpoint status {
        bins okay = {ST_OKAY};
        bins poison = {ST_POISON};
        bins decerr = {ST_DECERR};
      }
      status_x: cross direction_cp, status_cp;
    endgroup

    // Index entries by what they send
    covergroup pool_entry_cg;
      kind_cp: coverpoint kind {
        bins lookup = {0};
        bins update = {1};
        bins empty_bag = {2};
        bins empty_in_bag = {3};
        bins refused_format = {4};
        bins refused_direction = {5};
        bins refused_backward = {6};
      }
    endgroup

    // Flow control at its limits
    covergroup pool_flow_cg;
      event_cp: coverpoint kind {
        bins ring_full = {0};
        bins output_stops_issue = {1};
        bins gradient_buffer_full = {2};
        bins row_before_bag = {3};
        bins row_between_entries = {4};
        bins row_after_entries = {5};
      }
    endgroup

    // TENANT writes with all strobes set, and one with fewer
    covergroup pool_tenant_cg;
      write_cp: coverpoint kind {
        bins changed = {0};
        bins same = {1};
        bins refused = {2};
        bins refused_strobes = {3};
      }
    endgroup

    // Responses by outcome
    covergroup pool_response_cg;
      outcome_cp: coverpoint kind {
        bins okay = {0};
        bins row_poison = {1};
        bins row_decerr = {2};
        bins row_status_3 = {3};
        bins rsp_tag = {4};
        bins rsp_opcode = {5};
        bins rsp_length_short = {6};
        bins rsp_length_long = {7};
        bins other_tenant = {8};
        bins cut_by_tenant_change = {9};
      }
    endgroup

    // Reset with work in flight, and transfers in the first cycle after it
    covergroup pool_reset_cg;
      event_cp: coverpoint kind {
        bins with_requests = {0};
        bins with_payload = {1};
        bins with_output = {2};
        bins first_cycle_apb = {3};
        bins first_cycle_index = {4};
        bins first_cycle_gradient = {5};
        bins first_cycle_response = {6};
        bins first_cycle_credit = {7};
      }
    endgroup

    function new();
      pool_bag_cg = new();
      pool_status_cg = new();
      pool_entry_cg = new();
      pool_flow_cg = new();
      pool_tenant_cg = new();
      pool_response_cg = new();
      pool_reset_cg = new();
    endfunction

  endclass

endpackage

module bzt_pool_cover
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_pool_cover_pkg::*;
#(
  parameter int unsigned NumSlots = MaxSlots,
  parameter int unsigned NumTenants = MaxTenants,
  parameter int unsigned ReqCredits = DefaultReqCredits,
  parameter int unsigned PayCredits = DefaultPayCredits,
  parameter bit Training = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // Index, gradient and output
  input logic           idx_tvalid_i,
  input logic           idx_tready_i,
  input pool_entry_t    idx_tdata_i,
  input logic           idx_tlast_i,
  input logic           grad_tvalid_i,
  input logic           grad_tready_i,
  input logic           out_tvalid_i,
  input logic           out_tready_i,
  input logic           out_tlast_i,
  input pool_out_user_t out_tuser_i,

  // Row port
  input logic                  req_valid_i,
  input logic                  req_ready_i,
  input slot_id_t              req_tag_i,
  input logic                  req_opcode_i,
  input logic [NumTenants-1:0] req_credit_i,
  input logic                  pay_tvalid_i,
  input logic                  pay_tready_i,
  input logic [NumTenants-1:0] pay_credit_i,
  input logic                  rsp_tvalid_i,
  input logic                  rsp_tready_i,
  input tenant_t               rsp_tid_i,
  input logic                  rsp_tlast_i,
  input rsp_user_t             rsp_tuser_i,

  // Registers
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic [ApbAddrW-1:0] paddr_i,
  input logic [31:0]         pwdata_i,
  input logic [3:0]          pstrb_i
);

  // Cycles of output stall and of no new request, with entries waiting, that count as the output's
  // backpressure reaching issue
  localparam int StallWindow = 32;

  // Build the groups at the first clock edge, since only the running harness has a clock
  bzt_pool_cover_groups groups;
  bit built;

  initial begin
    @(posedge clk_i);
    groups = new();
    built = 1'b1;
  end

  // Registers as written at the APB port
  tenant_t              tenant;
  logic [NumTables-1:0] formats;
  bit                   enabled;

  // Bag framing at the index port
  int         bag_entries;
  direction_e bag_direction;
  format_e    bag_format;
  bit         bag_first_empty;

  // Requests, credits and responses as the ports show them
  bit       outstanding[MaxSlots];
  opcode_e  tag_opcode[MaxSlots];
  int       requests_outstanding;
  int       req_credits;
  int       pay_credits;
  bit       req_prev_valid;
  bit       req_prev_taken;
  int       cycles_since_request;
  bit       rsp_following;
  bit       rsp_dropping;
  slot_id_t rsp_tag;
  opcode_e  rsp_opcode;
  int       rsp_beats;

  // Gradient rows against backward bags, payload beats and output stalls
  int grad_beats;
  int rows_done;
  int backward_started;
  int backward_closed;
  int pay_beats;
  int out_stall_cycles;
  bit out_valid_q;

  // Conditions sampled once each time they begin
  bit ring_full_q;
  bit stall_reaches_issue_q;
  bit grad_full_q;

  int since_reset;
  bit in_reset;

  function automatic void sample_event(input int kind, input int group);
    groups.kind = kind;
    case (group)
      0: groups.pool_entry_cg.sample();
      1: groups.pool_flow_cg.sample();
      2: groups.pool_tenant_cg.sample();
      3: groups.pool_response_cg.sample();
      default: groups.pool_reset_cg.sample();
    endcase
  endfunction

  // A tenant change ends the response under way
  function automatic void end_response_on_change();
    if (rsp_following || rsp_dropping) sample_event(9, 3);
    rsp_following = 1'b0;
    rsp_dropping = 1'b0;
  endfunction

  // Register writes at the access cycle
  function automatic void watch_registers();
    logic [ApbAddrW-1:0] word;
    word = {paddr_i[ApbAddrW-1:2], 2'b00};
    if (!(psel_i && penable_i && pready_i && pwrite_i)) return;
    if (word == PoolRegTenant) begin
      if (pstrb_i != 4'hF) sample_event(3, 2);
      else if (pslverr_i) sample_event(2, 2);
      else begin
        sample_event(tenant_t'(pwdata_i) == tenant ? 1 : 0, 2);
        if (tenant_t'(pwdata_i) != tenant) begin
          tenant = tenant_t'(pwdata_i);
          end_response_on_change();
        end
      end
    end
    if (pstrb_i == 4'hF && !pslverr_i) begin
      if (word == PoolRegCtrl) enabled = pwdata_i[0];
      if (word == PoolRegFormatLo) formats[31:0] = pwdata_i;
      if (word == PoolRegFormatHi) formats[NumTables-1:32] = pwdata_i;
    end
  endfunction

  // Entries, bags and gradient rows
  function automatic void watch_streams();
    if (grad_tvalid_i && grad_tready_i) begin
      grad_beats++;
      if (grad_beats % BeatsPerRow == 0) begin
        if (rows_done >= backward_started) sample_event(3, 1);
        else if (rows_done < backward_closed) sample_event(5, 1);
        else sample_event(4, 1);
        rows_done++;
      end
    end
    if (grad_tvalid_i && !grad_tready_i && since_reset > 2 && !grad_full_q) sample_event(2, 1);
    grad_full_q = grad_tvalid_i && !grad_tready_i && since_reset > 2;

    if (idx_tvalid_i && idx_tready_i) begin
      int kind;
      if (bag_entries == 0) begin
        bag_direction = Training ? idx_tdata_i.direction : DIR_FORWARD;
        bag_format = format_e'(formats[idx_tdata_i.table_id]);
        bag_first_empty = idx_tdata_i.empty;
        if (bag_direction == DIR_BACKWARD) backward_started++;
      end
      if (idx_tdata_i.empty) kind = bag_entries == 0 && idx_tlast_i ? 2 : 3;
      else if (!Training && idx_tdata_i.direction == DIR_BACKWARD) kind = 6;
      else if (idx_tdata_i.direction != bag_direction) kind = 5;
      else if (format_e'(formats[idx_tdata_i.table_id]) != bag_format) kind = 4;
      else kind = bag_direction == DIR_BACKWARD ? 1 : 0;
      sample_event(kind, 0);
      bag_entries++;
      if (idx_tlast_i) begin
        if (bag_entries == 1 && bag_first_empty) groups.size_class = 0;
        else if (bag_entries == 1) groups.size_class = 1;
        else if (bag_entries <= IntakeDepth) groups.size_class = 2;
        else if (bag_entries <= 64) groups.size_class = 3;
        else groups.size_class = 4;
        groups.direction = bag_direction;
        groups.format = bag_format;
        groups.pool_bag_cg.sample();
        if (bag_direction == DIR_BACKWARD) backward_closed++;
        bag_entries = 0;
      end
    end

    if (pay_tvalid_i && pay_tready_i) pay_beats++;

    if (out_tvalid_i && out_tready_i && out_tlast_i) begin
      groups.direction = out_tuser_i.direction;
      groups.status = out_tuser_i.status;
      groups.pool_status_cg.sample();
    end
  endfunction

  // Requests, credits and the response checks of the specification
  function automatic void watch_row_port();
    bit fresh, stall_reaches_issue;
    fresh = req_valid_i && (!req_prev_valid || req_prev_taken);
    if (fresh) begin
      outstanding[req_tag_i] = 1'b1;
      tag_opcode[req_tag_i] = opcode_e'(req_opcode_i);
      requests_outstanding++;
      req_credits--;
      if (req_opcode_i) pay_credits--;
      cycles_since_request = 0;
    end else begin
      cycles_since_request++;
    end
    req_prev_valid = req_valid_i;
    req_prev_taken = req_valid_i && req_ready_i;
    if (int'(tenant) < NumTenants && req_credit_i[tenant] && req_credits < ReqCredits) req_credits++;
    if (int'(tenant) < NumTenants && pay_credit_i[tenant] && pay_credits < PayCredits) pay_credits++;

    if (requests_outstanding == NumSlots && !ring_full_q) sample_event(0, 1);
    ring_full_q = requests_outstanding == NumSlots;

    // Output stalled, no request for a while, entries waiting, and every other cause of a stop absent
    out_stall_cycles = out_tvalid_i && !out_tready_i ? out_stall_cycles + 1 : 0;
    stall_reaches_issue = out_stall_cycles >= StallWindow && cycles_since_request >= StallWindow &&
        enabled && idx_tvalid_i && !idx_tready_i && req_credits > 0 &&
        (!Training || pay_credits > 0) && rows_done >= backward_started;
    if (stall_reaches_issue && !stall_reaches_issue_q) sample_event(1, 1);
    stall_reaches_issue_q = stall_reaches_issue;

    if (rsp_tvalid_i && rsp_tready_i) begin
      if (rsp_tid_i != tenant) begin
        if (rsp_tlast_i) sample_event(8, 3);
      end else if (rsp_dropping) begin
        rsp_dropping = !rsp_tlast_i;
      end else begin
        if (!rsp_following) begin
          if (int'(rsp_tuser_i.tag) >= NumSlots || !outstanding[rsp_tuser_i.tag]) begin
            sample_event(4, 3);
            rsp_dropping = !rsp_tlast_i;
          end else if (rsp_tuser_i.opcode != tag_opcode[rsp_tuser_i.tag]) begin
            sample_event(5, 3);
            rsp_dropping = !rsp_tlast_i;
          end else begin
            rsp_following = 1'b1;
            rsp_tag = rsp_tuser_i.tag;
            rsp_opcode = rsp_tuser_i.opcode;
            rsp_beats = 0;
          end
        end
        if (rsp_following) begin
          int expected;
          expected = rsp_opcode == OP_LOOKUP ? BeatsPerRow : 1;
          rsp_beats++;
          if (rsp_tlast_i && rsp_beats < expected) begin
            sample_event(6, 3);
            rsp_following = 1'b0;
          end else if (rsp_tlast_i) begin
            sample_event(int'(rsp_tuser_i.status), 3);
            outstanding[rsp_tag] = 1'b0;
            requests_outstanding--;
            rsp_following = 1'b0;
          end else if (rsp_beats == expected) begin
            sample_event(7, 3);
            rsp_following = 1'b0;
            rsp_dropping = 1'b1;
          end
        end
      end
    end
  endfunction

  // Transfers offered in the first cycle after reset
  function automatic void watch_first_cycle();
    if (psel_i && !penable_i) sample_event(3, 4);
    if (idx_tvalid_i) sample_event(4, 4);
    if (grad_tvalid_i) sample_event(5, 4);
    if (rsp_tvalid_i) sample_event(6, 4);
    if (req_credit_i != '0 || pay_credit_i != '0) sample_event(7, 4);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Work in flight as reset asserts, counted at the last clock edge before it
      if (built && !in_reset) begin
        if (requests_outstanding > 0) sample_event(0, 4);
        if (pay_beats % BeatsPerRow != 0) sample_event(1, 4);
        if (out_valid_q) sample_event(2, 4);
      end
      in_reset = 1'b1;
      since_reset = 0;
      tenant = '0;
      formats = '0;
      enabled = 1'b0;
      bag_entries = 0;
      outstanding = '{default: 1'b0};
      requests_outstanding = 0;
      req_credits = ReqCredits;
      pay_credits = PayCredits;
      req_prev_valid = 1'b0;
      req_prev_taken = 1'b0;
      cycles_since_request = 0;
      rsp_following = 1'b0;
      rsp_dropping = 1'b0;
      grad_beats = 0;
      rows_done = 0;
      backward_started = 0;
      backward_closed = 0;
      pay_beats = 0;
      out_stall_cycles = 0;
      out_valid_q = 1'b0;
      ring_full_q = 1'b0;
      stall_reaches_issue_q = 1'b0;
      grad_full_q = 1'b0;
    end else begin
      in_reset = 1'b0;
      since_reset++;
      if (built) begin
        if (since_reset == 1) watch_first_cycle();
        watch_registers();
        watch_streams();
        watch_row_port();
      end
      out_valid_q = out_tvalid_i;
    end
  end

endmodule

bind tb_pool_top bzt_pool_cover #(
  .NumSlots  (NumSlots),
  .NumTenants(NumTenants),
  .ReqCredits(ReqCredits),
  .PayCredits(PayCredits),
  .Training  (Training)
) u_cover (
  .clk_i        (clk),
  .rst_ni       (rst_n),
  .idx_tvalid_i (idx_tvalid),
  .idx_tready_i (idx_tready),
  .idx_tdata_i  (idx_tdata),
  .idx_tlast_i  (idx_tlast),
  .grad_tvalid_i(grad_tvalid),
  .grad_tready_i(grad_tready),
  .out_tvalid_i (out_tvalid),
  .out_tready_i (out_tready),
  .out_tlast_i  (out_tlast),
  .out_tuser_i  (out_tuser),
  .req_valid_i  (req_valid),
  .req_ready_i  (req_ready),
  .req_tag_i    (req_tag),
  .req_opcode_i (req_opcode),
  .req_credit_i (req_credit),
  .pay_tvalid_i (pay_tvalid),
  .pay_tready_i (pay_tready),
  .pay_credit_i (pay_credit),
  .rsp_tvalid_i (rsp_tvalid),
  .rsp_tready_i (rsp_tready),
  .rsp_tid_i    (rsp_tid),
  .rsp_tlast_i  (rsp_tlast),
  .rsp_tuser_i  (rsp_tuser),
  .psel_i       (psel),
  .penable_i    (penable),
  .pwrite_i     (pwrite),
  .pready_i     (pready),
  .pslverr_i    (pslverr),
  .paddr_i      (paddr),
  .pwdata_i     (pwdata),
  .pstrb_i      (pstrb)
);

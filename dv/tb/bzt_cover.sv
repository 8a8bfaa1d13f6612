// Test plan cover points

// The groups sit in a class, because the simulator samples a group declared in a module with
// several instances from the variables of one instance only.
package bzt_cover_pkg;

  import bzt_pkg::*;

  class bzt_cover_groups;

    // Sample values, set before each sample() call
    opcode_e opcode;
    status_e status;
    format_e format;
    kh_check_e check;
    mshr_cmd_e command;
    int kind;

    // Responses by opcode, status and table format
    covergroup response_cg;
      opcode_cp: coverpoint opcode {
        bins lookup = {OP_LOOKUP};
        bins update = {OP_UPDATE};
      }
      status_cp: coverpoint status {
        bins okay = {ST_OKAY};
        bins poison = {ST_POISON};
        bins decerr = {ST_DECERR};
      }
      format_cp: coverpoint format {
        bins fp32 = {FMT_FP32};
        bins bf16 = {FMT_BF16};
      }
      status_x: cross opcode_cp, status_cp, format_cp;
    endgroup

    // Decode errors by cause
    covergroup decerr_cg;
      opcode_cp: coverpoint opcode {
        bins lookup = {OP_LOOKUP};
        bins update = {OP_UPDATE};
      }
      cause_cp: coverpoint check {
        bins disabled = {KH_DISABLED};
        bins wrong_owner = {KH_WRONG_OWNER};
        bins row_range = {KH_ROW_RANGE};
      }
      cause_x: cross opcode_cp, cause_cp;
    endgroup

    // MSHR allocations and merges, and where an allocation takes its row from
    covergroup miss_cg;
      opcode_cp: coverpoint opcode {
        bins lookup = {OP_LOOKUP};
        bins update = {OP_UPDATE};
      }
      command_cp: coverpoint command {
        bins allocate = {MSHR_CMD_ALLOC};
        bins merge = {MSHR_CMD_MERGE};
      }
      command_x: cross opcode_cp, command_cp;
    endgroup

    covergroup forward_cg;
      opcode_cp: coverpoint opcode {
        bins lookup = {OP_LOOKUP};
        bins update = {OP_UPDATE};
      }
      source_cp: coverpoint kind {
        bins write_back_entry = {1};
        bins held_for_write = {2};
      }
      source_x: cross opcode_cp, source_cp;
    endgroup

    // Retirement outcomes, with the no-allocate fallback of an admitted clean row
    covergroup retire_cg;
      outcome_cp: coverpoint kind {
        bins placed_clean = {0};
        bins placed_changed = {1};
        bins rejected_clean_dropped = {2};
        bins rejected_changed_written = {3};
        bins admitted_clean_not_placed = {4};
        bins fill_error = {5};
      }
    endgroup

    // Maintenance commands and poison clears written over APB
    covergroup maint_cg;
      command_cp: coverpoint kind {
        bins flush_table = {0};
        bins flush_tenant = {1};
        bins flush_all = {2};
        bins invalidate_table = {4};
        bins invalidate_tenant = {5};
        bins invalidate_all = {6};
        bins poison_clear_table = {8};
        bins poison_clear_all = {9};
        bins refused = {10};
        bins under_traffic = {11};
      }
    endgroup

    // Memory errors and logged error events
    covergroup error_cg;
      memory_cp: coverpoint kind {
        bins fill_slverr = {0};
        bins fill_decerr = {1};
        bins write_slverr = {2};
        bins write_decerr = {3};
      }
    endgroup

    covergroup error_log_cg;
      code_cp: coverpoint kind {
        bins ecc_uncorrectable = {ERR_ECC_UNCORR};
        bins fill = {ERR_FILL};
        bins write = {ERR_WRITE};
        bins write_suppressed = {ERR_WRITE_SUPPR};
        bins no_credit = {ERR_NO_CREDIT};
        bins no_pay_credit = {ERR_NO_PAY_CREDIT};
        bins poison_full = {ERR_POISON_FULL};
      }
    endgroup

    // Uncorrectable words by the operation that read them
    covergroup uncorrectable_cg;
      reader_cp: coverpoint kind {
        bins lookup_hit = {0};
        bins update_hit = {1};
        bins write_back = {2};
      }
    endgroup

    // A tenant holding exactly its cap of a pool
    covergroup quota_cg;
      pool_cp: coverpoint kind {
        bins response_rows = {0};
        bins mshrs = {1};
        bins write_back_entries = {2};
      }
    endgroup

    // Aging windows and sweeps
    covergroup aging_cg;
      event_cp: coverpoint kind {
        bins window_end = {0};
        bins sweep_start = {1};
        bins lookup_during_own_sweep = {2};
      }
    endgroup

    // Reset while work is in flight, and a request in the first cycle after it
    covergroup reset_cg;
      event_cp: coverpoint kind {
        bins with_reads = {0};
        bins with_writes = {1};
        bins with_responses = {2};
        bins request_first_cycle = {3};
      }
    endgroup

    function new();
      response_cg = new();
      decerr_cg = new();
      miss_cg = new();
      forward_cg = new();
      retire_cg = new();
      maint_cg = new();
      error_cg = new();
      error_log_cg = new();
      uncorrectable_cg = new();
      quota_cg = new();
      aging_cg = new();
      reset_cg = new();
    endfunction

  endclass

endpackage

module bzt_cover
  import bzt_pkg::*;
  import bzt_cover_pkg::*;
#(
  parameter int unsigned NumTenants = MaxTenants,
  parameter int unsigned NumMshrs = MaxMshrs,
  parameter int unsigned NumRespRows = MaxRespRows,
  parameter bit Training = 1'b1,
  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1,
  localparam int unsigned RspCountW = $clog2(NumRespRows + 1),
  localparam int unsigned MshrCountW = $clog2(NumMshrs + 1),
  localparam int unsigned WbCountW = $clog2(16 + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Host ports
  input logic      req_valid_i,
  input tenant_t   req_tenant_i,
  input table_t    req_table_i,
  input tag_t      req_tag_i,
  input logic      rsp_tvalid_i,
  input logic      rsp_tready_i,
  input logic      rsp_tlast_i,
  input tenant_t   rsp_tid_i,
  input rsp_user_t rsp_tuser_i,

  // Memory port
  input logic       arvalid_i,
  input logic       arready_i,
  input logic       rvalid_i,
  input logic       rready_i,
  input logic       rlast_i,
  input logic [1:0] rresp_i,
  input logic       awvalid_i,
  input logic       awready_i,
  input logic       bvalid_i,
  input logic       bready_i,
  input logic [1:0] bresp_i,

  // Registers
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic [ApbAddrW-1:0] paddr_i,
  input logic [31:0]         pwdata_i,
  input logic [3:0]          pstrb_i,

  // Inside the block
  input descriptor_t [NumTables-1:0]  desc_i,
  input key_info_t                    key_info_i,
  input mshr_cmd_t                    mshr_cmd_i,
  input retire_t                      retire_i,
  input retire_ack_t                  retire_ack_i,
  input rsp_take_t                    rsp_take_i,
  input rid_t                         rsp_free_rid_i,
  input rsp_done_t                    da_done_i,
  input err_evt_t [5:0]               err_i,
  input quota_cfg_t [NumTenants-1:0]  rsp_quota_cfg_i,
  input logic [NumTenants-1:0][RspCountW-1:0]  rsp_quota_count_i,
  input quota_cfg_t [NumTenants-1:0]  mshr_quota_cfg_i,
  input logic [NumTenants-1:0][MshrCountW-1:0] mshr_quota_count_i,
  input quota_cfg_t [NumTenants-1:0]  wb_quota_cfg_i,
  input logic [NumTenants-1:0][WbCountW-1:0]   wb_quota_count_i,
  input logic [NumTenants-1:0]        sketch_epoch_i,
  input logic                         sketch_sweep_start_i,
  input logic                         sketch_sweep_active_i,
  input logic [TenantIdxW-1:0]        sketch_sweep_tenant_i,
  input logic                         sketch_key_valid_i,
  input logic                         sketch_key_lookup_i,
  input logic [TenantIdxW-1:0]        sketch_key_tenant_i
);

  // Build the groups at the first clock edge. Several harnesses share one
  // build and only the running one has a clock, and the coverage file keeps
  // one copy of a group's bins, so idle harnesses must not build theirs.
  bzt_cover_groups groups;
  bit built;

  initial begin
    @(posedge clk_i);
    groups = new();
    built = 1'b1;
  end

  // Format and opcode of every outstanding request, by tenant and tag
  format_e request_format[MaxTenants][1 << TagW];
  opcode_e row_opcode[1 << RidW];
  logic    retire_admit[1 << MshrIdW];
  logic    retire_changed[1 << MshrIdW];

  // Work in flight at the ports
  int reads_in_flight;
  int writes_in_flight;
  int responses_owed;
  bit first_cycle;
  logic [NumTenants-1:0] epoch_q;

  // Register address without the ignored byte bits
  logic [ApbAddrW-1:0] word_addr;
  assign word_addr = {paddr_i[ApbAddrW-1:2], 2'b00};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_in_flight <= 0;
      writes_in_flight <= 0;
      responses_owed <= 0;
      first_cycle <= 1'b1;
    end else begin
      reads_in_flight <= reads_in_flight + int'(arvalid_i && arready_i) - int'(rvalid_i && rready_i && rlast_i);
      writes_in_flight <= writes_in_flight + int'(awvalid_i && awready_i) - int'(bvalid_i && bready_i);
      responses_owed <= bzt_ref_pkg::ref_model != null ? int'(bzt_ref_pkg::ref_model.outstanding_all()) : 0;
      first_cycle <= 1'b0;
    end
  end

  // Sample the reset events as reset asserts. Tests clear the model's requests just before they
  // assert reset, so the responses owed are taken as counted at the last clock edge.
  always @(negedge rst_ni) begin
    if (built) begin
      if (reads_in_flight > 0) begin
        groups.kind = 0;
        groups.reset_cg.sample();
      end
      if (writes_in_flight > 0) begin
        groups.kind = 1;
        groups.reset_cg.sample();
      end
      if (responses_owed > 0) begin
        groups.kind = 2;
        groups.reset_cg.sample();
      end
    end
  end

  always @(posedge clk_i) begin
    if (built && rst_ni) begin
      // Responses
      if (req_valid_i) request_format[req_tenant_i][req_tag_i] = desc_i[req_table_i].format;
      if (rsp_tvalid_i && rsp_tready_i && rsp_tlast_i) begin
        groups.opcode = rsp_tuser_i.opcode;
        groups.status = rsp_tuser_i.status;
        groups.format = request_format[rsp_tid_i][rsp_tuser_i.tag];
        groups.response_cg.sample();
      end

      // Decode errors
      if (key_info_i.valid && key_info_i.slot.req_valid && key_info_i.check != KH_OK) begin
        groups.opcode = key_info_i.slot.issue.opcode;
        groups.check = key_info_i.check;
        groups.decerr_cg.sample();
      end

      // Allocations, merges and forwarding
      if (mshr_cmd_i.valid && mshr_cmd_i.cmd != MSHR_CMD_RELEASE) begin
        groups.opcode = mshr_cmd_i.opcode;
        groups.command = mshr_cmd_i.cmd;
        groups.miss_cg.sample();
        if (mshr_cmd_i.cmd == MSHR_CMD_ALLOC && (mshr_cmd_i.from_wb || mshr_cmd_i.wait_write)) begin
          groups.kind = mshr_cmd_i.from_wb ? 1 : 2;
          groups.forward_cg.sample();
        end
      end

      // Retirements
      if (retire_i.valid) begin
        retire_admit[retire_i.mshr_id] = retire_i.admit;
        retire_changed[retire_i.mshr_id] = retire_i.changed;
      end
      if (retire_ack_i.valid) begin
        case (retire_ack_i.outcome)
          RET_ALLOCATE: groups.kind = retire_changed[retire_ack_i.mshr_id] ? 1 : 0;
          RET_DROP: groups.kind = retire_admit[retire_ack_i.mshr_id] ? 4 : 2;
          RET_WRITE: groups.kind = 3;
          default: groups.kind = 5;
        endcase
        groups.retire_cg.sample();
      end

      // Maintenance commands at the access cycle. A write with partial strobes is not a command.
      if (psel_i && penable_i && pready_i && pwrite_i && pstrb_i == 4'hF &&
          (word_addr == RegMaintCmd || word_addr == RegPoisonClear)) begin
        if (pslverr_i) groups.kind = 10;
        else if (word_addr == RegPoisonClear) groups.kind = pwdata_i[8] ? 9 : 8;
        else groups.kind = (pwdata_i[1:0] == 2'd2 ? 4 : 0) + int'(pwdata_i[3:2]);
        groups.maint_cg.sample();
        if (!pslverr_i && bzt_ref_pkg::ref_model != null && bzt_ref_pkg::ref_model.outstanding_all() > 0) begin
          groups.kind = 11;
          groups.maint_cg.sample();
        end
      end

      // Memory errors
      if (rvalid_i && rready_i && rresp_i[1]) begin
        groups.kind = rresp_i[0] ? 1 : 0;
        groups.error_cg.sample();
      end
      if (bvalid_i && bready_i && bresp_i[1]) begin
        groups.kind = bresp_i[0] ? 3 : 2;
        groups.error_cg.sample();
      end

      // Logged error events
      foreach (err_i[source]) begin
        if (err_i[source].valid) begin
          groups.kind = int'(err_i[source].code);
          groups.error_log_cg.sample();
          if (err_i[source].code == ERR_WRITE_SUPPR) begin
            groups.kind = 2;
            groups.uncorrectable_cg.sample();
          end
        end
      end

      // Uncorrectable words read by a hit
      if (rsp_take_i.valid) row_opcode[rsp_free_rid_i] = rsp_take_i.opcode;
      if (da_done_i.valid && da_done_i.status == ST_POISON) begin
        groups.kind = row_opcode[da_done_i.rid] == OP_UPDATE ? 1 : 0;
        groups.uncorrectable_cg.sample();
      end

      // Quotas at their caps
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (rsp_quota_count_i[tenant] != 0 && 32'(rsp_quota_count_i[tenant]) == 32'(rsp_quota_cfg_i[tenant].cap)) begin
          groups.kind = 0;
          groups.quota_cg.sample();
        end
        if (mshr_quota_count_i[tenant] != 0 && 32'(mshr_quota_count_i[tenant]) == 32'(mshr_quota_cfg_i[tenant].cap)) begin
          groups.kind = 1;
          groups.quota_cg.sample();
        end
        if (Training && wb_quota_count_i[tenant] != 0 &&
            32'(wb_quota_count_i[tenant]) == 32'(wb_quota_cfg_i[tenant].cap)) begin
          groups.kind = 2;
          groups.quota_cg.sample();
        end
      end

      // Aging
      if (sketch_epoch_i != epoch_q) begin
        groups.kind = 0;
        groups.aging_cg.sample();
      end
      if (sketch_sweep_start_i) begin
        groups.kind = 1;
        groups.aging_cg.sample();
      end
      if (sketch_sweep_active_i && sketch_key_valid_i && sketch_key_lookup_i &&
          sketch_key_tenant_i == sketch_sweep_tenant_i) begin
        groups.kind = 2;
        groups.aging_cg.sample();
      end

      // Request in the first cycle after reset
      if (first_cycle && req_valid_i) begin
        groups.kind = 3;
        groups.reset_cg.sample();
      end
    end
    epoch_q <= sketch_epoch_i;
  end

endmodule

`define BZT_CORE u_dut.u_core

`ifdef BZT_INFER
  `define BZT_WB_QUOTA_CFG '0
  `define BZT_WB_QUOTA_COUNT '0
`else
  `define BZT_WB_QUOTA_CFG `BZT_CORE.g_wbuf.u_wbuf.u_quota.cfg_i
  `define BZT_WB_QUOTA_COUNT `BZT_CORE.g_wbuf.u_wbuf.u_quota.count_o
`endif

bind tb_top bzt_cover #(
  .NumTenants (NumTenants),
  .NumMshrs   (NumMshrs),
  .NumRespRows(NumRespRows),
  .Training   (Training)
) u_cover (
  .clk_i                (clk),
  .rst_ni               (rst_n),
  .req_valid_i          (req_valid),
  .req_tenant_i         (req_tenant),
  .req_table_i          (req_table),
  .req_tag_i            (req_tag),
  .rsp_tvalid_i         (rsp_tvalid),
  .rsp_tready_i         (rsp_tready),
  .rsp_tlast_i          (rsp_tlast),
  .rsp_tid_i            (rsp_tid),
  .rsp_tuser_i          (rsp_tuser),
  .arvalid_i            (arvalid),
  .arready_i            (arready),
  .rvalid_i             (rvalid),
  .rready_i             (rready),
  .rlast_i              (rlast),
  .rresp_i              (rresp),
  .awvalid_i            (awvalid),
  .awready_i            (awready),
  .bvalid_i             (bvalid),
  .bready_i             (bready),
  .bresp_i              (bresp),
  .psel_i               (psel),
  .penable_i            (penable),
  .pwrite_i             (pwrite),
  .pready_i             (pready),
  .pslverr_i            (pslverr),
  .paddr_i              (paddr),
  .pwdata_i             (pwdata),
  .pstrb_i              (pstrb),
  .desc_i               (`BZT_CORE.u_csr.desc_o),
  .key_info_i           (`BZT_CORE.u_keyhash.key_info_o),
  .mshr_cmd_i           (`BZT_CORE.u_tagpipe.mshr_cmd_o),
  .retire_i             (`BZT_CORE.u_tagpipe.retire_i),
  .retire_ack_i         (`BZT_CORE.u_tagpipe.retire_ack_o),
  .rsp_take_i           (`BZT_CORE.u_ingress.rsp_take_o),
  .rsp_free_rid_i       (`BZT_CORE.u_egress.rsp_free_rid_o),
  .da_done_i            (`BZT_CORE.u_egress.da_done_i),
  .err_i                (`BZT_CORE.u_csr.err_i),
  .rsp_quota_cfg_i      (`BZT_CORE.u_egress.u_quota.cfg_i),
  .rsp_quota_count_i    (`BZT_CORE.u_egress.u_quota.count_o),
  .mshr_quota_cfg_i     (`BZT_CORE.u_mshr.u_quota.cfg_i),
  .mshr_quota_count_i   (`BZT_CORE.u_mshr.u_quota.count_o),
  .wb_quota_cfg_i       (`BZT_WB_QUOTA_CFG),
  .wb_quota_count_i     (`BZT_WB_QUOTA_COUNT),
  .sketch_epoch_i       (`BZT_CORE.u_sketch.epoch_q),
  .sketch_sweep_start_i (`BZT_CORE.u_sketch.sweep_start),
  .sketch_sweep_active_i(`BZT_CORE.u_sketch.sweep_active_q),
  .sketch_sweep_tenant_i(`BZT_CORE.u_sketch.sweep_tenant_q),
  .sketch_key_valid_i   (`BZT_CORE.u_sketch.key_valid_q),
  .sketch_key_lookup_i  (`BZT_CORE.u_sketch.key_lookup_q),
  .sketch_key_tenant_i  (`BZT_CORE.u_sketch.key_tenant_q)
);

`undef BZT_CORE
`undef BZT_WB_QUOTA_CFG
`undef BZT_WB_QUOTA_COUNT

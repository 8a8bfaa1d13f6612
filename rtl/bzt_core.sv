// Cache core

module bzt_core
  import bzt_pkg::*;
#(
    parameter bit          Training    = 1'b1,
    parameter int unsigned NumTenants  = MaxTenants,
    parameter int unsigned NumSets     = MaxSets,
    parameter int unsigned NumMshrs    = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter int unsigned NumTrackers = MaxTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  logic                  req_valid_i,
    input  logic [   TenantW-1:0] req_tenant_i,
    input  logic [    TableW-1:0] req_table_i,
    input  logic [      RowW-1:0] req_row_i,
    input  logic [      TagW-1:0] req_tag_i,
    input  logic                  req_opcode_i,
    output logic [NumTenants-1:0] req_credit_o,

    // Update payloads
    input  logic                  pay_tvalid_i,
    output logic                  pay_tready_o,
    input  logic [     DataW-1:0] pay_tdata_i,
    input  logic [   TenantW-1:0] pay_tid_i,
    input  logic                  pay_tlast_i,
    output logic [NumTenants-1:0] pay_credit_o,

    // Responses
    output logic                  rsp_tvalid_o,
    input  logic                  rsp_tready_i,
    output logic [     DataW-1:0] rsp_tdata_o,
    output logic [   TenantW-1:0] rsp_tid_o,
    output logic                  rsp_tlast_o,
    output logic [  RspUserW-1:0] rsp_tuser_o,
    input  logic [NumTenants-1:0] rsp_credit_i,

    // Memory read
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    output logic [AxiIdW-1:0] m_axi_arid_o,
    output logic [ AddrW-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic [       3:0] m_axi_arcache_o,
    output logic [       2:0] m_axi_arprot_o,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o,
    input  logic [AxiIdW-1:0] m_axi_rid_i,
    input  logic [ DataW-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,

    // Memory write
    output logic               m_axi_awvalid_o,
    input  logic               m_axi_awready_i,
    output logic [ AxiIdW-1:0] m_axi_awid_o,
    output logic [  AddrW-1:0] m_axi_awaddr_o,
    output logic [        7:0] m_axi_awlen_o,
    output logic [        2:0] m_axi_awsize_o,
    output logic [        1:0] m_axi_awburst_o,
    output logic [        3:0] m_axi_awcache_o,
    output logic [        2:0] m_axi_awprot_o,
    output logic               m_axi_wvalid_o,
    input  logic               m_axi_wready_i,
    output logic [  DataW-1:0] m_axi_wdata_o,
    output logic [DataW/8-1:0] m_axi_wstrb_o,
    output logic               m_axi_wlast_o,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o,
    input  logic [ AxiIdW-1:0] m_axi_bid_i,
    input  logic [        1:0] m_axi_bresp_i,

    // Registers
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [        31:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  `include "bzt_assert.svh"

  localparam int unsigned NumErrSources = 6;
  localparam int unsigned NumEffects = 4;

  // ---------------------------------------------------------------------------
  // Configuration and events
  // ---------------------------------------------------------------------------

  descriptor_t     [    NumTables-1:0]                 desc;
  tenant_cfg_t     [   NumTenants-1:0]                 tenant_cfg;
  maint_cmd_t                                          maint_cmd;
  logic            [  MaintPlaces-1:0]                 maint_busy;
  logic                                                maint_walk;
  logic            [  MaintPlaces-1:0]                 maint_done;
  poison_clear_t                                       poison_mark;
  poison_clear_t                                       poison_clear;
  logic            [  NumCounters-1:0][NumTenants-1:0] ctr_inc;
  err_evt_t        [NumErrSources-1:0]                 err;
  logic            [    EccCountW-1:0]                 ecc_corrected;

  // Counter pulses per unit
  logic            [   NumTenants-1:0]                 ctr_hit;
  logic            [   NumTenants-1:0]                 ctr_miss;
  logic            [   NumTenants-1:0]                 ctr_decerr;
  logic            [   NumTenants-1:0]                 ctr_admit;
  logic            [   NumTenants-1:0]                 ctr_reject;
  logic            [   NumTenants-1:0]                 ctr_wb_row;
  logic            [   NumTenants-1:0]                 ctr_stall;

  // ---------------------------------------------------------------------------
  // Links between units
  // ---------------------------------------------------------------------------

  // Issue
  slot_t                                               slot;
  rsp_take_t                                           rsp_take;
  logic            [   NumTenants-1:0]                 rsp_can_take;
  rid_t                                                rsp_free_rid;
  mshr_reserve_t                                       mshr_reserve;
  logic            [   NumTenants-1:0]                 mshr_can_take;
  logic                                                bank_room;
  beat_wr_t                                            pay_wr;
  logic            [   NumTenants-1:0]                 epoch;
  logic            [   NumTenants-1:0]                 accept;
  logic                                                maint_slot_req;
  logic                                                retire_pending;

  // Hashes
  set_sel_t                                            set_sel;
  key_info_t                                           key_info;
  victim_key_t                                         victim_key;
  victim_idx_t                                         victim_idx;

  // Tag decisions
  mshr_match_t                                         mshr_match;
  wb_match_t                                           wb_match;
  mshr_id_t                                            mshr_free_id;
  retire_t                                             retire;
  retire_ack_t                                         retire_ack;
  mshr_cmd_t                                           mshr_cmd;
  da_op_t                                              da_req;
  da_op_t          [              1:0]                 da_ret;
  da_op_t                                              da_maint;
  wb_alloc_t                                           wb_alloc;
  wb_forward_t                                         wb_forward;
  logic            [   NumTenants-1:0]                 wb_free;
  wb_id_t                                              wb_free_id;
  admit_req_t                                          admit_req;
  admit_t                                              admit;
  rsp_done_t                                           tp_done;
  maint_step_t                                         maint_step;
  maint_step_ack_t                                     maint_ack;
  effect_t         [   NumEffects-1:0]                 effect;

  // Data array
  rsp_beat_t                                           da_beat;
  rsp_done_t                                           da_done;
  pay_rd_t                                             da_pay_rd;
  data_t                                               da_pay_data;
  acc_in_t                                             da_acc;
  acc_out_t                                            acc_result;
  logic            [     NumMshrs-1:0]                 fill_final;
  fill_rd_t                                            fill_rd;
  data_t                                               fill_data;
  wb_beat_t                                            wb_beat;

  // Misses
  fill_req_t                                           fill_req;
  logic                                                fill_ready;
  fill_beat_t                                          fill_beat;
  fwd_beat_t                                           fwd_beat;
  write_done_t                                         write_done;
  rsp_beat_t                                           mshr_beat;
  logic                                                mshr_beat_ready;
  pay_rd_t                                             mshr_pay_rd;
  logic                                                mshr_pay_rd_ready;
  data_t                                               mshr_pay_data;
  acc_in_t                                             mshr_acc;
  logic                                                mshr_acc_ready;
  rsp_done_t                                           mshr_done;
  wb_copy_t                                            wb_copy;

  // Writes
  write_req_t                                          write_req;
  logic                                                write_ready;
  write_next_t                                         write_next;
  write_beat_t                                         write_beat;
  logic                                                write_beat_ready;
  write_done_t                                         write_resp;
  logic            [  NumTrackers-1:0]                 trk_busy;

  // Unit side of the port boundary
  logic                                                b_req_valid;
  tenant_t                                             b_req_tenant;
  table_t                                              b_req_table;
  row_t                                                b_req_row;
  tag_t                                                b_req_tag;
  logic                                                b_req_opcode;
  logic                                                b_pay_tvalid;
  data_t                                               b_pay_tdata;
  tenant_t                                             b_pay_tid;
  logic                                                b_pay_tlast;
  logic            [   NumTenants-1:0]                 b_rsp_credit;
  logic                                                b_rsp_tvalid;
  logic                                                b_rsp_tready;
  data_t                                               b_rsp_tdata;
  tenant_t                                             b_rsp_tid;
  logic                                                b_rsp_tlast;
  rsp_user_t                                           b_rsp_tuser;
  logic                                                b_arvalid;
  logic                                                b_arready;
  axi_id_t                                             b_arid;
  addr_t                                               b_araddr;
  logic            [              7:0]                 b_arlen;
  logic            [              2:0]                 b_arsize;
  logic            [              1:0]                 b_arburst;
  logic            [              3:0]                 b_arcache;
  logic            [              2:0]                 b_arprot;
  logic                                                b_rvalid;
  axi_id_t                                             b_rid;
  data_t                                               b_rdata;
  logic            [              1:0]                 b_rresp;
  logic                                                b_rlast;
  logic                                                b_awvalid;
  logic                                                b_awready;
  axi_id_t                                             b_awid;
  addr_t                                               b_awaddr;
  logic            [              7:0]                 b_awlen;
  logic            [              2:0]                 b_awsize;
  logic            [              1:0]                 b_awburst;
  logic            [              3:0]                 b_awcache;
  logic            [              2:0]                 b_awprot;
  logic                                                b_wvalid;
  logic                                                b_wready;
  data_t                                               b_wdata;
  logic            [      DataW/8-1:0]                 b_wstrb;
  logic                                                b_wlast;
  logic                                                b_bvalid;
  axi_id_t                                             b_bid;
  logic            [              1:0]                 b_bresp;

  // ---------------------------------------------------------------------------
  // Port boundary
  // ---------------------------------------------------------------------------

  bzt_boundary #(
      .Training  (Training),
      .NumTenants(NumTenants)
  ) u_boundary (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_tenant_i     (tenant_t'(req_tenant_i)),
      .req_table_i      (table_t'(req_table_i)),
      .req_row_i        (row_t'(req_row_i)),
      .req_tag_i        (tag_t'(req_tag_i)),
      .req_opcode_i     (req_opcode_i),
      .unit_req_valid_o (b_req_valid),
      .unit_req_tenant_o(b_req_tenant),
      .unit_req_table_o (b_req_table),
      .unit_req_row_o   (b_req_row),
      .unit_req_tag_o   (b_req_tag),
      .unit_req_opcode_o(b_req_opcode),
      .pay_tvalid_i     (pay_tvalid_i),
      .pay_tready_i     (pay_tready_o),
      .pay_tdata_i      (pay_tdata_i),
      .pay_tid_i        (tenant_t'(pay_tid_i)),
      .pay_tlast_i      (pay_tlast_i),
      .unit_pay_tvalid_o(b_pay_tvalid),
      .unit_pay_tdata_o (b_pay_tdata),
      .unit_pay_tid_o   (b_pay_tid),
      .unit_pay_tlast_o (b_pay_tlast),
      .rsp_credit_i     (rsp_credit_i),
      .unit_rsp_credit_o(b_rsp_credit),
      .unit_rsp_tvalid_i(b_rsp_tvalid),
      .unit_rsp_tready_o(b_rsp_tready),
      .unit_rsp_tdata_i (b_rsp_tdata),
      .unit_rsp_tid_i   (b_rsp_tid),
      .unit_rsp_tlast_i (b_rsp_tlast),
      .unit_rsp_tuser_i (b_rsp_tuser),
      .rsp_tvalid_o     (rsp_tvalid_o),
      .rsp_tready_i     (rsp_tready_i),
      .rsp_tdata_o      (rsp_tdata_o),
      .rsp_tid_o        (rsp_tid_o),
      .rsp_tlast_o      (rsp_tlast_o),
      .rsp_tuser_o      (rsp_tuser_o),
      .unit_arvalid_i   (b_arvalid),
      .unit_arready_o   (b_arready),
      .unit_arid_i      (b_arid),
      .unit_araddr_i    (b_araddr),
      .unit_arlen_i     (b_arlen),
      .unit_arsize_i    (b_arsize),
      .unit_arburst_i   (b_arburst),
      .unit_arcache_i   (b_arcache),
      .unit_arprot_i    (b_arprot),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .unit_rvalid_o    (b_rvalid),
      .unit_rid_o       (b_rid),
      .unit_rdata_o     (b_rdata),
      .unit_rresp_o     (b_rresp),
      .unit_rlast_o     (b_rlast),
      .unit_awvalid_i   (b_awvalid),
      .unit_awready_o   (b_awready),
      .unit_awid_i      (b_awid),
      .unit_awaddr_i    (b_awaddr),
      .unit_awlen_i     (b_awlen),
      .unit_awsize_i    (b_awsize),
      .unit_awburst_i   (b_awburst),
      .unit_awcache_i   (b_awcache),
      .unit_awprot_i    (b_awprot),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .unit_wvalid_i    (b_wvalid),
      .unit_wready_o    (b_wready),
      .unit_wdata_i     (b_wdata),
      .unit_wstrb_i     (b_wstrb),
      .unit_wlast_i     (b_wlast),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .unit_bvalid_o    (b_bvalid),
      .unit_bid_o       (b_bid),
      .unit_bresp_o     (b_bresp)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  bzt_csr #(
      .NumTenants   (NumTenants),
      .NumSets      (NumSets),
      .NumMshrs     (NumMshrs),
      .NumRespRows  (NumRespRows),
      .Training     (Training),
      .NumErrSources(NumErrSources)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .desc_o         (desc),
      .tenant_cfg_o   (tenant_cfg),
      .maint_cmd_o    (maint_cmd),
      .maint_busy_i   (maint_busy),
      .maint_walk_i   (maint_walk),
      .maint_done_i   (maint_done),
      .poison_mark_o  (poison_mark),
      .poison_clear_o (poison_clear),
      .ctr_inc_i      (ctr_inc),
      .err_i          (err),
      .ecc_corrected_i(ecc_corrected),
      .irq_o          (irq_o)
  );

  // Gather counter pulses by counter
  always_comb begin
    ctr_inc = '0;
    ctr_inc[CTR_HIT]    = ctr_hit;
    ctr_inc[CTR_MISS]   = ctr_miss;
    ctr_inc[CTR_ADMIT]  = ctr_admit;
    ctr_inc[CTR_REJECT] = ctr_reject;
    ctr_inc[CTR_WB_ROW] = ctr_wb_row;
    ctr_inc[CTR_STALL]  = ctr_stall;
    ctr_inc[CTR_DECERR] = ctr_decerr;
  end

  // ---------------------------------------------------------------------------
  // Ingress and keyhash
  // ---------------------------------------------------------------------------

  bzt_ingress #(
      .NumTenants (NumTenants),
      .NumRespRows(NumRespRows),
      .Training   (Training)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (b_req_valid),
      .req_tenant_i    (b_req_tenant),
      .req_table_i     (b_req_table),
      .req_row_i       (b_req_row),
      .req_tag_i       (b_req_tag),
      .req_opcode_i    (opcode_e'(b_req_opcode)),
      .req_credit_o    (req_credit_o),
      .err_o           (err[0]),
      .pay_tvalid_i    (b_pay_tvalid),
      .pay_tready_o    (pay_tready_o),
      .pay_tdata_i     (b_pay_tdata),
      .pay_tid_i       (b_pay_tid),
      .pay_tlast_i     (b_pay_tlast),
      .pay_credit_o    (pay_credit_o),
      .pay_err_o       (err[1]),
      .tenant_cfg_i    (tenant_cfg),
      .epoch_i         (epoch),
      .accept_o        (accept),
      .maint_req_i     (maint_slot_req),
      .retire_pending_i(retire_pending),
      .rsp_can_take_i  (rsp_can_take),
      .rsp_free_rid_i  (rsp_free_rid),
      .rsp_take_o      (rsp_take),
      .mshr_can_take_i (mshr_can_take),
      .mshr_reserve_o  (mshr_reserve),
      .bank_room_i     (bank_room),
      .slot_o          (slot),
      .pay_wr_o        (pay_wr),
      .stall_o         (ctr_stall)
  );

  bzt_keyhash #(
      .NumTenants(NumTenants),
      .NumSets   (NumSets)
  ) u_keyhash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot),
      .desc_i      (desc),
      .tenant_cfg_i(tenant_cfg),
      .set_o       (set_sel),
      .key_info_o  (key_info),
      .victim_key_i(victim_key),
      .victim_idx_o(victim_idx)
  );

  // ---------------------------------------------------------------------------
  // Tag pipeline, admission and maintenance
  // ---------------------------------------------------------------------------

  bzt_tagpipe #(
      .NumTenants(NumTenants),
      .NumSets   (NumSets),
      .Training  (Training)
  ) u_tagpipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot),
      .retire_i      (retire),
      .maint_step_i  (maint_step),
      .set_i         (set_sel),
      .mshr_match_i  (mshr_match),
      .wb_match_i    (wb_match),
      .key_info_i    (key_info),
      .desc_i        (desc),
      .tenant_cfg_i  (tenant_cfg),
      .wb_free_i     (wb_free),
      .wb_free_id_i  (wb_free_id),
      .mshr_free_id_i(mshr_free_id),
      .retire_ack_o  (retire_ack),
      .mshr_cmd_o    (mshr_cmd),
      .da_req_o      (da_req),
      .da_ret_o      (da_ret),
      .da_maint_o    (da_maint),
      .wb_alloc_o    (wb_alloc),
      .wb_forward_o  (wb_forward),
      .admit_req_o   (admit_req),
      .victim_key_o  (victim_key),
      .done_o        (tp_done),
      .maint_ack_o   (maint_ack),
      .effect_o      (effect[0]),
      .ctr_hit_o     (ctr_hit),
      .ctr_miss_o    (ctr_miss),
      .ctr_decerr_o  (ctr_decerr)
  );

  bzt_sketch #(
      .NumTenants(NumTenants)
  ) u_sketch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tenant_cfg_i(tenant_cfg),
      .key_info_i  (key_info),
      .admit_req_i (admit_req),
      .victim_idx_i(victim_idx),
      .admit_o     (admit),
      .ctr_admit_o (ctr_admit),
      .ctr_reject_o(ctr_reject)
  );

  bzt_maint #(
      .NumTenants (NumTenants),
      .NumSets    (NumSets),
      .NumTrackers(NumTrackers),
      .NumEffects (NumEffects),
      .Training   (Training)
  ) u_maint (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_i       (maint_cmd),
      .busy_o      (maint_busy),
      .walk_o      (maint_walk),
      .done_o      (maint_done),
      .epoch_o     (epoch),
      .accept_i    (accept),
      .effect_i    (effect),
      .slot_req_o  (maint_slot_req),
      .slot_i      (slot),
      .step_o      (maint_step),
      .step_ack_i  (maint_ack),
      .trk_busy_i  (trk_busy),
      .write_done_i(write_done)
  );

  // ---------------------------------------------------------------------------
  // Data array and accumulator
  // ---------------------------------------------------------------------------

  bzt_dataarr #(
      .NumSets (NumSets),
      .NumMshrs(NumMshrs),
      .Training(Training)
  ) u_dataarr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot),
      .req_i       (da_req),
      .ret_i       (da_ret),
      .maint_i     (da_maint),
      .bank_room_o (bank_room),
      .rsp_beat_o  (da_beat),
      .done_o      (da_done),
      .pay_rd_o    (da_pay_rd),
      .pay_data_i  (da_pay_data),
      .acc_o       (da_acc),
      .acc_i       (acc_result),
      .fill_final_i(fill_final),
      .fill_rd_o   (fill_rd),
      .fill_data_i (fill_data),
      .wb_beat_o   (wb_beat),
      .err_o       (err[2]),
      .corrected_o (ecc_corrected),
      .effect_o    (effect[1])
  );

  if (Training) begin : g_gradacc
    bzt_gradacc u_gradacc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .da_i        (da_acc),
        .mshr_i      (mshr_acc),
        .mshr_ready_o(mshr_acc_ready),
        .acc_o       (acc_result)
    );
  end else begin : g_no_gradacc
    logic unused_acc;

    assign mshr_acc_ready = 1'b0;
    assign acc_result = '0;
    assign unused_acc = ^{da_acc, mshr_acc};
  end

  // ---------------------------------------------------------------------------
  // Misses and responses
  // ---------------------------------------------------------------------------

  bzt_mshr #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (Training)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tenant_cfg_i    (tenant_cfg),
      .reserve_i       (mshr_reserve),
      .can_take_o      (mshr_can_take),
      .slot_i          (slot),
      .match_o         (mshr_match),
      .free_id_o       (mshr_free_id),
      .cmd_i           (mshr_cmd),
      .retire_o        (retire),
      .retire_pending_o(retire_pending),
      .retire_ack_i    (retire_ack),
      .wb_free_i       (wb_free),
      .effect_o        (effect[3:2]),
      .admit_i         (admit),
      .fill_req_o      (fill_req),
      .fill_ready_i    (fill_ready),
      .fill_beat_i     (fill_beat),
      .fwd_beat_i      (fwd_beat),
      .write_done_i    (write_done),
      .rsp_beat_o      (mshr_beat),
      .rsp_beat_ready_i(mshr_beat_ready),
      .pay_rd_o        (mshr_pay_rd),
      .pay_rd_ready_i  (mshr_pay_rd_ready),
      .pay_data_i      (mshr_pay_data),
      .acc_o           (mshr_acc),
      .acc_ready_i     (mshr_acc_ready),
      .acc_i           (acc_result),
      .done_o          (mshr_done),
      .err_o           (err[3]),
      .fill_final_o    (fill_final),
      .fill_rd_i       (fill_rd),
      .fill_data_o     (fill_data),
      .wb_copy_o       (wb_copy)
  );

  bzt_egress #(
      .NumTenants (NumTenants),
      .NumRespRows(NumRespRows),
      .Training   (Training)
  ) u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tenant_cfg_i       (tenant_cfg),
      .rsp_can_take_o     (rsp_can_take),
      .rsp_free_rid_o     (rsp_free_rid),
      .rsp_take_i         (rsp_take),
      .pay_wr_i           (pay_wr),
      .da_beat_i          (da_beat),
      .da_pay_rd_i        (da_pay_rd),
      .da_pay_data_o      (da_pay_data),
      .mshr_beat_i        (mshr_beat),
      .mshr_beat_ready_o  (mshr_beat_ready),
      .mshr_pay_rd_i      (mshr_pay_rd),
      .mshr_pay_rd_ready_o(mshr_pay_rd_ready),
      .mshr_pay_data_o    (mshr_pay_data),
      .tp_done_i          (tp_done),
      .da_done_i          (da_done),
      .mshr_done_i        (mshr_done),
      .rsp_tvalid_o       (b_rsp_tvalid),
      .rsp_tready_i       (b_rsp_tready),
      .rsp_tdata_o        (b_rsp_tdata),
      .rsp_tid_o          (b_rsp_tid),
      .rsp_tlast_o        (b_rsp_tlast),
      .rsp_tuser_o        (b_rsp_tuser),
      .rsp_credit_i       (b_rsp_credit)
  );

  // ---------------------------------------------------------------------------
  // Write-back buffer and memory port
  // ---------------------------------------------------------------------------

  if (Training) begin : g_wbuf
    bzt_wbuf #(
        .NumTenants (NumTenants),
        .NumTrackers(NumTrackers)
    ) u_wbuf (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .desc_i            (desc),
        .tenant_cfg_i      (tenant_cfg),
        .slot_i            (slot),
        .match_o           (wb_match),
        .wb_free_o         (wb_free),
        .wb_free_id_o      (wb_free_id),
        .alloc_i           (wb_alloc),
        .forward_i         (wb_forward),
        .da_beat_i         (wb_beat),
        .mshr_copy_i       (wb_copy),
        .fwd_beat_o        (fwd_beat),
        .write_req_o       (write_req),
        .write_ready_i     (write_ready),
        .write_next_i      (write_next),
        .write_beat_o      (write_beat),
        .write_beat_ready_i(write_beat_ready),
        .write_resp_i      (write_resp),
        .write_done_o      (write_done),
        .trk_busy_o        (trk_busy),
        .poison_mark_i     (poison_mark),
        .poison_clear_i    (poison_clear),
        .poison_probe_i    ('0),
        .poison_hit_o      (),
        .err_o             (err[5:4])
    );
  end else begin : g_no_wbuf
    logic unused_write_side;

    assign wb_match = '0;
    assign wb_free = '0;
    assign wb_free_id = '0;
    assign fwd_beat = '0;
    assign write_req = '0;
    assign write_beat = '0;
    assign write_done = '0;
    assign trk_busy = '0;
    assign err[5:4] = '0;
    assign unused_write_side = ^{poison_mark, poison_clear, wb_alloc, wb_forward, wb_beat, wb_copy,
                                 write_ready, write_next, write_beat_ready, write_resp};
  end

  bzt_axim #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumTrackers(NumTrackers),
      .Training   (Training)
  ) u_axim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_cfg_i      (tenant_cfg),
      .fill_req_i        (fill_req),
      .fill_ready_o      (fill_ready),
      .fill_beat_o       (fill_beat),
      .write_req_i       (write_req),
      .write_ready_o     (write_ready),
      .write_next_o      (write_next),
      .write_beat_i      (write_beat),
      .write_beat_ready_o(write_beat_ready),
      .write_resp_o      (write_resp),
      .ctr_wb_row_o      (ctr_wb_row),
      .m_axi_arvalid_o   (b_arvalid),
      .m_axi_arready_i   (b_arready),
      .m_axi_arid_o      (b_arid),
      .m_axi_araddr_o    (b_araddr),
      .m_axi_arlen_o     (b_arlen),
      .m_axi_arsize_o    (b_arsize),
      .m_axi_arburst_o   (b_arburst),
      .m_axi_arcache_o   (b_arcache),
      .m_axi_arprot_o    (b_arprot),
      .m_axi_rvalid_i    (b_rvalid),
      .m_axi_rready_o    (),
      .m_axi_rid_i       (b_rid),
      .m_axi_rdata_i     (b_rdata),
      .m_axi_rresp_i     (b_rresp),
      .m_axi_rlast_i     (b_rlast),
      .m_axi_awvalid_o   (b_awvalid),
      .m_axi_awready_i   (b_awready),
      .m_axi_awid_o      (b_awid),
      .m_axi_awaddr_o    (b_awaddr),
      .m_axi_awlen_o     (b_awlen),
      .m_axi_awsize_o    (b_awsize),
      .m_axi_awburst_o   (b_awburst),
      .m_axi_awcache_o   (b_awcache),
      .m_axi_awprot_o    (b_awprot),
      .m_axi_wvalid_o    (b_wvalid),
      .m_axi_wready_i    (b_wready),
      .m_axi_wdata_o     (b_wdata),
      .m_axi_wstrb_o     (b_wstrb),
      .m_axi_wlast_o     (b_wlast),
      .m_axi_bvalid_i    (b_bvalid),
      .m_axi_bready_o    (),
      .m_axi_bid_i       (b_bid),
      .m_axi_bresp_i     (b_bresp)
  );

  // ---------------------------------------------------------------------------
  // Block invariants
  // ---------------------------------------------------------------------------

  `BZT_ASSERT(ReadReadyOutOfReset, m_axi_rready_o || $past(!rst_ni))
  `BZT_ASSERT(WriteRespReadyOutOfReset, !Training || m_axi_bready_o || $past(!rst_ni))

endmodule

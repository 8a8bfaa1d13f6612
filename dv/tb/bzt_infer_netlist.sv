// Layout netlist of the inference top in place of the RTL

module bzt_infer_netlist
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumMshrs = MaxMshrs,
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
    output logic [NumTenants-1:0] req_credit_o,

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

  // The netlist has the layout size built in and takes no parameters
  bzt_infer_top u_netlist (.*);

  initial begin
    if (NumTenants != LayoutTenants || NumSets != LayoutSets || NumMshrs != LayoutMshrs ||
        NumRespRows != LayoutRespRows || NumTrackers != LayoutTrackers) begin
      $fatal(1, "bzt_infer_netlist: the netlist is built at the layout size only");
    end
  end

endmodule

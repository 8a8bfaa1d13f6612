// Uncached stand-in for the training top, for harness self-tests

module bzt_stub_train
  import bzt_pkg::*;
  import bzt_ref_pkg::*;
#(
  parameter int NumTenants = 8,
  parameter int NumSets = 256,
  parameter int NumMshrs = 64,
  parameter int NumRespRows = 64,
  parameter int NumTrackers = 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  req_valid_i,
  input  tenant_t               req_tenant_i,
  input  table_t                req_table_i,
  input  row_t                  req_row_i,
  input  tag_t                  req_tag_i,
  input  logic                  req_opcode_i,
  output logic [NumTenants-1:0] req_credit_o,
  input  logic                  pay_tvalid_i,
  output logic                  pay_tready_o,
  input  data_t                 pay_tdata_i,
  input  tenant_t               pay_tid_i,
  input  logic                  pay_tlast_i,
  output logic [NumTenants-1:0] pay_credit_o,
  output logic                  rsp_tvalid_o,
  input  logic                  rsp_tready_i,
  output data_t                 rsp_tdata_o,
  output tenant_t               rsp_tid_o,
  output logic                  rsp_tlast_o,
  output rsp_user_t             rsp_tuser_o,
  input  logic [NumTenants-1:0] rsp_credit_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [AxiIdW-1:0]     m_axi_arid_o,
  output logic [AddrW-1:0]      m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic [3:0]            m_axi_arcache_o,
  output logic [2:0]            m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [AxiIdW-1:0]     m_axi_rid_i,
  input  data_t                 m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [AxiIdW-1:0]     m_axi_awid_o,
  output logic [AddrW-1:0]      m_axi_awaddr_o,
  output logic [7:0]            m_axi_awlen_o,
  output logic [2:0]            m_axi_awsize_o,
  output logic [1:0]            m_axi_awburst_o,
  output logic [3:0]            m_axi_awcache_o,
  output logic [2:0]            m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output data_t                 m_axi_wdata_o,
  output logic [DataW/8-1:0]    m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [AxiIdW-1:0]     m_axi_bid_i,
  input  logic [1:0]            m_axi_bresp_i,
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [ApbAddrW-1:0]   paddr_i,
  input  logic [31:0]           pwdata_i,
  input  logic [3:0]            pstrb_i,
  input  logic [2:0]            pprot_i,
  output logic                  pready_o,
  output logic [31:0]           prdata_o,
  output logic                  pslverr_o,
  output logic                  irq_o
);

  typedef struct {
    tenant_t tenant;
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
  } stub_req_t;

  logic [31:0] regs[int unsigned];
  stub_req_t   queue[NumTenants][$];
  ref_row_t    payloads[NumTenants][$];
  ref_row_t    payload_partial[NumTenants];
  int          payload_beats[NumTenants];
  int          rsp_credits[NumTenants];
  int          next_tenant;
  logic [NumTenants-1:0] req_pulse;
  logic [NumTenants-1:0] pay_pulse;

  assign m_axi_rready_o = rst_ni;
  assign m_axi_bready_o = rst_ni;
  assign pay_tready_o = rst_ni;
  assign pready_o = rst_ni && psel_i && penable_i;
  assign irq_o = 1'b0;
  assign m_axi_arlen_o = AxiLen;
  assign m_axi_arsize_o = AxiSize;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCache;
  assign m_axi_arprot_o = AxiProt;
  assign m_axi_awlen_o = AxiLen;
  assign m_axi_awsize_o = AxiSize;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCache;
  assign m_axi_awprot_o = AxiProt;
  assign m_axi_wstrb_o = '1;

  function automatic logic [31:0] reg_value(input int unsigned addr);
    if (addr == RegId) return BlockIdValue;
    return regs.exists(addr) ? regs[addr] : 32'h0;
  endfunction

  // Registers, captures and credits
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_o <= '0;
      pay_credit_o <= '0;
      req_pulse = '0;
      pay_pulse = '0;
      prdata_o <= '0;
      pslverr_o <= 1'b0;
      foreach (queue[tenant]) begin
        queue[tenant].delete();
        payloads[tenant].delete();
        payload_beats[tenant] = 0;
        rsp_credits[tenant] = 0;
      end
    end else begin
      req_credit_o <= req_pulse;
      pay_credit_o <= pay_pulse;
      req_pulse = '0;
      pay_pulse = '0;
      if (psel_i && !penable_i) begin
        int unsigned addr;
        addr = {paddr_i[ApbAddrW-1:2], 2'b00};
        pslverr_o <= pwrite_i && pstrb_i != 4'hF;
        prdata_o <= reg_value(addr);
        if (pwrite_i && pstrb_i == 4'hF) begin
          if (addr == RegMaintCmd) regs[RegMaintDone] = reg_value(RegMaintDone) | 32'h1FF;
          else if (addr == RegMaintDone) regs[RegMaintDone] = reg_value(RegMaintDone) & ~pwdata_i;
          else regs[addr] = pwdata_i;
        end
      end
      if (req_valid_i && int'(req_tenant_i) < NumTenants) begin
        stub_req_t request;
        request = '{req_tenant_i, req_table_i, req_row_i, req_tag_i, opcode_e'(req_opcode_i)};
        queue[req_tenant_i].push_back(request);
      end
      if (pay_tvalid_i) begin
        payload_partial[pay_tid_i][payload_beats[pay_tid_i]*DataW+:DataW] = pay_tdata_i;
        payload_beats[pay_tid_i]++;
        if (pay_tlast_i) begin
          payloads[pay_tid_i].push_back(payload_partial[pay_tid_i]);
          payload_beats[pay_tid_i] = 0;
        end
      end
      for (int tenant = 0; tenant < NumTenants; tenant++) if (rsp_credit_i[tenant]) rsp_credits[tenant]++;
    end
  end

  // One request at a time, straight to memory
  initial begin
    m_axi_arvalid_o = 1'b0;
    m_axi_awvalid_o = 1'b0;
    m_axi_wvalid_o = 1'b0;
    rsp_tvalid_o = 1'b0;
    forever begin
      stub_req_t request;
      ref_row_t  row;
      ref_row_t  payload;
      logic [31:0] ctrl, rows;
      logic [AddrW-1:0] addr;
      status_e status;
      bit found;

      @(posedge clk_i);
      if (!rst_ni) continue;
      found = 1'b0;
      for (int step = 0; step < NumTenants && !found; step++) begin
        int tenant;
        tenant = (next_tenant + step) % NumTenants;
        if (queue[tenant].size() > 0 &&
            (queue[tenant][0].opcode == OP_LOOKUP || payloads[tenant].size() > 0)) begin
          request = queue[tenant].pop_front();
          next_tenant = tenant + 1;
          found = 1'b1;
        end
      end
      if (!found) continue;
      req_pulse[request.tenant] = 1'b1;
      if (request.opcode == OP_UPDATE) begin
        payload = payloads[request.tenant].pop_front();
        pay_pulse[request.tenant] = 1'b1;
      end

      // Decode
      ctrl = reg_value(RegTableBase + request.table_id * TableStride + RegTableCtrl);
      rows = reg_value(RegTableBase + request.table_id * TableStride + RegTableRows);
      addr = {reg_value(RegTableBase + request.table_id * TableStride + RegTableBaseHi)[7:0],
              reg_value(RegTableBase + request.table_id * TableStride + RegTableBaseLo)[31:8], 8'h00} +
             (AddrW'(request.row) << 8);
      status = ST_OKAY;
      row = '0;
      if (!ctrl[0] || ctrl[6:4] != request.tenant || request.row >= rows) status = ST_DECERR;

      // Read the row
      if (status == ST_OKAY) begin
        m_axi_arvalid_o <= 1'b1;
        m_axi_arid_o <= '0;
        m_axi_araddr_o <= addr;
        do @(posedge clk_i); while (!m_axi_arready_i);
        m_axi_arvalid_o <= 1'b0;
        for (int beat = 0; beat < 4; beat++) begin
          do @(posedge clk_i); while (!m_axi_rvalid_i);
          row[beat*DataW+:DataW] = m_axi_rdata_i;
          if (m_axi_rresp_i != AXI_OKAY) status = ST_POISON;
        end
      end

      // Write an updated row
      if (status == ST_OKAY && request.opcode == OP_UPDATE) begin
        row = row_add(format_e'(ctrl[1]), row, payload);
        m_axi_awvalid_o <= 1'b1;
        m_axi_awid_o <= '0;
        m_axi_awaddr_o <= addr;
        do @(posedge clk_i); while (!m_axi_awready_i);
        m_axi_awvalid_o <= 1'b0;
        for (int beat = 0; beat < 4; beat++) begin
          m_axi_wvalid_o <= 1'b1;
          m_axi_wdata_o <= row[beat*DataW+:DataW];
          m_axi_wlast_o <= beat == 3;
          do @(posedge clk_i); while (!m_axi_wready_i);
        end
        m_axi_wvalid_o <= 1'b0;
        do @(posedge clk_i); while (!m_axi_bvalid_i);
        if (m_axi_bresp_i != AXI_OKAY) status = ST_POISON;
      end
      if (status != ST_OKAY || request.opcode == OP_UPDATE) row = '0;

      // Respond under a credit
      while (rsp_credits[request.tenant] == 0) @(posedge clk_i);
      rsp_credits[request.tenant]--;
      for (int beat = 0; beat < (request.opcode == OP_UPDATE ? 1 : 4); beat++) begin
        rsp_tvalid_o <= 1'b1;
        rsp_tid_o <= request.tenant;
        rsp_tdata_o <= row[beat*DataW+:DataW];
        rsp_tlast_o <= request.opcode == OP_UPDATE || beat == 3;
        rsp_tuser_o <= '{request.tag, request.opcode, status};
        do @(posedge clk_i); while (!rsp_tready_i);
      end
      rsp_tvalid_o <= 1'b0;
    end
  end

endmodule

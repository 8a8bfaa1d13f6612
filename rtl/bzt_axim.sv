// AXI4 manager with deficit round robin

module bzt_axim
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter bit Training = 1'b1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,

    // Fills from mshr
    input  fill_req_t  fill_req_i,
    output logic       fill_ready_o,
    output fill_beat_t fill_beat_o,

    // Writes from wbuf
    input  write_req_t                   write_req_i,
    output logic                         write_ready_o,
    output write_next_t                  write_next_o,
    input  write_beat_t                  write_beat_i,
    output logic                         write_beat_ready_o,
    output write_done_t                  write_resp_o,
    output logic        [NumTenants-1:0] ctr_wb_row_o,

    // AXI4 read address
    output logic          m_axi_arvalid_o,
    input  logic          m_axi_arready_i,
    output axi_id_t       m_axi_arid_o,
    output addr_t         m_axi_araddr_o,
    output logic    [7:0] m_axi_arlen_o,
    output logic    [2:0] m_axi_arsize_o,
    output logic    [1:0] m_axi_arburst_o,
    output logic    [3:0] m_axi_arcache_o,
    output logic    [2:0] m_axi_arprot_o,

    // AXI4 read data
    input  logic          m_axi_rvalid_i,
    output logic          m_axi_rready_o,
    input  axi_id_t       m_axi_rid_i,
    input  data_t         m_axi_rdata_i,
    input  logic    [1:0] m_axi_rresp_i,
    input  logic          m_axi_rlast_i,

    // AXI4 write address
    output logic          m_axi_awvalid_o,
    input  logic          m_axi_awready_i,
    output axi_id_t       m_axi_awid_o,
    output addr_t         m_axi_awaddr_o,
    output logic    [7:0] m_axi_awlen_o,
    output logic    [2:0] m_axi_awsize_o,
    output logic    [1:0] m_axi_awburst_o,
    output logic    [3:0] m_axi_awcache_o,
    output logic    [2:0] m_axi_awprot_o,

    // AXI4 write data
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output data_t               m_axi_wdata_o,
    output logic  [DataW/8-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,

    // AXI4 write response
    input  logic          m_axi_bvalid_i,
    output logic          m_axi_bready_o,
    input  axi_id_t       m_axi_bid_i,
    input  logic    [1:0] m_axi_bresp_i
);

  `include "bzt_assert.svh"

  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned MshrIdxW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1;
  localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned DeficitW = WeightW + 1;

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [DeficitW-1:0] deficit_t;

  // Pick the first request after the last grant
  function automatic logic [NumTenants-1:0] rr_pick(input logic [NumTenants-1:0] request,
                                                    input tenant_idx_t last);
    logic [NumTenants-1:0] after;
    logic [NumTenants-1:0] grant;
    logic                  found;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      after[tenant] = request[tenant] && (tenant_idx_t'(tenant) > last);
    end
    if (after == '0) after = request;
    grant = '0;
    found = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (!found && after[tenant]) begin
        grant[tenant] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic tenant_idx_t encode(input logic [NumTenants-1:0] onehot);
    tenant_idx_t index;
    index = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (onehot[tenant]) index |= tenant_idx_t'(tenant);
    end
    return index;
  endfunction

  logic                         ready_q;
  logic        [NumTenants-1:0] read_pending;
  logic        [NumTenants-1:0] write_pending;
  logic        [NumTenants-1:0] read_grant;
  logic        [NumTenants-1:0] write_grant;
  logic                         read_pick;
  logic                         write_pick;
  tenant_idx_t                  read_tenant;
  tenant_idx_t                  write_tenant;

  // Hold readies low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Deficit round robin
  // -------------------------------------------------------------------------

  // Each channel keeps its own deficit per tenant, counted in rows. A picker
  // whose pending tenants have all spent their deficit ends its round and
  // refills exactly those tenants. A write round never refills reads, so the
  // AR picks of a tenant stay within its weight while it has writes waiting.
  deficit_t [NumTenants-1:0] read_deficit_d, read_deficit_q;
  deficit_t [NumTenants-1:0] write_deficit_d, write_deficit_q;
  deficit_t    [NumTenants-1:0] quantum;
  logic        [NumTenants-1:0] read_positive;
  logic        [NumTenants-1:0] write_positive;
  logic        [NumTenants-1:0] read_eligible;
  logic        [NumTenants-1:0] write_eligible;
  logic        [NumTenants-1:0] read_refill;
  logic        [NumTenants-1:0] write_refill;
  logic                         read_round_end;
  logic                         write_round_end;
  logic                         ar_free;
  logic                         aw_free;
  tenant_idx_t                  read_last_q;
  tenant_idx_t                  write_last_q;

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      quantum[tenant] = (tenant_cfg_i[tenant].weight == '0) ? deficit_t'(1) :
                        deficit_t'(tenant_cfg_i[tenant].weight);
      read_positive[tenant] = (read_deficit_q[tenant] != '0);
      write_positive[tenant] = (write_deficit_q[tenant] != '0);
    end
  end

  assign read_eligible = read_pending & read_positive;
  assign write_eligible = write_pending & write_positive;
  assign read_round_end = (read_pending != '0) && (read_eligible == '0);
  assign write_round_end = (write_pending != '0) && (write_eligible == '0);
  assign read_refill = {NumTenants{read_round_end}} & read_pending;
  assign write_refill = {NumTenants{write_round_end}} & write_pending;

  assign read_grant = ar_free ? rr_pick(read_eligible, read_last_q) : '0;
  assign write_grant = aw_free ? rr_pick(write_eligible, write_last_q) : '0;
  assign read_pick = (read_grant != '0);
  assign write_pick = (write_grant != '0);
  assign read_tenant = encode(read_grant);
  assign write_tenant = encode(write_grant);

  // Charge one row per grant and refill by the quantum
  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      read_deficit_d[tenant]  = read_deficit_q[tenant] - deficit_t'(read_grant[tenant]);
      write_deficit_d[tenant] = write_deficit_q[tenant] - deficit_t'(write_grant[tenant]);
      if (read_refill[tenant]) read_deficit_d[tenant] = read_deficit_q[tenant] + quantum[tenant];
      if (write_refill[tenant]) write_deficit_d[tenant] = write_deficit_q[tenant] + quantum[tenant];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_deficit_q <= '0;
      read_last_q <= '0;
    end else begin
      read_deficit_q  <= read_deficit_d;
      if (read_pick) read_last_q <= read_tenant;
    end
  end

  // Keep write deficits only where rows are written back
  if (Training) begin : g_write_deficit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_deficit_q <= '0;
        write_last_q <= '0;
      end else begin
        write_deficit_q <= write_deficit_d;
        if (write_pick) write_last_q <= write_tenant;
      end
    end
  end else begin : g_no_write_deficit
    logic unused_write_deficit;

    assign write_deficit_q      = '0;
    assign write_last_q         = '0;
    assign unused_write_deficit = ^{write_deficit_d, write_pick, write_tenant};
  end

  // -------------------------------------------------------------------------
  // Fills and AR
  // -------------------------------------------------------------------------

  logic                     fill_push;
  logic      [MshrIdxW-1:0] fill_head_id;
  row_addr_t                fill_head_addr;
  logic                     arvalid_q;
  logic      [MshrIdxW-1:0] arid_q;
  row_addr_t                araddr_q;

  assign fill_ready_o = ready_q;
  assign fill_push = fill_req_i.valid && fill_ready_o;

  bzt_axim_queue #(
      .NumTenants(NumTenants),
      .NumIds    (NumMshrs),
      .PayloadW  (RowAddrW)
  ) u_fill_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (fill_push),
      .push_tenant_i (tenant_idx_t'(fill_req_i.tenant)),
      .push_id_i     (MshrIdxW'(fill_req_i.mshr_id)),
      .push_payload_i(fill_req_i.addr[AddrW-1:AddrW-RowAddrW]),
      .pop_i         (read_pick),
      .pop_tenant_i  (read_tenant),
      .pending_o     (read_pending),
      .head_id_o     (fill_head_id),
      .head_payload_o(fill_head_addr)
  );

  assign ar_free = !arvalid_q || m_axi_arready_i;

  // Load the AR register from the granted tenant's queue head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      arid_q <= '0;
      araddr_q <= '0;
    end else if (read_pick) begin
      arvalid_q <= 1'b1;
      arid_q <= fill_head_id;
      araddr_q <= fill_head_addr;
    end else if (m_axi_arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid_o = arvalid_q;
  assign m_axi_arid_o = axi_id_t'(arid_q);
  assign m_axi_araddr_o = {araddr_q, 8'h00};
  assign m_axi_arlen_o = AxiLen;
  assign m_axi_arsize_o = AxiSize;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCache;
  assign m_axi_arprot_o = AxiProt;

  // -------------------------------------------------------------------------
  // R beats to mshr
  // -------------------------------------------------------------------------

  logic  [NumMshrs-1:0][BeatW-1:0] beat_count_q;
  logic                            r_fire;
  logic  [MshrIdxW-1:0]            rid_index;
  logic                            fill_valid_q;
  logic  [MshrIdxW-1:0]            fill_id_q;
  beat_t                           fill_index_q;
  logic                            fill_error_q;
  data_t                           fill_data_q;

  // Take R from the first cycle out of reset: every fill has a buffer, and
  // the memory must never see RREADY low while the block runs
  assign m_axi_rready_o = rst_ni;
  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign rid_index = MshrIdxW'(m_axi_rid_i);

  // Count beats per read id
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (r_fire) begin
      beat_count_q[rid_index] <= beat_count_q[rid_index] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_id_q <= '0;
      fill_index_q <= '0;
      fill_error_q <= 1'b0;
    end else begin
      fill_valid_q <= r_fire;
      if (r_fire) begin
        fill_id_q <= rid_index;
        fill_index_q <= beat_count_q[rid_index];
        fill_error_q <= (m_axi_rresp_i == AXI_SLVERR) || (m_axi_rresp_i == AXI_DECERR);
      end
    end
  end

  // Take the data without reset
  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      fill_data_q <= m_axi_rdata_i;
    end
  end

  assign fill_beat_o.valid = fill_valid_q;
  assign fill_beat_o.mshr_id = mshr_id_t'(fill_id_q);
  assign fill_beat_o.beat = fill_index_q;
  assign fill_beat_o.data = fill_data_q;
  assign fill_beat_o.error = fill_error_q;

  // -------------------------------------------------------------------------
  // Writes: AW, W and B
  // -------------------------------------------------------------------------

  if (Training) begin : g_write
    localparam int unsigned OrderCountW = $clog2(NumTrackers + 1);

    logic                                       write_push;
    logic        [    TrkIdxW-1:0]              write_head_id;
    row_addr_t                                  write_head_addr;
    logic                                       awvalid_q;
    logic        [    TrkIdxW-1:0]              awid_q;
    row_addr_t                                  awaddr_q;
    tenant_idx_t                                awtenant_q;
    logic                                       aw_fire;
    logic        [ NumTenants-1:0]              ctr_wb_row_q;
    logic        [NumTrackers-1:0][TrkIdxW-1:0] order_q;
    logic        [    TrkIdxW-1:0]              order_wr_q;
    logic        [    TrkIdxW-1:0]              order_rd_q;
    logic        [    TrkIdxW-1:0]              order_after;
    logic        [OrderCountW-1:0]              order_count_q;
    logic                                       order_pop;
    beat_t                                      w_beat_q;
    logic                                       w_take;
    logic        [            1:0][    DataW:0] w_fifo_q;
    logic                                       w_fifo_wr_q;
    logic                                       w_fifo_rd_q;
    logic        [            1:0]              w_fifo_count_q;
    logic                                       w_fire;
    write_done_t                                write_resp_q;

    assign write_ready_o = ready_q;
    assign write_push = write_req_i.valid && write_ready_o;

    bzt_axim_queue #(
        .NumTenants(NumTenants),
        .NumIds    (NumTrackers),
        .PayloadW  (RowAddrW)
    ) u_write_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .push_i        (write_push),
        .push_tenant_i (tenant_idx_t'(write_req_i.tenant)),
        .push_id_i     (TrkIdxW'(write_req_i.trk_id)),
        .push_payload_i(write_req_i.addr[AddrW-1:AddrW-RowAddrW]),
        .pop_i         (write_pick),
        .pop_tenant_i  (write_tenant),
        .pending_o     (write_pending),
        .head_id_o     (write_head_id),
        .head_payload_o(write_head_addr)
    );

    assign aw_free = !awvalid_q || m_axi_awready_i;
    assign aw_fire = awvalid_q && m_axi_awready_i;

    // Load the AW register from the granted tenant's queue head
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        awvalid_q <= 1'b0;
        awid_q <= '0;
        awaddr_q <= '0;
        awtenant_q <= '0;
      end else if (write_pick) begin
        awvalid_q <= 1'b1;
        awid_q <= write_head_id;
        awaddr_q <= write_head_addr;
        awtenant_q <= write_tenant;
      end else if (m_axi_awready_i) begin
        awvalid_q <= 1'b0;
      end
    end

    // Count write-back rows per tenant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_wb_row_q <= '0;
      end else begin
        ctr_wb_row_q <= '0;
        if (aw_fire) ctr_wb_row_q[awtenant_q] <= 1'b1;
      end
    end

    assign m_axi_awvalid_o = awvalid_q;
    assign m_axi_awid_o = axi_id_t'(awid_q);
    assign m_axi_awaddr_o = {awaddr_q, 8'h00};
    assign m_axi_awlen_o = AxiLen;
    assign m_axi_awsize_o = AxiSize;
    assign m_axi_awburst_o = AxiBurstIncr;
    assign m_axi_awcache_o = AxiCache;
    assign m_axi_awprot_o = AxiProt;
    assign ctr_wb_row_o = ctr_wb_row_q;

    // Keep the AW order for the W beats. A write enters the order when it
    // is picked, so its beats may go ahead of its AW handshake.
    assign w_take = write_beat_i.valid && write_beat_ready_o;
    assign order_pop = w_take && (w_beat_q == beat_t'(BeatsPerRow - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_wr_q <= '0;
        order_rd_q <= '0;
        order_count_q <= '0;
        w_beat_q <= '0;
      end else begin
        if (write_pick) begin
          order_wr_q <= (32'(order_wr_q) == NumTrackers - 1) ? '0 : order_wr_q + 1'b1;
        end
        if (order_pop) begin
          order_rd_q <= order_after;
        end
        order_count_q <= order_count_q + OrderCountW'(write_pick) - OrderCountW'(order_pop);
        if (w_take) w_beat_q <= w_beat_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_pick) begin
        order_q[order_wr_q] <= write_head_id;
      end
    end

    // Name the write after the head too, so wbuf can read its beats while
    // the head's last beat is still in flight
    assign order_after = (32'(order_rd_q) == NumTrackers - 1) ? '0 : order_rd_q + 1'b1;
    assign write_next_o.valid = (order_count_q != '0);
    assign write_next_o.trk_id = trk_id_t'(order_q[order_rd_q]);
    assign write_next_o.after_valid = (order_count_q > OrderCountW'(1));
    assign write_next_o.after_trk_id = trk_id_t'(order_q[order_after]);

    // Buffer two W beats so that ready does not wait on WREADY
    assign write_beat_ready_o = write_next_o.valid && (w_fifo_count_q != 2'd2);
    assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_fifo_wr_q <= 1'b0;
        w_fifo_rd_q <= 1'b0;
        w_fifo_count_q <= '0;
      end else begin
        if (w_take) w_fifo_wr_q <= !w_fifo_wr_q;
        if (w_fire) w_fifo_rd_q <= !w_fifo_rd_q;
        w_fifo_count_q <= w_fifo_count_q + 2'(w_take) - 2'(w_fire);
      end
    end

    always_ff @(posedge clk_i) begin
      if (w_take) begin
        w_fifo_q[w_fifo_wr_q] <= {order_pop, write_beat_i.data};
      end
    end

    assign m_axi_wvalid_o = (w_fifo_count_q != '0);
    assign m_axi_wdata_o  = w_fifo_q[w_fifo_rd_q][DataW-1:0];
    assign m_axi_wlast_o  = w_fifo_q[w_fifo_rd_q][DataW];
    assign m_axi_wstrb_o  = '1;

    // Pass B to wbuf
    assign m_axi_bready_o = rst_ni;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_resp_q <= '0;
      end else begin
        write_resp_q.valid  <= m_axi_bvalid_i && m_axi_bready_o;
        write_resp_q.trk_id <= trk_id_t'(TrkIdxW'(m_axi_bid_i));
        write_resp_q.error  <= (m_axi_bresp_i == AXI_SLVERR) || (m_axi_bresp_i == AXI_DECERR);
      end
    end

    assign write_resp_o = write_resp_q;

`ifndef SYNTHESIS
    logic [NumTrackers-1:0] aw_outstanding_q;
    logic [NumTrackers-1:0] write_busy_q;

    // Track ids for the checks below
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_outstanding_q <= '0;
        write_busy_q <= '0;
      end else begin
        if (write_push) write_busy_q[TrkIdxW'(write_req_i.trk_id)] <= 1'b1;
        if (aw_fire) aw_outstanding_q[awid_q] <= 1'b1;
        if (m_axi_bvalid_i && m_axi_bready_o) begin
          aw_outstanding_q[TrkIdxW'(m_axi_bid_i)] <= 1'b0;
          write_busy_q[TrkIdxW'(m_axi_bid_i)] <= 1'b0;
        end
      end
    end

    `BZT_ASSERT(WriteReqInRange,
                write_req_i.valid |->
                (32'(write_req_i.trk_id) < NumTrackers) &&
                (32'(write_req_i.tenant) < NumTenants))
    `BZT_ASSERT(WriteIdFree, write_push |-> !write_busy_q[TrkIdxW'(write_req_i.trk_id)])
    `BZT_ASSERT(WriteAddrAligned, write_req_i.valid |-> (write_req_i.addr[7:0] == '0))
    `BZT_ASSERT(AwStable,
                m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
                    {m_axi_awid_o, m_axi_awaddr_o}
                ))
    `BZT_ASSERT(WStable,
                m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
                    {m_axi_wdata_o, m_axi_wlast_o}
                ))
    `BZT_ASSERT(
        WBeatOrder,
        w_take |-> (write_beat_i.trk_id == write_next_o.trk_id) && (write_beat_i.beat == w_beat_q))
    `BZT_ASSERT(BIdInRange, m_axi_bvalid_i |-> (32'(m_axi_bid_i) < NumTrackers))
    `BZT_ASSERT(BIdOutstanding, m_axi_bvalid_i |-> aw_outstanding_q[TrkIdxW'(m_axi_bid_i)])
    `BZT_ASSERT(AwIdNotOutstanding, aw_fire |-> !aw_outstanding_q[awid_q])
    `BZT_ASSERT(OrderBound, order_count_q <= OrderCountW'(NumTrackers))
    `BZT_ASSERT(BreadyHigh, $past(rst_ni) |-> m_axi_bready_o)
`endif
  end else begin : g_no_write
    logic unused_write;

    assign unused_write = ^{write_req_i, write_beat_i, m_axi_awready_i, m_axi_wready_i,
                            m_axi_bvalid_i, m_axi_bid_i, m_axi_bresp_i};
    assign write_pending = '0;
    assign aw_free = 1'b0;
    assign write_ready_o = 1'b0;
    assign write_next_o = '0;
    assign write_beat_ready_o = 1'b0;
    assign write_resp_o = '0;
    assign ctr_wb_row_o = '0;
    assign m_axi_awvalid_o = 1'b0;
    assign m_axi_awid_o = '0;
    assign m_axi_awaddr_o = '0;
    assign m_axi_awlen_o = '0;
    assign m_axi_awsize_o = '0;
    assign m_axi_awburst_o = '0;
    assign m_axi_awcache_o = '0;
    assign m_axi_awprot_o = '0;
    assign m_axi_wvalid_o = 1'b0;
    assign m_axi_wdata_o = '0;
    assign m_axi_wstrb_o = '0;
    assign m_axi_wlast_o = 1'b0;
    assign m_axi_bready_o = 1'b0;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NumMshrs-1:0] ar_outstanding_q;
  logic [NumMshrs-1:0] read_busy_q;
  logic                ar_fire;
  logic                r_last_fire;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_last_fire = r_fire && (beat_count_q[rid_index] == beat_t'(BeatsPerRow - 1));

  // Track ids for the checks below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_outstanding_q <= '0;
      read_busy_q <= '0;
    end else begin
      if (fill_push) read_busy_q[MshrIdxW'(fill_req_i.mshr_id)] <= 1'b1;
      if (ar_fire) ar_outstanding_q[arid_q] <= 1'b1;
      if (r_last_fire) begin
        ar_outstanding_q[rid_index] <= 1'b0;
        read_busy_q[rid_index] <= 1'b0;
      end
    end
  end

  `BZT_ASSERT(
      FillReqInRange,
      fill_req_i.valid |-> (32'(fill_req_i.mshr_id) < NumMshrs) && (32'(fill_req_i.tenant) < NumTenants))
  `BZT_ASSERT(FillIdFree, fill_push |-> !read_busy_q[MshrIdxW'(fill_req_i.mshr_id)])
  `BZT_ASSERT(FillAddrAligned, fill_req_i.valid |-> (fill_req_i.addr[7:0] == '0))
  `BZT_ASSERT(ArStable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                        ({m_axi_arid_o, m_axi_araddr_o}))
  `BZT_ASSERT(ArIdNotOutstanding, ar_fire |-> !ar_outstanding_q[arid_q])
  `BZT_ASSERT(RIdInRange, m_axi_rvalid_i |-> (32'(m_axi_rid_i) < NumMshrs))
  `BZT_ASSERT(RIdOutstanding, r_fire |-> ar_outstanding_q[rid_index])
  `BZT_ASSERT(RLastOnFourth, r_fire |-> (m_axi_rlast_i == r_last_fire))
  `BZT_ASSERT(RreadyHigh, $past(rst_ni) |-> m_axi_rready_o)
  `BZT_ASSERT_ONEHOT0(ReadGrantOneHot, read_grant)
  `BZT_ASSERT_ONEHOT0(WriteGrantOneHot, write_grant)

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_deficit_check
    // Keep every deficit between 0 and the largest quantum
    `BZT_ASSERT(ReadDeficitRange, read_deficit_q[tenant] <= deficit_t'(2 ** WeightW - 1))
    `BZT_ASSERT(WriteDeficitRange, write_deficit_q[tenant] <= deficit_t'(2 ** WeightW - 1))
    `BZT_ASSERT(ReadRefillSpent, read_refill[tenant] |-> read_deficit_q[tenant] == '0)
    `BZT_ASSERT(WriteRefillSpent, write_refill[tenant] |-> write_deficit_q[tenant] == '0)
    `BZT_ASSERT(ReadGrantPositive, read_grant[tenant] |-> read_positive[tenant])
  end
`endif

endmodule

// Ingress payload buffer

module bzt_ingress_payload
  import bzt_pkg::*;
#(
    parameter  int unsigned NumTenants = MaxTenants,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      pay_tvalid_i,
    output logic                      pay_tready_o,
    input  data_t                     pay_tdata_i,
    input  tenant_t                   pay_tid_i,
    input  logic                      pay_tlast_i,
    output logic     [NumTenants-1:0] pay_credit_o,
    output err_evt_t                  err_o,

    output logic     [NumTenants-1:0] ready_o,
    input  logic                      move_i,
    input  logic     [TenantIdxW-1:0] move_tenant_i,
    input  rid_t                      move_rid_i,
    output beat_wr_t                  pay_wr_o
);

  `include "bzt_assert.svh"

  localparam int unsigned RowIdxW = $clog2(PayloadRows);
  localparam int unsigned HeldW = $clog2(PayloadRows + 1);
  localparam int unsigned BufAddrW = TenantIdxW + RowIdxW;
  localparam int unsigned BufDepth = NumTenants * PayloadRows;
  localparam int unsigned WriteQueueDepth = 2;

  typedef logic [RowIdxW-1:0] pay_row_t;
  typedef logic [BufAddrW-1:0] buf_addr_t;

  logic ready_q;
  logic [NumTenants-1:0][RowIdxW-1:0] wr_row_d, wr_row_q;
  logic [NumTenants-1:0][RowIdxW-1:0] rd_row_d, rd_row_q;
  logic [NumTenants-1:0][BeatW-1:0] wr_beat_d, wr_beat_q;
  logic [NumTenants-1:0] drop_d, drop_q;
  logic [NumTenants-1:0][HeldW-1:0] held_d, held_q;
  logic [NumTenants-1:0][PayloadRows-1:0][BeatsPerRow-1:0] written_d, written_q;

  logic      [ TenantIdxW-1:0] in_tenant;
  logic                        in_range;
  logic                        beat_in;
  logic                        in_first;
  logic                        start_ok;
  logic                        keep;
  logic                        refuse;
  beat_t                       in_beat;
  buf_addr_t                   in_addr;

  logic                        move_valid_q;
  beat_t                       move_beat_q;
  buf_addr_t                   move_addr_q;
  rid_t                        move_rid_q;
  logic                        out_valid_q;
  beat_t                       out_beat_q;
  rid_t                        out_rid_q;

  logic      [BeatsPerRow-1:0] move_read;
  logic      [BeatsPerRow-1:0] bank_write;
  logic      [BeatsPerRow-1:0] written_now;
  buf_addr_t [BeatsPerRow-1:0] written_addr;
  data_t     [BeatsPerRow-1:0] bank_rdata;

  // Accept every beat out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pay_tready_o = ready_q;

  // Classify the incoming beat
  if (NumTenants == MaxTenants) begin : g_all_tenants
    assign in_range = 1'b1;
  end else begin : g_some_tenants
    assign in_range = (32'(pay_tid_i) < NumTenants);
  end

  assign in_tenant = pay_tid_i[TenantIdxW-1:0];
  assign beat_in   = pay_tvalid_i && ready_q;
  assign in_beat   = wr_beat_q[in_tenant];
  assign in_first  = (in_beat == '0);
  assign start_ok  = (held_q[in_tenant] != HeldW'(PayloadRows));
  assign keep      = beat_in && in_range && (in_first ? start_ok : !drop_q[in_tenant]);
  assign refuse    = beat_in && (!in_range || (in_first && !start_ok));
  assign in_addr   = {in_tenant, wr_row_q[in_tenant]};

  // Track rows per tenant
  always_comb begin
    wr_row_d  = wr_row_q;
    rd_row_d  = rd_row_q;
    wr_beat_d = wr_beat_q;
    drop_d    = drop_q;
    held_d    = held_q;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (beat_in && in_range && (in_tenant == TenantIdxW'(tenant))) begin
        wr_beat_d[tenant] = wr_beat_q[tenant] + 1'b1;
        if (in_first) begin
          drop_d[tenant] = !start_ok;
        end
        if (keep && in_first) begin
          held_d[tenant] = held_d[tenant] + 1'b1;
        end
        if (keep && (in_beat == BeatW'(BeatsPerRow - 1))) begin
          wr_row_d[tenant] = wr_row_q[tenant] + 1'b1;
        end
      end
      if (move_i && (move_tenant_i == TenantIdxW'(tenant))) begin
        held_d[tenant]   = held_d[tenant] - 1'b1;
        rd_row_d[tenant] = rd_row_q[tenant] + 1'b1;
      end
    end
  end

  // Give the move fixed bank slots, so beats that meet it wait in a
  // short queue per bank
  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_banks
    assign move_read[bank]  = move_valid_q && (move_beat_q == BeatW'(bank));
    assign bank_write[bank] = keep && (in_beat == BeatW'(bank));

    bzt_queued_bank #(
        .Depth     (BufDepth),
        .Width     (DataW),
        .QueueDepth(WriteQueueDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_req_i      (move_read[bank]),
        .rd_addr_i     (move_addr_q),
        .rd_data_o     (bank_rdata[bank]),
        .wr_req_i      (bank_write[bank]),
        .wr_addr_i     (in_addr),
        .wr_data_i     (pay_tdata_i),
        .wr_done_o     (written_now[bank]),
        .wr_done_addr_o(written_addr[bank])
    );
  end

  // Mark beats written to the banks and clear a row when it moves out
  always_comb begin
    written_d = written_q;
    if (move_i) begin
      written_d[move_tenant_i][rd_row_q[move_tenant_i]] = '0;
    end
    for (int bank = 0; bank < BeatsPerRow; bank++) begin
      if (written_now[bank]) begin
        written_d[written_addr[bank][BufAddrW-1-:TenantIdxW]]
                 [written_addr[bank][RowIdxW-1:0]][bank] = 1'b1;
      end
    end
  end

  // Offer a tenant once its oldest row is in the banks
  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_ready
    assign ready_o[tenant] = &written_q[tenant][rd_row_q[tenant]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_row_q      <= '0;
      rd_row_q      <= '0;
      wr_beat_q     <= '0;
      drop_q        <= '0;
      held_q        <= '0;
      written_q     <= '0;
    end else begin
      wr_row_q      <= wr_row_d;
      rd_row_q      <= rd_row_d;
      wr_beat_q     <= wr_beat_d;
      drop_q        <= drop_d;
      held_q        <= held_d;
      written_q     <= written_d;
    end
  end

  // Read one beat a cycle from S to S+3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
      move_beat_q  <= '0;
      move_addr_q  <= '0;
      move_rid_q   <= '0;
      out_valid_q  <= 1'b0;
      out_beat_q   <= '0;
      out_rid_q    <= '0;
      pay_credit_o <= '0;
      err_o        <= '0;
    end else begin
      if (move_i) begin
        move_valid_q <= 1'b1;
        move_beat_q  <= '0;
        move_addr_q  <= {move_tenant_i, rd_row_q[move_tenant_i]};
        move_rid_q   <= move_rid_i;
      end else if (move_valid_q) begin
        move_valid_q <= (move_beat_q != BeatW'(BeatsPerRow - 1));
        move_beat_q  <= move_beat_q + 1'b1;
      end
      out_valid_q  <= move_valid_q;
      out_beat_q   <= move_beat_q;
      out_rid_q    <= move_rid_q;
      pay_credit_o <= NumTenants'(move_i) << move_tenant_i;
      err_o        <= '{valid: refuse, code: ERR_NO_PAY_CREDIT, tenant: pay_tid_i, key: '0};
    end
  end

  assign pay_wr_o = '{
          valid: out_valid_q,
          rid: out_rid_q,
          beat: out_beat_q,
          data: bank_rdata[out_beat_q]
      };

  `BZT_ASSERT(MoveHasRow, move_i |-> ready_o[move_tenant_i])
  `BZT_ASSERT(MoveSpacing, move_i |-> (!move_valid_q || (move_beat_q == BeatW'(BeatsPerRow - 1))))
  `BZT_ASSERT(LastBeatMarked,
              (beat_in && in_range) |-> (pay_tlast_i == (in_beat == BeatW'(BeatsPerRow - 1))))
  `BZT_ASSERT_KNOWN(PayWrValidKnown, pay_wr_o.valid)

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_checks
    `BZT_ASSERT(HeldInRange, held_q[tenant] <= HeldW'(PayloadRows))
  end

endmodule

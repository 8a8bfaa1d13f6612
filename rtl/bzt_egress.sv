// Response buffer and response port

module bzt_egress
  import bzt_pkg::*;
#(
    parameter  int unsigned NumTenants  = MaxTenants,
    parameter  int unsigned NumRespRows = MaxRespRows,
    parameter  bit          Training    = 1'b1,
    localparam int unsigned TenantIdxW  = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,

    // Row allocation at issue
    output logic      [NumTenants-1:0] rsp_can_take_o,
    output rid_t                       rsp_free_rid_o,
    input  rsp_take_t                  rsp_take_i,

    // Payload move from ingress
    input beat_wr_t pay_wr_i,

    // Data array: hit beats and payload reads, fixed timing
    input  rsp_beat_t da_beat_i,
    input  pay_rd_t   da_pay_rd_i,
    output data_t     da_pay_data_o,

    // MSHR: replay beats and payload reads, with ready
    input  rsp_beat_t mshr_beat_i,
    output logic      mshr_beat_ready_o,
    input  pay_rd_t   mshr_pay_rd_i,
    output logic      mshr_pay_rd_ready_o,
    output data_t     mshr_pay_data_o,

    // Completions, taken in this order within a cycle
    input rsp_done_t tp_done_i,
    input rsp_done_t da_done_i,
    input rsp_done_t mshr_done_i,

    // Response port
    output logic                       rsp_tvalid_o,
    input  logic                       rsp_tready_i,
    output data_t                      rsp_tdata_o,
    output tenant_t                    rsp_tid_o,
    output logic                       rsp_tlast_o,
    output rsp_user_t                  rsp_tuser_o,
    input  logic      [NumTenants-1:0] rsp_credit_i
);

  `include "bzt_assert.svh"

  localparam int unsigned RowIdxW = (NumRespRows > 1) ? $clog2(NumRespRows) : 1;
  localparam int unsigned NumDoneSources = 3;
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned CreditW = 8;
  localparam int unsigned QuotaCountW = $clog2(NumRespRows + 1);
  localparam logic [CreditW-1:0] CreditMax = '1;

  typedef logic [RowIdxW-1:0] row_idx_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  typedef struct packed {
    row_idx_t    row;
    tenant_idx_t tenant;
    logic        last;
    rsp_user_t   user;
    data_t       data;
  } out_beat_t;

  typedef struct packed {
    logic        valid;
    row_idx_t    row;
    tenant_idx_t tenant;
    logic        last;
    rsp_user_t   user;
    beat_t       beat;
  } port_read_t;

  // Row state
  logic [NumRespRows-1:0] free_d, free_q;
  logic [NumRespRows-1:0] done_d, done_q;
  logic [NumRespRows-1:0] started_d, started_q;
  logic [NumRespRows-1:0] zero_d, zero_q;
  logic [NumRespRows-1:0][BeatsPerRow-1:0] stored_d, stored_q;
  tenant_idx_t [NumRespRows-1:0] row_tenant_d, row_tenant_q;
  tag_t [NumRespRows-1:0] row_tag_d, row_tag_q;
  opcode_e [NumRespRows-1:0] row_opcode_d, row_opcode_q;
  status_e [NumRespRows-1:0] row_status_d, row_status_q;

  row_idx_t                                          free_row;
  logic        [    NumTenants-1:0]                  quota_release;
  logic        [    NumTenants-1:0][QuotaCountW-1:0] quota_count;
  logic        [   QuotaCountW-1:0]                  quota_free;

  rsp_done_t   [NumDoneSources-1:0]                  done_in;
  logic        [NumDoneSources-1:0]                  order_push;
  tenant_idx_t [NumDoneSources-1:0]                  order_push_tenant;
  row_idx_t    [NumDoneSources-1:0]                  order_push_row;
  logic        [    NumTenants-1:0]                  order_valid;
  row_idx_t    [    NumTenants-1:0]                  order_head;

  // Bank use
  logic        [   BeatsPerRow-1:0]                  pay_write;
  logic        [   BeatsPerRow-1:0]                  da_write;
  logic        [   BeatsPerRow-1:0]                  da_read;
  logic        [   BeatsPerRow-1:0]                  busy_high;
  logic        [   BeatsPerRow-1:0]                  port_read;
  logic        [   BeatsPerRow-1:0]                  busy_mid;
  logic        [   BeatsPerRow-1:0]                  mshr_read;
  logic        [   BeatsPerRow-1:0]                  mshr_write;
  logic        [   BeatsPerRow-1:0]                  bank_req;
  logic        [   BeatsPerRow-1:0]                  bank_we;
  row_idx_t    [   BeatsPerRow-1:0]                  bank_addr;
  data_t       [   BeatsPerRow-1:0]                  bank_wdata;
  data_t       [   BeatsPerRow-1:0]                  bank_rdata;
  logic                                              mshr_beat_take;
  beat_t                                             da_read_beat_q;
  beat_t                                             mshr_read_beat_q;

  // Port engine
  logic        [    NumTenants-1:0][    CreditW-1:0] credit_q;
  logic        [    NumTenants-1:0]                  ready_tenants;
  logic                                              any_ready;
  tenant_idx_t                                       rr_ptr_q;
  tenant_idx_t                                       queue_tenant;
  row_idx_t                                          queue_row;
  row_idx_t                                          cut_row;
  tenant_idx_t                                       cut_tenant;
  logic                                              cut_start;
  logic                                              queue_start;
  logic                                              start;
  logic                                              cur_valid_q;
  row_idx_t                                          cur_row_q;
  tenant_idx_t                                       cur_tenant_q;
  beat_t                                             cur_beat_q;
  beat_t                                             cur_last_q;
  logic                                              cur_zero_q;
  logic                                              act_valid;
  row_idx_t                                          act_row;
  tenant_idx_t                                       act_tenant;
  beat_t                                             act_beat;
  beat_t                                             act_last;
  logic                                              act_zero;
  logic                                              act_is_last;
  logic                                              da_done_here;
  logic                                              status_known;
  logic                                              direct_beat;
  logic                                              space;
  logic                                              issue_zero;
  logic                                              issue_direct;
  logic                                              issue_read;
  logic                                              issue;
  rsp_user_t                                         act_user;
  port_read_t                                        read_q;
  out_beat_t                                         read_beat;
  out_beat_t                                         direct_out;
  out_beat_t                                         port_head;
  logic        [    FifoCountW-1:0]                  fifo_count;
  logic                                              port_done;

  // Reserve rows under the tenant quota and hand out the lowest free row
  bzt_quota #(
      .NumTenants(NumTenants),
      .PoolSize  (NumRespRows)
  ) u_quota (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (quota_cfg(tenant_cfg_i)),
      .take_i       (rsp_take_i.valid),
      .take_tenant_i(tenant_idx_t'(rsp_take_i.tenant)),
      .release_i    (quota_release),
      .can_take_o   (rsp_can_take_o),
      .count_o      (quota_count),
      .free_o       (quota_free)
  );

  function automatic quota_cfg_t [NumTenants-1:0] quota_cfg(
      input tenant_cfg_t [NumTenants-1:0] cfg);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      quota_cfg[tenant] = cfg[tenant].rsp_quota;
    end
  endfunction

  always_comb begin
    free_row = '0;
    for (int row = NumRespRows - 1; row >= 0; row--) begin
      if (free_q[row]) begin
        free_row = row_idx_t'(row);
      end
    end
  end

  assign rsp_free_rid_o = rid_t'(free_row);

  // Arbitrate the four beat banks: payload move, data array, port, mshr
  assign mshr_beat_take = mshr_beat_i.valid && mshr_beat_ready_o;

  for (genvar bank = 0; bank < BeatsPerRow; bank++) begin : g_banks
    assign pay_write[bank] = pay_wr_i.valid && (pay_wr_i.beat == BeatW'(bank));
    assign da_write[bank] = da_beat_i.valid && (da_beat_i.beat == BeatW'(bank));
    assign da_read[bank] = da_pay_rd_i.valid && (da_pay_rd_i.beat == BeatW'(bank));
    assign busy_high[bank] = pay_write[bank] || da_write[bank] || da_read[bank];
    assign port_read[bank] = issue_read && (act_beat == BeatW'(bank));
    assign busy_mid[bank] = busy_high[bank] || port_read[bank];
    assign mshr_read[bank]  = mshr_pay_rd_i.valid && (mshr_pay_rd_i.beat == BeatW'(bank)) &&
                              !busy_mid[bank];
    assign mshr_write[bank] = mshr_beat_i.valid && (mshr_beat_i.beat == BeatW'(bank)) &&
                              !busy_mid[bank] && !mshr_read[bank];

    assign bank_req[bank] = busy_mid[bank] || mshr_read[bank] || mshr_write[bank];
    assign bank_we[bank] = pay_write[bank] || da_write[bank] || mshr_write[bank];

    always_comb begin
      bank_addr[bank]  = row_idx_t'(mshr_beat_i.rid);
      bank_wdata[bank] = mshr_beat_i.data;
      if (pay_write[bank]) begin
        bank_addr[bank]  = row_idx_t'(pay_wr_i.rid);
        bank_wdata[bank] = pay_wr_i.data;
      end else if (da_write[bank]) begin
        bank_addr[bank]  = row_idx_t'(da_beat_i.rid);
        bank_wdata[bank] = da_beat_i.data;
      end else if (da_read[bank]) begin
        bank_addr[bank] = row_idx_t'(da_pay_rd_i.rid);
      end else if (port_read[bank]) begin
        bank_addr[bank] = act_row;
      end else if (mshr_read[bank]) begin
        bank_addr[bank] = row_idx_t'(mshr_pay_rd_i.rid);
      end
    end

    bzt_ram_sp #(
        .Depth(NumRespRows),
        .Width(DataW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );

    `BZT_ASSERT(DataArrayMissesPayloadMove, !(pay_write[bank] && (da_write[bank] || da_read[bank])))
  end

  assign mshr_pay_rd_ready_o = !busy_mid[mshr_pay_rd_i.beat];
  assign mshr_beat_ready_o   = !busy_mid[mshr_beat_i.beat] &&
                               !(mshr_pay_rd_i.valid && (mshr_pay_rd_i.beat == mshr_beat_i.beat));

  // Return payload read data one cycle after the read, where updates exist
  if (Training) begin : g_pay_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        da_read_beat_q   <= '0;
        mshr_read_beat_q <= '0;
      end else begin
        if (da_pay_rd_i.valid) begin
          da_read_beat_q <= da_pay_rd_i.beat;
        end
        if (mshr_pay_rd_i.valid && mshr_pay_rd_ready_o) begin
          mshr_read_beat_q <= mshr_pay_rd_i.beat;
        end
      end
    end
  end else begin : g_no_pay_read
    assign da_read_beat_q   = '0;
    assign mshr_read_beat_q = '0;
  end

  assign da_pay_data_o = bank_rdata[da_read_beat_q];
  assign mshr_pay_data_o = bank_rdata[mshr_read_beat_q];

  // Complete responses and queue them per tenant, unless already on the port
  assign done_in = {mshr_done_i, da_done_i, tp_done_i};

  always_comb begin
    free_d       = free_q;
    done_d       = done_q;
    started_d    = started_q;
    zero_d       = zero_q;
    stored_d     = stored_q;
    row_tenant_d = row_tenant_q;
    row_tag_d    = row_tag_q;
    row_opcode_d = row_opcode_q;
    row_status_d = row_status_q;

    if (rsp_take_i.valid) begin
      free_d[free_row]       = 1'b0;
      done_d[free_row]       = 1'b0;
      started_d[free_row]    = 1'b0;
      zero_d[free_row]       = 1'b0;
      stored_d[free_row]     = '0;
      row_tenant_d[free_row] = tenant_idx_t'(rsp_take_i.tenant);
      row_tag_d[free_row]    = rsp_take_i.tag;
      row_opcode_d[free_row] = rsp_take_i.opcode;
      row_status_d[free_row] = ST_OKAY;
    end

    if (da_beat_i.valid) begin
      stored_d[row_idx_t'(da_beat_i.rid)][da_beat_i.beat] = 1'b1;
    end
    if (mshr_beat_take) begin
      stored_d[row_idx_t'(mshr_beat_i.rid)][mshr_beat_i.beat] = 1'b1;
    end

    for (int source = 0; source < NumDoneSources; source++) begin
      order_push[source]        = 1'b0;
      order_push_tenant[source] = row_tenant_q[row_idx_t'(done_in[source].rid)];
      order_push_row[source]    = row_idx_t'(done_in[source].rid);
      if (done_in[source].valid) begin
        done_d[order_push_row[source]] = 1'b1;
        row_status_d[order_push_row[source]] = done_in[source].status;
        zero_d[order_push_row[source]]       =
            (row_opcode_q[order_push_row[source]] == OP_UPDATE) ||
            (stored_d[order_push_row[source]] != '1);
        order_push[source] = !started_q[order_push_row[source]];
      end
    end

    if (start) begin
      started_d[act_row] = 1'b1;
    end
    if (port_done) begin
      free_d[port_head.row] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      done_q       <= '0;
      started_q    <= '0;
      zero_q       <= '0;
      stored_q     <= '0;
      row_tenant_q <= '0;
      row_tag_q    <= '0;
      row_status_q <= {NumRespRows{ST_OKAY}};
    end else begin
      free_q       <= free_d;
      done_q       <= done_d;
      started_q    <= started_d;
      zero_q       <= zero_d;
      stored_q     <= stored_d;
      row_tenant_q <= row_tenant_d;
      row_tag_q    <= row_tag_d;
      row_status_q <= row_status_d;
    end
  end

  // Keep each row's opcode only where updates exist
  if (Training) begin : g_row_opcode
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_opcode_q <= {NumRespRows{OP_LOOKUP}};
      end else begin
        row_opcode_q <= row_opcode_d;
      end
    end
  end else begin : g_no_row_opcode
    logic unused_opcode;

    assign row_opcode_q  = {NumRespRows{OP_LOOKUP}};
    assign unused_opcode = ^row_opcode_d;
  end

  bzt_egress_order #(
      .NumTenants(NumTenants),
      .NumRows   (NumRespRows),
      .NumPushes (NumDoneSources)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (order_push),
      .push_tenant_i(order_push_tenant),
      .push_row_i   (order_push_row),
      .pop_i        (queue_start),
      .pop_tenant_i (queue_tenant),
      .valid_o      (order_valid),
      .head_o       (order_head)
  );

  // Choose the next response: a queued one by round robin among tenants
  // with a credit, else a data array hit as its first beat arrives
  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_ready
    assign ready_tenants[tenant] = order_valid[tenant] && (credit_q[tenant] != '0);
  end

  assign any_ready = |ready_tenants;

  always_comb begin
    logic        found;
    tenant_idx_t index;
    found        = 1'b0;
    queue_tenant = '0;
    index        = rr_ptr_q;
    for (int step = 0; step < NumTenants; step++) begin
      if (!found && ready_tenants[index]) begin
        found        = 1'b1;
        queue_tenant = index;
      end
      index = (index == tenant_idx_t'(NumTenants - 1)) ? '0 : index + 1'b1;
    end
  end

  assign queue_row = order_head[queue_tenant];
  assign cut_row = row_idx_t'(da_beat_i.rid);
  assign cut_tenant = row_tenant_q[cut_row];
  assign space = (32'(fifo_count) + 32'(read_q.valid)) < FifoDepth;
  assign queue_start = !cur_valid_q && any_ready;
  assign cut_start   = !cur_valid_q && !any_ready && da_beat_i.valid &&
                       (da_beat_i.beat == '0) && (credit_q[cut_tenant] != '0) && space;
  assign start = queue_start || cut_start;

  // Issue one beat a cycle of the active response, straight from the data
  // array, from the banks or as zeros
  always_comb begin
    act_valid  = 1'b1;
    act_row    = cur_row_q;
    act_tenant = cur_tenant_q;
    act_beat   = cur_beat_q;
    act_last   = cur_last_q;
    act_zero   = cur_zero_q;
    if (!cur_valid_q) begin
      act_valid  = start;
      act_row    = cut_start ? cut_row : queue_row;
      act_tenant = cut_start ? cut_tenant : queue_tenant;
      act_beat   = '0;
      act_last   = (row_opcode_q[act_row] == OP_LOOKUP) ? BeatW'(BeatsPerRow - 1) : '0;
      act_zero   = !cut_start && zero_q[queue_row];
    end
  end

  assign act_is_last = (act_beat == act_last);
  assign da_done_here = da_done_i.valid && (row_idx_t'(da_done_i.rid) == act_row);
  assign status_known = !act_is_last || done_q[act_row] || da_done_here;
  assign direct_beat  = da_beat_i.valid && (row_idx_t'(da_beat_i.rid) == act_row) &&
                        (da_beat_i.beat == act_beat);
  assign issue_zero = act_valid && act_zero && space;
  assign issue_direct = act_valid && !act_zero && direct_beat && space && status_known;
  assign issue_read   = act_valid && !act_zero && !direct_beat && stored_q[act_row][act_beat] &&
                        !busy_high[act_beat] && space && status_known;
  assign issue = issue_zero || issue_direct || issue_read;

  assign act_user = '{
          tag: row_tag_q[act_row],
          opcode: row_opcode_q[act_row],
          status: !act_is_last ? ST_OKAY : da_done_here ? da_done_i.status : row_status_q[act_row]
      };

  assign direct_out = '{
          row: act_row,
          tenant: act_tenant,
          last: act_is_last,
          user: act_user,
          data: issue_zero ? '0 : da_beat_i.data
      };

  assign read_beat = '{
          row: read_q.row,
          tenant: read_q.tenant,
          last: read_q.last,
          user: read_q.user,
          data: bank_rdata[read_q.beat]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_row_q    <= '0;
      cur_tenant_q <= '0;
      cur_beat_q   <= '0;
      cur_last_q   <= '0;
      cur_zero_q   <= 1'b0;
      read_q       <= '0;
      rr_ptr_q     <= '0;
    end else begin
      cur_valid_q <= act_valid && !(issue && act_is_last);
      cur_row_q <= act_row;
      cur_tenant_q <= act_tenant;
      cur_beat_q <= act_beat + BeatW'(issue);
      cur_last_q <= act_last;
      cur_zero_q <= act_zero;
      read_q <= '{
          valid: issue_read,
          row: act_row,
          tenant: act_tenant,
          last: act_is_last,
          user: act_user,
          beat: act_beat
      };
      if (queue_start) begin
        rr_ptr_q <= (queue_tenant == tenant_idx_t'(NumTenants - 1)) ? '0 : queue_tenant + 1'b1;
      end
    end
  end

  // Count response credits, spent as a response starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (start && (act_tenant == tenant_idx_t'(tenant))) begin
          credit_q[tenant] <= credit_q[tenant] - CreditW'(!rsp_credit_i[tenant]);
        end else if (rsp_credit_i[tenant] && (credit_q[tenant] != CreditMax)) begin
          credit_q[tenant] <= credit_q[tenant] + 1'b1;
        end
      end
    end
  end

  // Queue the opcode for the port only where updates exist
  localparam int unsigned FifoW = $bits(out_beat_t) - (Training ? 0 : $bits(opcode_e));

  logic [FifoW-1:0] fifo_first;
  logic [FifoW-1:0] fifo_second;
  logic [FifoW-1:0] fifo_head;

  if (Training) begin : g_fifo_opcode
    assign fifo_first  = read_beat;
    assign fifo_second = direct_out;
    assign port_head   = fifo_head;
  end else begin : g_fifo_lookup
    typedef struct packed {
      row_idx_t    row;
      tenant_idx_t tenant;
      logic        last;
      tag_t        tag;
      status_e     status;
      data_t       data;
    } lookup_beat_t;

    lookup_beat_t lookup_head;
    logic         unused_opcode;

    function automatic lookup_beat_t lookup_beat(out_beat_t beat);
      return '{
          row: beat.row,
          tenant: beat.tenant,
          last: beat.last,
          tag: beat.user.tag,
          status: beat.user.status,
          data: beat.data
      };
    endfunction

    assign fifo_first = lookup_beat(read_beat);
    assign fifo_second = lookup_beat(direct_out);
    assign lookup_head = fifo_head;
    assign port_head = '{
            row: lookup_head.row,
            tenant: lookup_head.tenant,
            last: lookup_head.last,
            user: '{tag: lookup_head.tag, opcode: OP_LOOKUP, status: lookup_head.status},
            data: lookup_head.data
        };
    assign unused_opcode = read_beat.user.opcode ^ direct_out.user.opcode;
  end

  // Drive the port from the output queue
  bzt_egress_fifo #(
      .Width(FifoW),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_first_i (read_q.valid),
      .first_i      (fifo_first),
      .push_second_i(issue_zero || issue_direct),
      .second_i     (fifo_second),
      .valid_o      (rsp_tvalid_o),
      .ready_i      (rsp_tready_i),
      .head_o       (fifo_head),
      .count_o      (fifo_count)
  );

  assign rsp_tdata_o = port_head.data;
  assign rsp_tid_o   = tenant_t'(port_head.tenant);
  assign rsp_tlast_o = port_head.last;
  assign rsp_tuser_o = port_head.user;
  assign port_done   = rsp_tvalid_o && rsp_tready_i && port_head.last;

  always_comb begin
    quota_release = '0;
    quota_release[port_head.tenant] = port_done;
  end

  // Use only the response quota of the tenant configuration
  logic unused_inputs;
  assign unused_inputs = ^{tenant_cfg_i, da_beat_i.poison, mshr_beat_i.poison, quota_count,
                           quota_free};

  `BZT_ASSERT(DataArrayOneAccess, !(da_beat_i.valid && da_pay_rd_i.valid))
  `BZT_ASSERT(TakeHasRow, rsp_take_i.valid |-> (free_q != '0))
  `BZT_ASSERT(
      PayloadToHeldUpdate,
      pay_wr_i.valid |-> !free_q[row_idx_t'(pay_wr_i.rid)] && (row_opcode_q[row_idx_t'(pay_wr_i.rid)] == OP_UPDATE))
  `BZT_ASSERT(
      HitBeatToHeldLookup,
      da_beat_i.valid |-> !free_q[cut_row] && !done_q[cut_row] && (row_opcode_q[cut_row] == OP_LOOKUP))
  `BZT_ASSERT(
      ReplayBeatToHeldLookup,
      mshr_beat_i.valid |-> !free_q[row_idx_t'(mshr_beat_i.rid)] && (row_opcode_q[row_idx_t'(mshr_beat_i.rid)] == OP_LOOKUP))
  `BZT_ASSERT(StartWithCredit, start |-> (credit_q[act_tenant] != '0))
  `BZT_ASSERT(CutThroughFirstBeat, cut_start |-> issue_direct)
  `BZT_ASSERT(PortStable, (rsp_tvalid_o && !rsp_tready_i) |=> (rsp_tvalid_o && $stable(rsp_tdata_o)
                          && $stable(rsp_tuser_o) && $stable(rsp_tid_o) && $stable(rsp_tlast_o)))
  `BZT_ASSERT_KNOWN(PortValidKnown, rsp_tvalid_o)

  for (genvar source = 0; source < NumDoneSources; source++) begin : g_done_checks
    `BZT_ASSERT(DoneOnHeldRow,
                done_in[source].valid |-> !free_q[order_push_row[source]] &&
                                          !done_q[order_push_row[source]])
    // A failed fill can leave a lookup with part of its row, which goes out
    // as zeros, but a good lookup always has all four beats
    `BZT_ASSERT(LookupDoneWholeRow,
                (done_in[source].valid && (done_in[source].status == ST_OKAY) &&
                 (row_opcode_q[order_push_row[source]] == OP_LOOKUP)) |->
                    (stored_d[order_push_row[source]] == '1))
    for (genvar other = source + 1; other < NumDoneSources; other++) begin : g_pairs
      `BZT_ASSERT(DoneRowsDistinct,
                  (done_in[source].valid && done_in[other].valid) |->
                      (done_in[source].rid != done_in[other].rid))
    end
  end

endmodule

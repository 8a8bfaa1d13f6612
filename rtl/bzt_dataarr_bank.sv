// Data array bank, queue and schedule

module bzt_dataarr_bank
  import bzt_pkg::*;
#(
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned QueueDepth = 16,
    parameter bit Training = 1'b1,
    localparam int unsigned EnqPorts = 4,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned CountW = IdxW + 1,
    localparam int unsigned SetIdxW = $clog2(NumSets / NumBanks),
    localparam int unsigned RowIdxW = SetIdxW + WayW
) (
    input logic clk_i,
    input logic rst_ni,

    // Operations of this bank in queue order
    input  da_op_t [EnqPorts-1:0] enq_i,
    output logic   [  CountW-1:0] free_o,
    input  logic   [NumMshrs-1:0] fill_final_i,

    // Update that used gradacc last, when it sits in this bank
    input logic            fwd_valid_i,
    input logic [IdxW-1:0] fwd_idx_i,

    // Operation ready to start, and its grant
    output logic                cand_valid_o,
    output da_port_e            cand_port_o,
    output da_op_t              cand_op_o,
    output logic                cand_forward_o,
    output logic     [IdxW-1:0] cand_idx_o,
    input  logic                grant_i,

    // Update write placed two cycles after its grant
    input logic               upd_ins_i,
    input logic               upd_ins_slip_i,
    input logic [RowIdxW-1:0] upd_ins_row_i,
    input logic [   IdxW-1:0] upd_ins_idx_i,

    // Write data of the current write beat
    input  logic  [BankDataW-1:0] fill_wdata_i,
    input  logic  [BankDataW-1:0] upd_wdata_i,
    input  logic                  upd_wr_en_i,
    output logic                  upd_wr_o,
    output beat_t                 upd_wr_beat_o,

    // Update write landed, its placeholder is done
    output logic            hold_done_o,
    output logic [IdxW-1:0] hold_done_idx_o,

    // Read data, one cycle after the RAM access
    output logic                    rd_valid_o,
    output da_cmd_e                 rd_cmd_o,
    output beat_t                   rd_beat_o,
    output logic    [BankDataW-1:0] rdata_o
);

  `include "bzt_assert.svh"

  localparam int unsigned RowsPerBank = NumSets / NumBanks * NumWays;
  localparam int unsigned BankDepth = RowsPerBank * BeatsPerRow;
  localparam int unsigned BankAddrW = RowIdxW + BeatW;

  // Schedule positions, counted in cycles from now. A read granted now
  // occupies 1 to 4, a fill write 3 to 6, and an update write 12 to 15, or
  // 13 to 16 when its egress stream slips. The write is placed two cycles
  // after the grant, once the slip is known. Without updates the schedule
  // ends with the last fill write.
  localparam int unsigned ReadFirst = 1;
  localparam int unsigned FillFirst = 3;
  localparam int unsigned UpdFirst = 12;
  localparam int unsigned UpdPlaceDelay = 2;
  localparam int unsigned SchedDepth = Training ? 17 : FillFirst + BeatsPerRow - 1;

  typedef logic [RowIdxW-1:0] row_idx_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic     valid;
    da_cmd_e  cmd;
    beat_t    beat;
    row_idx_t row;
    idx_t     idx;
  } sched_t;

  function automatic row_idx_t row_of(input logic [SetIdxW-1:0] set_in_bank, input way_t way);
    return {set_in_bank, way};
  endfunction

  function automatic logic is_fill(input da_op_e op);
    return op == DA_FILL;
  endfunction

  function automatic logic is_update(input da_op_e op);
    return Training && (op == DA_UPDATE);
  endfunction

  function automatic da_port_e port_of(input da_op_e op);
    if (op == DA_FILL) return DA_PORT_FILL;
    if ((op == DA_VICTIM) || (op == DA_WB_ROW)) return DA_PORT_WBUF;
    return DA_PORT_EGRESS;
  endfunction

  // Widen the final flags to every MSHR id
  logic [MaxMshrs-1:0] final_any;

  assign final_any = MaxMshrs'(fill_final_i);

  // Queue state
  da_op_t [QueueDepth-1:0] entry_q;
  logic [QueueDepth-1:0] live_d, live_q;
  logic [QueueDepth-1:0] hold_d, hold_q;
  logic [QueueDepth-1:0] final_q;
  logic [CountW-1:0] head_d, head_q;
  logic [CountW-1:0] tail_d, tail_q;
  idx_t head_idx;
  idx_t tail_idx;

  assign head_idx = head_q[IdxW-1:0];
  assign tail_idx = tail_q[IdxW-1:0];

  // Place incoming operations behind the tail
  logic [EnqPorts-1:0]           enq_valid;
  logic [EnqPorts-1:0][IdxW-1:0] enq_idx;
  logic [  CountW-1:0]           enq_count;

  always_comb begin
    enq_count = '0;
    for (int port = 0; port < EnqPorts; port++) begin
      enq_valid[port] = enq_i[port].valid;
      enq_idx[port]   = tail_idx + enq_count[IdxW-1:0];
      enq_count       = enq_count + CountW'(enq_valid[port]);
    end
  end

  // Find the oldest entry that can act: a read, or a fill whose buffer is final
  logic [QueueDepth-1:0]           actionable;
  logic [QueueDepth-1:0][IdxW-1:0] age;
  logic                            head_found;
  idx_t                            head_entry;
  idx_t                            head_age;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      actionable[entry] = live_q[entry] && !hold_q[entry] &&
          (!is_fill(entry_q[entry].op) || final_q[entry]);
      age[entry] = IdxW'(entry) - head_idx;
    end
    head_found = 1'b0;
    head_age   = '0;
    for (int offset = QueueDepth - 1; offset >= 0; offset--) begin
      if (actionable[head_idx+IdxW'(offset)]) begin
        head_found = 1'b1;
        head_age   = IdxW'(offset);
      end
    end
    head_entry = head_idx + head_age;
  end

  // Older live entries of the same row block it. Every older live entry is
  // a placeholder or a fill that is not final.
  da_op_t                    head_op;
  row_idx_t                  head_row;
  logic     [QueueDepth-1:0] blockers;
  logic                      forward_ok;
  logic                      queue_ready;

  assign head_op  = entry_q[head_entry];
  assign head_row = row_of(head_op.set[BankW+:SetIdxW], head_op.way);

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      blockers[entry] = live_q[entry] && (age[entry] < head_age) &&
          (row_of(entry_q[entry].set[BankW+:SetIdxW], entry_q[entry].way) == head_row);
    end
  end

  // Chain an update on gradacc's last result when every blocker is an
  // update placeholder and the newest of them used gradacc last
  assign forward_ok = is_update(
      head_op.op
  ) && fwd_valid_i && blockers[fwd_idx_i] && ((blockers & ~hold_q) == '0);
  assign queue_ready = head_found && ((blockers == '0) || forward_ok);

  // Let a read that finds no live entry start in the cycle it arrives
  logic   bypass;
  da_op_t bypass_op;

  always_comb begin
    bypass_op = enq_i[0];
    for (int port = EnqPorts - 1; port >= 0; port--) begin
      if (enq_valid[port]) bypass_op = enq_i[port];
    end
  end

  assign bypass = (live_q == '0) && (enq_valid != '0) && !is_fill(bypass_op.op);

  // Offer the candidate when its bank cycles are free
  sched_t [SchedDepth-1:0] sched_d, sched_q;
  logic [SchedDepth-1:0] busy;
  logic                  cand_ready;
  logic                  cand_reads;
  logic                  upd_window_busy;
  logic                  window_free;

  always_comb begin
    for (int pos = 0; pos < SchedDepth; pos++) begin
      busy[pos] = sched_q[pos].valid;
    end
  end

  assign cand_op_o      = bypass ? bypass_op : head_op;
  assign cand_idx_o     = bypass ? tail_idx : head_entry;
  assign cand_forward_o = !bypass && (blockers != '0);
  assign cand_port_o    = port_of(cand_op_o.op);
  assign cand_ready     = bypass || queue_ready;
  assign cand_reads     = !is_fill(cand_op_o.op) && !cand_forward_o;

  if (Training) begin : g_upd_window
    always_comb begin
      upd_window_busy = 1'b0;
      for (int pos = UpdFirst; pos <= UpdFirst + BeatsPerRow; pos++) begin
        if (busy[pos]) upd_window_busy = 1'b1;
      end
    end
  end else begin : g_no_upd_window
    assign upd_window_busy = 1'b0;
  end

  // A fill checks one position past its own last write, where only an update
  // write can sit, so the inference schedule leaves that position out
  always_comb begin
    window_free = 1'b1;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      if (cand_reads && busy[ReadFirst+beat]) window_free = 1'b0;
      if (is_fill(cand_op_o.op) && (FillFirst + beat < SchedDepth) && busy[FillFirst+beat]) begin
        window_free = 1'b0;
      end
    end
    if (is_update(cand_op_o.op) && upd_window_busy) window_free = 1'b0;
  end

  assign cand_valid_o = cand_ready && window_free;

  // Shift the schedule and place granted accesses
  sched_t head_cmd;

  assign head_cmd = sched_q[0];

  always_comb begin
    for (int pos = 0; pos < SchedDepth - 1; pos++) begin
      sched_d[pos] = sched_q[pos+1];
    end
    sched_d[SchedDepth-1] = '0;

    if (grant_i && cand_reads) begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        sched_d[ReadFirst+beat-1] = '{
            valid: 1'b1,
            cmd: (cand_port_o == DA_PORT_WBUF) ? DA_CMD_READ_WBUF : DA_CMD_READ_EGRESS,
            beat: BeatW'(beat),
            row: row_of(cand_op_o.set[BankW+:SetIdxW], cand_op_o.way),
            idx: cand_idx_o
        };
      end
    end
    if (grant_i && is_fill(cand_op_o.op)) begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        sched_d[FillFirst+beat-1] = '{
            valid: 1'b1,
            cmd: DA_CMD_WRITE_FILL,
            beat: BeatW'(beat),
            row: row_of(cand_op_o.set[BankW+:SetIdxW], cand_op_o.way),
            idx: cand_idx_o
        };
      end
    end
    if (Training && upd_ins_i) begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        sched_d[UpdFirst-UpdPlaceDelay-1+beat+int'(upd_ins_slip_i)] = '{
            valid: 1'b1,
            cmd: DA_CMD_WRITE_UPD,
            beat: BeatW'(beat),
            row: upd_ins_row_i,
            idx: upd_ins_idx_i
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q <= '0;
    end else begin
      sched_q <= sched_d;
    end
  end

  // Retire a placeholder with its last write beat
  assign upd_wr_o        = head_cmd.valid && (head_cmd.cmd == DA_CMD_WRITE_UPD);
  assign upd_wr_beat_o   = head_cmd.beat;
  assign hold_done_o     = upd_wr_o && (head_cmd.beat == BeatW'(BeatsPerRow - 1));
  assign hold_done_idx_o = head_cmd.idx;

  // Update queue flags
  always_comb begin
    live_d = live_q;
    hold_d = hold_q;
    if (hold_done_o) begin
      live_d[hold_done_idx_o] = 1'b0;
      hold_d[hold_done_idx_o] = 1'b0;
    end
    for (int port = 0; port < EnqPorts; port++) begin
      if (enq_valid[port]) begin
        live_d[enq_idx[port]] = 1'b1;
        hold_d[enq_idx[port]] = 1'b0;
      end
    end
    if (grant_i) begin
      live_d[cand_idx_o] = is_update(cand_op_o.op);
      hold_d[cand_idx_o] = is_update(cand_op_o.op);
    end
  end

  // Follow the final flag of each entry's buffer. A new entry takes its own
  // MSHR's flag, not that of the entry it replaces.
  logic [QueueDepth-1:0] final_d;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      final_d[entry] = final_any[entry_q[entry].mshr_id];
    end
    for (int port = 0; port < EnqPorts; port++) begin
      if (enq_valid[port]) final_d[enq_idx[port]] = final_any[enq_i[port].mshr_id];
    end
  end

  // Pop done entries from the head, one cycle behind their completion
  logic live_found;
  idx_t live_age;

  always_comb begin
    live_found = 1'b0;
    live_age   = '0;
    for (int offset = QueueDepth - 1; offset >= 0; offset--) begin
      if (live_q[head_idx+IdxW'(offset)]) begin
        live_found = 1'b1;
        live_age   = IdxW'(offset);
      end
    end
    head_d = live_found ? head_q + CountW'(live_age) : tail_q;
    tail_d = tail_q + enq_count;
  end

  assign free_o = CountW'(QueueDepth) - (tail_d - head_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      final_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      live_q  <= live_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      final_q <= final_d;
    end
  end

  // Hold update placeholders only where updates exist
  if (Training) begin : g_hold
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
      end else begin
        hold_q <= hold_d;
      end
    end
  end else begin : g_no_hold
    logic unused_hold;

    assign hold_q      = '0;
    assign unused_hold = ^hold_d;
  end

  // Hold entry fields without reset. Lookups and fills need neither the
  // write-back entry nor the format.
  if (Training) begin : g_entry
    always_ff @(posedge clk_i) begin
      for (int port = 0; port < EnqPorts; port++) begin
        if (enq_valid[port]) begin
          entry_q[enq_idx[port]] <= enq_i[port];
        end
      end
    end
  end else begin : g_lookup_entry
    typedef struct packed {
      logic     valid;
      da_op_e   op;
      set_t     set;
      way_t     way;
      tenant_t  tenant;
      key_t     key;
      rid_t     rid;
      mshr_id_t mshr_id;
      logic     epoch;
    } lookup_op_t;

    lookup_op_t [QueueDepth-1:0] lookup_q;
    logic                        unused_fields;

    always_ff @(posedge clk_i) begin
      for (int port = 0; port < EnqPorts; port++) begin
        if (enq_valid[port]) begin
          lookup_q[enq_idx[port]] <= '{
              valid: enq_i[port].valid,
              op: enq_i[port].op,
              set: enq_i[port].set,
              way: enq_i[port].way,
              tenant: enq_i[port].tenant,
              key: enq_i[port].key,
              rid: enq_i[port].rid,
              mshr_id: enq_i[port].mshr_id,
              epoch: enq_i[port].epoch
          };
        end
      end
    end

    for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry_view
      assign entry_q[entry] = '{
              valid: lookup_q[entry].valid,
              op: lookup_q[entry].op,
              set: lookup_q[entry].set,
              way: lookup_q[entry].way,
              tenant: lookup_q[entry].tenant,
              key: lookup_q[entry].key,
              format: FMT_FP32,
              rid: lookup_q[entry].rid,
              mshr_id: lookup_q[entry].mshr_id,
              wb_id: '0,
              epoch: lookup_q[entry].epoch
          };
    end

    always_comb begin
      unused_fields = 1'b0;
      for (int port = 0; port < EnqPorts; port++) begin
        unused_fields ^= ^{enq_i[port].format, enq_i[port].wb_id};
      end
    end
  end

  // Drive the RAM from the head of the schedule
  logic                 ram_req;
  logic                 ram_we;
  logic [BankAddrW-1:0] ram_addr;
  logic [BankDataW-1:0] ram_wdata;
  logic                 head_write;

  assign head_write = (head_cmd.cmd == DA_CMD_WRITE_FILL) || (head_cmd.cmd == DA_CMD_WRITE_UPD);
  assign ram_req    = head_cmd.valid && (!upd_wr_o || upd_wr_en_i);
  assign ram_we     = head_write;
  assign ram_addr   = {head_cmd.row, head_cmd.beat};
  assign ram_wdata  = (head_cmd.cmd == DA_CMD_WRITE_FILL) ? fill_wdata_i : upd_wdata_i;

  bzt_ram_sp #(
      .Depth(BankDepth),
      .Width(BankDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // Mark the read data of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      rd_cmd_o   <= DA_CMD_READ_EGRESS;
      rd_beat_o  <= '0;
    end else begin
      rd_valid_o <= head_cmd.valid && !head_write;
      rd_cmd_o   <= head_cmd.cmd;
      rd_beat_o  <= head_cmd.beat;
    end
  end

  `BZT_ASSERT_INIT(DepthPowerOfTwo, QueueDepth == (1 << IdxW))
  `BZT_ASSERT_INIT(SetsPerBank, NumSets >= 2 * NumBanks && NumSets % NumBanks == 0)
  `BZT_ASSERT(EnqueueFits, enq_count <= CountW'(QueueDepth) - (tail_q - head_q))
  `BZT_ASSERT(OccupancyInRange, (tail_q - head_q) <= CountW'(QueueDepth))
  `BZT_ASSERT(GrantOffered, grant_i |-> cand_valid_o)
  `BZT_ASSERT(BypassOnlyWhenIdle, bypass |-> !head_found)
  `BZT_ASSERT(FillWaitsForFinal, grant_i && is_fill(cand_op_o.op) |-> final_q[cand_idx_o])
  `BZT_ASSERT(ForwardOnlyUpdates, grant_i && cand_forward_o |-> is_update(cand_op_o.op))

  // Check placeholders and update writes where the schedule holds them, and
  // their absence elsewhere
  if (Training) begin : g_update_checks
    `BZT_ASSERT(HoldIsLive, (hold_q & ~live_q) == '0)
    `BZT_ASSERT(HoldDoneWasHeld, hold_done_o |-> hold_q[hold_done_idx_o])
    `BZT_ASSERT(
        UpdatePlacedFree,
        upd_ins_i |-> !busy[UpdFirst-UpdPlaceDelay+int'(upd_ins_slip_i)] && !busy[UpdFirst-UpdPlaceDelay+1+int'(upd_ins_slip_i)] && !busy[UpdFirst-UpdPlaceDelay+2+int'(upd_ins_slip_i)] && !busy[UpdFirst-UpdPlaceDelay+3+int'(upd_ins_slip_i)])
    `BZT_ASSERT(UpdatePlacedForHold, upd_ins_i |-> hold_q[upd_ins_idx_i])
  end else begin : g_no_update_checks
    `BZT_ASSERT(NoUpdateWrite, !upd_ins_i && !upd_wr_o)
  end

  for (genvar port = 0; port < EnqPorts; port++) begin : g_checks
    `BZT_ASSERT(UpdateOnlyInTraining, enq_valid[port] |-> Training || enq_i[port].op != DA_UPDATE)
  end
  `BZT_ASSERT_KNOWN(RamReqKnown, ram_req)

endmodule

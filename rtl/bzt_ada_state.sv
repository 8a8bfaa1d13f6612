// Adagrad state unit

module bzt_ada_state
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned StateRows = MaxStateRows
) (
    input logic clk_i,
    input logic rst_ni,

    // Admitted updates and their G
    input ada_admit_t admit_i,
    input ada_g_t     g_i,

    // New m and side band to the rate unit
    output ada_rate_in_t rate_o,

    // State commands from csr
    input  ada_state_cmd_t  cmd_i,
    output ada_state_done_t done_o,

    // Errors and counters
    output ada_err_evt_t err_o,
    output logic         ctr_corrected_o
);

  `include "bzt_assert.svh"

  localparam int unsigned RamAddrW = (StateRows > 1) ? $clog2(StateRows) : 1;

  // Cycles after admission. The port command for a cycle is registered in
  // the cycle before it, so an update's read is commanded one cycle ahead of
  // AdmitToStateRead and its write in the cycle of its rate output.
  localparam int unsigned AgeReadCmd = AdmitToStateRead - 1;
  localparam int unsigned AgeRead = AdmitToStateRead;
  localparam int unsigned AgeCode = AdmitToStateRead + 1;
  localparam int unsigned AgeData = AdmitToG - 1;
  localparam int unsigned AgePick = AdmitToG;
  localparam int unsigned AgeSum = AdmitToRate - 1;
  localparam int unsigned AgeWriteCmd = AdmitToStateWrite - 1;

  // Updates held from admission to their sum, at most one a frame
  localparam int unsigned Slots = (AgeSum - 1) / FrameCycles + 1;
  localparam int unsigned SlotW = $clog2(Slots);

  typedef logic [RamAddrW-1:0] ram_addr_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    ada_kind_e   kind;
    format_e     format;
    buf_row_t    buf_row;
    state_addr_t addr;
    fp32_t       lr;
    fp32_t       eps;
    tag_t        tag;
    table_t      table_id;
    row_t        row;
  } entry_t;

  typedef struct packed {
    logic        we;
    ram_addr_t   addr;
    state_code_t wdata;
  } port_cmd_t;

  typedef struct packed {
    state_data_t data;
    logic        corrected;
    logic        uncorrectable;
  } decoded_t;

  typedef enum logic [2:0] {
    CMD_IDLE  = 3'd0,
    CMD_DRAIN = 3'd1,
    CMD_WALK  = 3'd2,
    CMD_READ  = 3'd3,
    CMD_WAIT  = 3'd4
  } cmd_state_e;

  // Step a ring index, wrapping at the slot count
  function automatic slot_t next_slot(slot_t slot);
    next_slot = (slot == slot_t'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Admitted updates
  // ---------------------------------------------------------------------------

  // Age pipeline: bit k is set in cycle A + k of an update
  logic [     AgeSum:1] age_valid;
  logic [AgeWriteCmd:1] age_stepped;
  logic [     AgeSum:2] age_valid_q;
  logic [AgeWriteCmd:2] age_stepped_q;
  logic                 admit_stepped;

  assign admit_stepped = admit_i.valid && (admit_i.kind == ADA_KIND_STEP);
  assign age_valid     = {age_valid_q, admit_i.valid};
  assign age_stepped   = {age_stepped_q, admit_stepped};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q   <= '0;
      age_stepped_q <= '0;
    end else begin
      age_valid_q   <= age_valid[AgeSum-1:1];
      age_stepped_q <= age_stepped[AgeWriteCmd-1:1];
    end
  end

  // Slot ring, written at admission, read for the state read and popped at
  // the sum. Entries leave in admission order at fixed ages.
  entry_t      [Slots-1:0] slot_q;
  slot_t                   write_slot_q;
  slot_t                   read_slot_q;
  slot_t                   head_slot_q;
  state_addr_t             read_addr;
  entry_t                  head_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      head_slot_q  <= '0;
    end else begin
      if (admit_i.valid) begin
        write_slot_q <= next_slot(write_slot_q);
      end
      if (age_valid[AgeReadCmd]) begin
        read_slot_q <= next_slot(read_slot_q);
      end
      if (age_valid[AgeSum]) begin
        head_slot_q <= next_slot(head_slot_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_i.valid) begin
      slot_q[write_slot_q] <= '{
          kind: admit_i.kind,
          format: admit_i.format,
          buf_row: admit_i.buf_row,
          addr: admit_i.addr,
          lr: admit_i.lr,
          eps: admit_i.eps,
          tag: admit_i.tag,
          table_id: admit_i.table_id,
          row: admit_i.row
      };
    end
  end

  // Select the entries at the read and the sum
  always_comb begin
    read_addr  = '0;
    head_entry = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (read_slot_q == slot_t'(slot)) begin
        read_addr = slot_q[slot].addr;
      end
      if (head_slot_q == slot_t'(slot)) begin
        head_entry = slot_q[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  cmd_state_e   cmd_state_q;
  ram_addr_t    cmd_addr_q;
  state_count_t cmd_left_q;
  state_data_t  cmd_data_q;
  logic         drained;
  logic         walk_write;
  logic         walk_last;
  logic         indirect_read;
  logic         update_read;
  logic         update_write;

  // A fence's walk starts once no stepped update is left to write its word
  assign drained    = !(|age_stepped);
  assign walk_write = (cmd_state_q == CMD_WALK);
  assign walk_last  = walk_write && (cmd_left_q == state_count_t'(1));

  // Indirect reads take the cycles that no update uses
  assign indirect_read = (cmd_state_q == CMD_READ) && !update_read && !update_write;

  logic indirect_port_q;
  logic indirect_data_q;
  logic indirect_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q     <= CMD_IDLE;
      indirect_port_q <= 1'b0;
      indirect_data_q <= 1'b0;
      indirect_code_q <= 1'b0;
    end else begin
      indirect_port_q <= indirect_read;
      indirect_data_q <= indirect_port_q;
      indirect_code_q <= indirect_data_q;
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_i.valid) begin
            cmd_state_q <= (cmd_i.op == STATE_OP_READ) ? CMD_READ : CMD_DRAIN;
          end
        end
        CMD_DRAIN: begin
          if (drained) begin
            cmd_state_q <= (cmd_left_q == '0) ? CMD_IDLE : CMD_WALK;
          end
        end
        CMD_WALK: begin
          if (walk_last) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        CMD_READ: begin
          if (indirect_read) begin
            cmd_state_q <= CMD_WAIT;
          end
        end
        CMD_WAIT: begin
          if (indirect_code_q) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        default: cmd_state_q <= CMD_IDLE;
      endcase
    end
  end

  // Take the command's word range and value, then walk the range
  always_ff @(posedge clk_i) begin
    if ((cmd_state_q == CMD_IDLE) && cmd_i.valid) begin
      cmd_addr_q <= ram_addr_t'(cmd_i.addr);
      cmd_left_q <= (cmd_i.op == STATE_OP_INIT) ? cmd_i.count : state_count_t'(1);
      cmd_data_q <= cmd_i.data;
    end else if (walk_write) begin
      cmd_addr_q <= cmd_addr_q + 1'b1;
      cmd_left_q <= cmd_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // State port
  // ---------------------------------------------------------------------------

  logic        rate_valid_q;
  fp32_t       rate_m_q;
  fp32_t       rate_lr_q;
  fp32_t       rate_eps_q;
  ada_side_t   rate_side_q;
  logic        rate_poisoned;
  ram_addr_t   write_addr_q;
  state_data_t encode_in;
  state_code_t encoded;

  assign rate_poisoned = (rate_side_q.status == ST_POISON);

  // An update writes its word after its rate output, unless it is poisoned
  assign update_read   = age_stepped[AgeReadCmd];
  assign update_write  = age_stepped[AgeWriteCmd] && !rate_poisoned;

  // Encode the new m, or the value of a fence's walk
  assign encode_in     = walk_write ? cmd_data_q : rate_m_q;

  bzt_secded_enc #(
      .DataBits(StateDataW)
  ) u_enc (
      .data_i(encode_in),
      .code_o(encoded)
  );

  // Register the port command for the next cycle
  logic      port_req_q;
  port_cmd_t port_q;
  logic      port_req;
  port_cmd_t port_d;

  always_comb begin
    port_req = 1'b1;
    port_d   = '{we: 1'b0, addr: cmd_addr_q, wdata: encoded};
    if (update_write) begin
      port_d.we   = 1'b1;
      port_d.addr = write_addr_q;
    end else if (update_read) begin
      port_d.addr = ram_addr_t'(read_addr);
    end else if (walk_write) begin
      port_d.we = 1'b1;
    end else if (!indirect_read) begin
      port_req = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_req_q <= 1'b0;
    end else begin
      port_req_q <= port_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_req) begin
      port_q <= port_d;
    end
  end

  state_code_t ram_rdata;

  bzt_ram_sp #(
      .Depth(StateRows),
      .Width(StateCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (port_req_q),
      .we_i   (port_q.we),
      .addr_i (port_q.addr),
      .wdata_i(port_q.wdata),
      .rdata_o(ram_rdata)
  );

  // Register the word read, for an update or for an indirect read, and
  // decode it in the next cycle. The read data crosses every macro of the
  // store, so it gets a cycle of its own.
  state_code_t code_q;
  decoded_t    decoded;

  always_ff @(posedge clk_i) begin
    if (age_stepped[AgeCode] || indirect_data_q) begin
      code_q <= ram_rdata;
    end
  end

  bzt_secded_dec #(
      .DataBits(StateDataW)
  ) u_dec (
      .code_i         (code_q),
      .data_o         (decoded.data),
      .corrected_o    (decoded.corrected),
      .uncorrectable_o(decoded.uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  // The last stepped update whose read was commanded. An update whose read
  // comes before that update's write takes the new m from the rate
  // register instead, which holds it until the next sum.
  state_addr_t last_addr_q;
  logic        write_pending;
  logic        pick_forward_d;
  logic        pick_forward_q;

  assign write_pending  = |age_stepped[AgeSum:AgeRead];
  assign pick_forward_d = write_pending && (last_addr_q == read_addr);

  always_ff @(posedge clk_i) begin
    if (update_read) begin
      last_addr_q    <= read_addr;
      pick_forward_q <= pick_forward_d;
    end
  end

  // Pick m as the word is decoded, so that the add lane starts from a register.
  // The forwarded m is in the rate register from the same cycle on at the
  // closest spacing. Poison and the count of a corrected word are held to
  // the sum, before which no other update picks.
  fp32_t pick_m_q;
  logic  pick_poisoned_q;
  logic  pick_corrected_q;
  fp32_t sum;

  always_ff @(posedge clk_i) begin
    if (age_stepped[AgeData]) begin
      pick_m_q         <= pick_forward_q ? rate_m_q : decoded.data;
      pick_poisoned_q  <= pick_forward_q ? rate_poisoned : decoded.uncorrectable;
      pick_corrected_q <= !pick_forward_q && decoded.corrected;
    end
  end

  // Add G
  bzt_fp_add #(
      .ManW       (Fp32ManW),
      .NarrowRound(1'b0)
  ) u_add (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ({age_stepped[AgePick+1], age_stepped[AgePick]}),
      .narrow_i(1'b0),
      .a_i     (pick_m_q),
      .b_i     (g_i.value),
      .sum_o   (sum)
  );

  // Register the new m and the side band of every update for rate
  logic    sum_stepped;
  status_e sum_status;

  assign sum_stepped = age_stepped[AgeSum];

  always_comb begin
    sum_status = ST_OKAY;
    if (head_entry.kind == ADA_KIND_RANGE) begin
      sum_status = ST_DECERR;
    end else if (sum_stepped && pick_poisoned_q) begin
      sum_status = ST_POISON;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
    end else begin
      rate_valid_q <= age_valid[AgeSum];
    end
  end

  always_ff @(posedge clk_i) begin
    if (age_valid[AgeSum]) begin
      rate_m_q <= sum_stepped ? sum : Fp32PosZero;
      rate_lr_q <= head_entry.lr;
      rate_eps_q <= head_entry.eps;
      rate_side_q <= '{
          kind: head_entry.kind,
          status: sum_status,
          format: head_entry.format,
          buf_row: head_entry.buf_row
      };
    end
    if (sum_stepped) begin
      write_addr_q <= ram_addr_t'(head_entry.addr);
    end
  end

  assign rate_o = '{
          valid: rate_valid_q,
          m: rate_m_q,
          lr: rate_lr_q,
          eps: rate_eps_q,
          side: rate_side_q
      };

  // ---------------------------------------------------------------------------
  // Errors, counters and command ends
  // ---------------------------------------------------------------------------

  logic   err_valid_q;
  tag_t   err_tag_q;
  table_t err_table_q;
  row_t   err_row_q;
  logic   corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      corrected_q <= 1'b0;
    end else begin
      err_valid_q <= sum_stepped && pick_poisoned_q;
      corrected_q <= sum_stepped && pick_corrected_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_stepped) begin
      err_tag_q   <= head_entry.tag;
      err_table_q <= head_entry.table_id;
      err_row_q   <= head_entry.row;
    end
  end

  assign err_o = '{
          valid: err_valid_q,
          code: ADA_ERR_STATE_POISON,
          tag: err_tag_q,
          table_id: err_table_q,
          row: err_row_q
      };

  assign ctr_corrected_o = corrected_q;

  // A walk ends with its last write, a read three cycles after its port cycle
  logic     done_valid_q;
  decoded_t done_q;
  logic     walk_end;

  assign walk_end = walk_last || ((cmd_state_q == CMD_DRAIN) && drained && (cmd_left_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= walk_end || indirect_code_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (indirect_code_q) begin
      done_q <= decoded;
    end else if (walk_end) begin
      done_q <= '0;
    end
  end

  assign done_o = '{
          valid: done_valid_q,
          rdata: done_q.data,
          corrected: done_q.corrected,
          uncorrectable: done_q.uncorrectable
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Track slot use, the order of stepped updates and the reads not yet
  // followed by their write, to check forwarding against the slot contents
  localparam int unsigned SeqW = 16;

  typedef logic [SeqW-1:0] seq_t;

  logic      [$clog2(Slots+1)-1:0] slot_count_q;
  seq_t                            seq_q;
  seq_t      [          Slots-1:0] slot_seq_q;
  logic      [          Slots-1:0] slot_read_q;
  seq_t                            read_seq_q;
  ram_addr_t                       read_addr_q;
  seq_t                            rate_seq_q;
  logic                            stale_read;
  logic      [                7:0] drain_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q   <= '0;
      seq_q          <= '0;
      slot_read_q    <= '0;
      drain_cycles_q <= '0;
    end else begin
      slot_count_q <= slot_count_q + admit_i.valid - age_valid[AgeSum];
      if (admit_stepped) begin
        seq_q <= seq_q + 1'b1;
      end
      if (age_valid[AgeSum]) begin
        slot_read_q[head_slot_q] <= 1'b0;
      end
      if (update_read) begin
        slot_read_q[read_slot_q] <= 1'b1;
      end
      drain_cycles_q <= (cmd_state_q == CMD_DRAIN) ? drain_cycles_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_i.valid) begin
      slot_seq_q[write_slot_q] <= seq_q;
    end
    if (update_read) begin
      read_seq_q  <= slot_seq_q[read_slot_q];
      read_addr_q <= ram_addr_t'(read_addr);
    end
    if (sum_stepped) begin
      rate_seq_q <= slot_seq_q[head_slot_q];
    end
  end

  // A read is stale when a stepped update of the same word has read it and
  // not yet written it back
  always_comb begin
    stale_read = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_read_q[slot] && (slot_q[slot].kind == ADA_KIND_STEP) &&
          (slot_q[slot].addr == read_addr)) begin
        stale_read = 1'b1;
      end
    end
    if (age_stepped[AgeWriteCmd] && (ram_addr_t'(read_addr) == write_addr_q)) begin
      stale_read = 1'b1;
    end
  end

  `BZT_ASSERT_KNOWN(AdmitValidKnown, admit_i.valid)
  `BZT_ASSERT_KNOWN(GValidKnown, g_i.valid)
  `BZT_ASSERT_KNOWN(CmdValidKnown, cmd_i.valid)
  `BZT_ASSERT(AdmitKnown, admit_i.valid |-> !$isunknown({admit_i.kind, admit_i.format,
                                                         admit_i.buf_row}))
  `BZT_ASSERT(AdmitUpdate, admit_i.valid |-> (admit_i.kind != ADA_KIND_LOOKUP))
  `BZT_ASSERT(AdmitOnePerFrame, admit_i.valid |-> !(|age_valid_q[FrameCycles:2]))
  `BZT_ASSERT(AdmitAddrInRange, admit_stepped |-> (32'(admit_i.addr) < StateRows))
  `BZT_ASSERT(SlotsNotOverrun, admit_i.valid |-> (32'(slot_count_q) < Slots))
  `BZT_ASSERT(GOfOldestStepped, g_i.valid == age_stepped[AgePick])
  `BZT_ASSERT(PortOneAccess, $onehot0({update_write, update_read, walk_write}))
  `BZT_ASSERT(NoPoisonedWrite,
              age_stepped[AgeWriteCmd] && rate_poisoned |-> !(port_req && port_d.we))
  `BZT_ASSERT(
      ForwardFromLatest,
      age_stepped[AgeData] && pick_forward_q |-> (rate_seq_q + 1'b1 == read_seq_q) && (write_addr_q == read_addr_q))
  `BZT_ASSERT(ReadNotStale, update_read |-> (pick_forward_d == stale_read))
  `BZT_ASSERT(CmdWhenIdle, cmd_i.valid |-> (cmd_state_q == CMD_IDLE))
  `BZT_ASSERT(CmdOpKnown, cmd_i.valid |-> (cmd_i.op != STATE_OP_NONE))
  `BZT_ASSERT(
      CmdAddrInRange,
      cmd_i.valid |-> (32'(cmd_i.addr) < StateRows) || ((cmd_i.op == STATE_OP_INIT) && (cmd_i.count == '0)))
  `BZT_ASSERT(
      CmdRangeInStore,
      cmd_i.valid && (cmd_i.op == STATE_OP_INIT) |-> (32'(cmd_i.addr) + 32'(cmd_i.count) <= StateRows))
  `BZT_ASSERT(FenceHolds,
              (cmd_state_q == CMD_DRAIN) || (cmd_state_q == CMD_WALK) |-> !admit_stepped)
  `BZT_ASSERT(WalkAlone, walk_write |-> drained)
  `BZT_ASSERT(DrainBound, 32'(drain_cycles_q) <= FenceDrainCycles)
  `BZT_ASSERT(RateKnown, rate_valid_q |-> !$isunknown({rate_lr_q, rate_eps_q, rate_side_q}))
  `BZT_ASSERT(DoneKnown, done_valid_q |-> !$isunknown({done_q.corrected, done_q.uncorrectable}))
  `BZT_ASSERT(ErrOfStep, err_valid_q |-> (rate_valid_q && (rate_side_q.status == ST_POISON)))
  `BZT_ASSERT(PortKnown, port_req_q |-> !$isunknown({port_q.we, port_q.addr}))

  `BZT_COVER(ForwardTaken, age_stepped[AgeData] && pick_forward_q)
  `BZT_COVER(ForwardPoison, age_stepped[AgeData] && pick_forward_q && rate_poisoned)
  `BZT_COVER(CorrectedUsed, corrected_q)
  `BZT_COVER(ReadWaits, (cmd_state_q == CMD_READ) && !indirect_read)
  `BZT_COVER(DrainWaits, (cmd_state_q == CMD_DRAIN) && !drained)
`endif

  `BZT_ASSERT_INIT(StateRowsPow2, (StateRows & (StateRows - 1)) == 0 && StateRows <= MaxStateRows)
  `BZT_ASSERT_INIT(SlotsCoverStep, Slots * FrameCycles >= AgeSum)

endmodule

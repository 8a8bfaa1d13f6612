// Pooling engine entry intake and bag framing

module bzt_pool_cmd
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter bit Training = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Index port
    input  logic        idx_tvalid_i,
    output logic        idx_tready_o,
    input  pool_entry_t idx_tdata_i,
    input  logic        idx_tlast_i,

    // Gradient port, training only
    input  logic  grad_tvalid_i,
    output logic  grad_tready_o,
    input  data_t grad_tdata_i,
    input  logic  grad_tlast_i,

    // Configuration
    input logic                 enable_i,
    input logic [NumTables-1:0] format_i,

    // Framed entries to issue
    output logic      cmd_valid_o,
    output pool_cmd_t cmd_o,
    input  logic      cmd_ready_i,

    // Gradient buffer to issue and scale
    output logic                              grad_present_o,
    input  pool_grad_rd_t                     grad_rd_i,
    output data_t                             grad_data_o,
    input  logic                              grad_release_i,
    output logic          [GradRowCountW-1:0] grad_rows_o,

    output pool_err_evt_t err_o
);

  `include "bzt_assert.svh"

  localparam int unsigned IntakeIdxW = $clog2(IntakeDepth);
  localparam int unsigned IntakeCountW = $clog2(IntakeDepth + 1);

  // Queued entry, without the reserved bits
  typedef struct packed {
    logic       last;
    bag_id_t    bag_id;
    logic       empty;
    direction_e direction;
    table_t     table_id;
    row_t       row;
    fp32_t      weight;
  } intake_t;

  // ---------------------------------------------------------------------------
  // Index input register
  // ---------------------------------------------------------------------------

  logic    idx_ready_q;
  logic    idx_ready_d;
  logic    in_valid_q;
  intake_t in_entry_q;
  logic    idx_take;

  assign idx_take = idx_tvalid_i && idx_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= idx_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (idx_take) begin
      in_entry_q <= '{
          last: idx_tlast_i,
          bag_id: idx_tdata_i.bag_id,
          empty: idx_tdata_i.empty,
          direction: idx_tdata_i.direction,
          table_id: idx_tdata_i.table_id,
          row: idx_tdata_i.row,
          weight: idx_tdata_i.weight
      };
    end
  end

  // Reserved bits of the entry are ignored
  logic unused_reserved;
  assign unused_reserved = ^{idx_tdata_i.reserved_flags, idx_tdata_i.reserved_table,
                             idx_tdata_i.reserved_row};

  // ---------------------------------------------------------------------------
  // Intake queue
  // ---------------------------------------------------------------------------

  intake_t [ IntakeDepth-1:0] intake_q;
  logic    [  IntakeIdxW-1:0] wr_ptr_q;
  logic    [  IntakeIdxW-1:0] rd_ptr_q;
  logic    [IntakeCountW-1:0] count_q;
  logic    [IntakeCountW-1:0] count_d;
  logic                       head_valid;
  intake_t                    head;
  logic                       pop;

  assign head_valid = count_q != '0;
  assign head = intake_q[rd_ptr_q];
  assign count_d = count_q + IntakeCountW'(in_valid_q) - IntakeCountW'(pop);

  // The ready output is a register, so keep room for one more entry beyond
  // those under way. The entry taken this cycle only selects between the two
  // precomputed answers, to keep the port's input off the compare.
  assign idx_ready_d = enable_i && (idx_take ? (32'(count_d) + 2 <= IntakeDepth) :
                                               (32'(count_d) + 1 <= IntakeDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_ready_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      idx_ready_q <= idx_ready_d;
      count_q <= count_d;
      if (in_valid_q) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) intake_q[wr_ptr_q] <= in_entry_q;
  end

  assign idx_tready_o = idx_ready_q;

  // ---------------------------------------------------------------------------
  // Bag framing and checks
  // ---------------------------------------------------------------------------

  logic          first_q;
  direction_e    bag_direction_q;
  format_e       bag_format_q;
  bag_id_t       bag_id_q;
  format_e       table_format;
  direction_e    bag_direction;
  format_e       bag_format;
  bag_id_t       bag_id;
  logic          refuse_backward;
  logic          refuse_direction;
  logic          refuse_format;
  logic          refused;
  pool_err_e     refuse_code;
  entry_kind_e   kind;
  pool_cmd_t     framed;
  logic          cmd_valid_q;
  pool_cmd_t     cmd_q;
  pool_err_evt_t err_q;
  pool_err_evt_t err_d;

  // Read the table's format as the entry leaves the queue
  assign table_format = format_e'(format_i[head.table_id]);

  // Take the bag's direction, format and id from its first entry
  always_comb begin
    if (first_q) begin
      bag_direction = Training ? head.direction : DIR_FORWARD;
      bag_format = table_format;
      bag_id = head.bag_id;
    end else begin
      bag_direction = bag_direction_q;
      bag_format = bag_format_q;
      bag_id = bag_id_q;
    end
  end

  // Refuse a non-empty entry on the first check that applies
  assign refuse_backward = !Training && (head.direction == DIR_BACKWARD);
  assign refuse_direction = head.direction != bag_direction;
  assign refuse_format = table_format != bag_format;
  assign refused = !head.empty && (refuse_backward || refuse_direction || refuse_format);

  always_comb begin
    if (refuse_backward) refuse_code = POOL_ERR_BACKWARD;
    else if (refuse_direction) refuse_code = POOL_ERR_DIRECTION;
    else refuse_code = POOL_ERR_FORMAT;
  end

  always_comb begin
    if (head.empty || refused) kind = KIND_NONE;
    else if (bag_direction == DIR_BACKWARD) kind = KIND_UPDATE;
    else kind = KIND_LOOKUP;
  end

  assign framed = '{
          kind: kind,
          table_id: head.table_id,
          row: head.row,
          weight: head.weight,
          format: bag_format,
          direction: bag_direction,
          first: first_q,
          last: head.last,
          bag_id: bag_id,
          status: refused ? ST_DECERR : ST_OKAY
      };

  // Frame the head into the output register while it is empty or taken
  assign pop = head_valid && (!cmd_valid_q || cmd_ready_i);

  always_comb begin
    err_d = '0;
    if (pop && refused) begin
      err_d.valid = 1'b1;
      err_d.code = refuse_code;
      err_d.table_id = head.table_id;
      err_d.row = head.row;
      err_d.bag_id = bag_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      bag_direction_q <= DIR_FORWARD;
      bag_format_q <= FMT_FP32;
      bag_id_q <= '0;
      cmd_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_q <= err_d;
      if (pop) begin
        first_q <= head.last;
        bag_direction_q <= bag_direction;
        bag_format_q <= bag_format;
        bag_id_q <= bag_id;
        cmd_valid_q <= 1'b1;
      end else if (cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) cmd_q <= framed;
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Gradient buffer
  // ---------------------------------------------------------------------------

  if (Training) begin : g_grad
    logic update_done;
    logic bag_done;

    // An update leaves for issue, which reads its row, and a backward bag's
    // last entry leaves, after which issue releases the row
    assign update_done = cmd_valid_q && cmd_ready_i && (cmd_q.kind == KIND_UPDATE);
    assign bag_done = cmd_valid_q && cmd_ready_i && cmd_q.last && (cmd_q.direction == DIR_BACKWARD);

    bzt_pool_cmd_grad u_grad (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .grad_tvalid_i (grad_tvalid_i),
        .grad_tready_o (grad_tready_o),
        .grad_tdata_i  (grad_tdata_i),
        .grad_tlast_i  (grad_tlast_i),
        .update_done_i (update_done),
        .bag_done_i    (bag_done),
        .grad_present_o(grad_present_o),
        .grad_rd_i     (grad_rd_i),
        .grad_data_o   (grad_data_o),
        .grad_release_i(grad_release_i),
        .grad_rows_o   (grad_rows_o)
    );
  end else begin : g_no_grad
    assign grad_tready_o = 1'b0;
    assign grad_present_o = 1'b0;
    assign grad_data_o = '0;
    assign grad_rows_o = '0;

    logic unused_grad;
    assign unused_grad = ^{grad_tvalid_i, grad_tdata_i, grad_tlast_i, grad_rd_i, grad_release_i};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(IntakeDepthPowerOfTwo, (IntakeDepth & (IntakeDepth - 1)) == 0)

  // Check the index source: a transfer is held until it is taken
  `BZT_ASSERT(IdxHeldUntilTaken, idx_tvalid_i && !idx_tready_o |=> idx_tvalid_i && $stable
                                 (idx_tdata_i) && $stable(idx_tlast_i))

  // Keep the intake queue within its depth
  `BZT_ASSERT(IntakeNoOverflow, in_valid_q && !pop |-> 32'(count_q) < IntakeDepth)
  `BZT_ASSERT(IntakeNoUnderflow, pop |-> count_q != '0)
  `BZT_ASSERT(IntakeCountInRange, 32'(count_q) <= IntakeDepth)
  `BZT_ASSERT(IntakeRoomKept, idx_tready_o |-> 32'(count_q) + 32'(in_valid_q) + 1 <= IntakeDepth)
  `BZT_ASSERT(PointersMatchCount, wr_ptr_q == rd_ptr_q + IntakeIdxW'(count_q))

  // Hold a framed entry until issue takes it
  `BZT_ASSERT(CmdHeldUntilTaken, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `BZT_ASSERT(
      CmdKindMatchesStatus,
      cmd_valid_o && cmd_o.status != ST_OKAY |-> cmd_o.kind == KIND_NONE && cmd_o.status == ST_DECERR)
  `BZT_ASSERT(
      CmdKindMatchesDirection,
      cmd_valid_o && cmd_o.kind != KIND_NONE |-> (cmd_o.kind == KIND_UPDATE) == (cmd_o.direction == DIR_BACKWARD))
  `BZT_ASSERT(
      CmdNoUpdateInInference,
      cmd_valid_o && !Training |-> cmd_o.kind != KIND_UPDATE && cmd_o.direction == DIR_FORWARD)

  // Log every refusal as it is framed, and nothing else
  `BZT_ASSERT(ErrWithRefusal, err_o.valid |-> cmd_valid_o && cmd_o.status == ST_DECERR)
  `BZT_ASSERT(
      ErrCodeLegal,
      err_o.valid |-> err_o.code inside {POOL_ERR_FORMAT, POOL_ERR_DIRECTION, POOL_ERR_BACKWARD})
  `BZT_ASSERT(RefusalLogged, pop && refused |=> err_o.valid)

  `BZT_ASSERT_KNOWN(KnownIdxReady, idx_tready_o)
  `BZT_ASSERT_KNOWN(KnownCmdValid, cmd_valid_o)
  `BZT_ASSERT_KNOWN(KnownCmdReady, cmd_ready_i)
  `BZT_ASSERT_KNOWN(KnownIdxValid, idx_tvalid_i)
  `BZT_ASSERT_KNOWN(KnownCmd, cmd_valid_o ? cmd_o : '0)
  `BZT_ASSERT_KNOWN(KnownErr, err_o.valid)

endmodule

// Adagrad payload scaling

module bzt_ada_scale
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  ada_rate_out_t rate_i,
    input  frame_phase_t  phase_i,
    output ada_grad_rd_t  grad_rd_o,
    input  data_t         grad_data_i,
    output logic          release_o,
    output ada_pay_t      pay_o,
    input  logic          pay_free_i
);

  `include "bzt_assert.svh"

  localparam int unsigned ScalarPtrW = $clog2(AdaScalarDepth);
  localparam int unsigned ScalarCountW = $clog2(AdaScalarDepth + 1);
  localparam beat_t LastBeat = beat_t'(BeatsPerRow - 1);

  // A row is taken in the phase before its first read. Every entry is
  // released in the cycle after its last read would come, which keeps the
  // releases one a frame whatever the kind.
  localparam frame_phase_t TakePhase = frame_phase_t'(ScaleReadPhase + FrameCycles - 1);
  localparam int unsigned ReleaseDelay = 1 + BeatsPerRow;

  // Operand stage and the multiply
  localparam int unsigned PipeStages = 1 + AdaMulLatency;

  // Lane groups, each with its own copy of the operand registers
  localparam int unsigned LaneGroups = 8;
  localparam int unsigned GroupLanes = AdaLanes / LaneGroups;

  // A raw element rides through a lane as the significand of a number in
  // [1, 2) multiplied by 1.0, which is exact. FP32 lanes 0 to 15 carry the
  // low 23 bits of each word and lanes 16 to 31 its sign and exponent.
  localparam fp32_t Fp32One = 32'h3F80_0000;
  localparam logic [Fp32ExpW:0] CarrierHead = {1'b0, 8'd127};
  localparam int unsigned WordHighW = AdaFp32W - Fp32ManW;
  localparam int unsigned Bf16PadW = Fp32ManW - AdaBf16W;

  typedef logic [ScalarPtrW-1:0] scalar_ptr_t;
  typedef logic [ScalarCountW-1:0] scalar_count_t;
  typedef logic [PayPlaceCountW-1:0] places_t;

  typedef struct packed {
    fp32_t     k;
    ada_side_t side;
  } scalar_t;

  // What the lanes do with a row's elements
  typedef enum logic [1:0] {
    LANE_FP32     = 2'd0,
    LANE_BF16     = 2'd1,
    LANE_RAW_FP32 = 2'd2,
    LANE_RAW_BF16 = 2'd3
  } lane_mode_e;

  // Fields of an entry that travel beside the lanes
  typedef struct packed {
    logic       own;
    status_e    status;
    beat_t      beat;
    lane_mode_e mode;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Scalar queue
  // ---------------------------------------------------------------------------

  scalar_t [AdaScalarDepth-1:0] queue_q;
  scalar_ptr_t wr_ptr_q, rd_ptr_q;
  scalar_count_t count_q;
  logic          queue_empty;

  // The oldest entry, or the one arriving when the queue is empty
  scalar_t       arriving;
  scalar_t       head;
  logic          head_valid;
  logic          head_own;
  logic          head_raw;
  places_t       head_need;

  places_t       places_q;
  logic          take;
  logic          push;
  logic          pop;

  scalar_t       oldest;

  assign queue_empty = (count_q == '0);
  assign arriving = '{k: rate_i.k, side: rate_i.side};

  // Read the oldest entry by comparing the pointer with each index, because
  // the pointer's width reaches past the queue's 40 entries
  always_comb begin
    oldest = '0;
    for (int entry = 0; entry < int'(AdaScalarDepth); entry++) begin
      if (rd_ptr_q == scalar_ptr_t'(entry)) begin
        oldest = queue_q[entry];
      end
    end
  end

  assign head = queue_empty ? arriving : oldest;
  assign head_valid = !queue_empty || rate_i.valid;
  assign head_own = (head.side.status != ST_OKAY);
  assign head_raw = (head.side.kind == ADA_KIND_RAW);
  assign head_need = head_own ? places_t'(1) : places_t'(BeatsPerRow);

  // Take the head in the phase before bank 0's read slot when the payload
  // queue has room for all it gives
  assign take = (phase_i == TakePhase) && head_valid && (places_q >= head_need);
  assign push = rate_i.valid && !(take && queue_empty);
  assign pop = take && !queue_empty;

  function automatic scalar_ptr_t next_ptr(scalar_ptr_t ptr);
    return (ptr == scalar_ptr_t'(AdaScalarDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[wr_ptr_q] <= arriving;
    end
  end

  // Count payload queue places from its size
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      places_q <= places_t'(AdaPayQueueBeats);
    end else begin
      places_q <= places_q - (take ? head_need : '0) + places_t'(pay_free_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Row reads and releases
  // ---------------------------------------------------------------------------

  // Lane operand of the taken row: -k, or 1.0 for a raw row
  fp32_t      row_operand_q;
  lane_mode_e row_mode_q;

  always_ff @(posedge clk_i) begin
    if (take && !head_own) begin
      row_operand_q <= head_raw ? Fp32One : {!head.k[Fp32W-1], head.k[Fp32W-2:0]};
      row_mode_q    <= lane_mode_e'({head_raw, head.side.format == FMT_BF16});
    end
  end

  // Read the four beats in consecutive cycles from the phase after the take
  logic rd_valid_d, rd_valid_q;
  buf_row_t rd_row_d, rd_row_q;
  beat_t rd_beat_d, rd_beat_q;

  always_comb begin
    if (take) begin
      rd_valid_d = !head_own;
      rd_row_d   = head.side.buf_row;
      rd_beat_d  = '0;
    end else begin
      rd_valid_d = rd_valid_q && (rd_beat_q != LastBeat);
      rd_row_d   = rd_row_q;
      rd_beat_d  = rd_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_d) begin
      rd_row_q  <= rd_row_d;
      rd_beat_q <= rd_beat_d;
    end
  end

  assign grad_rd_o = '{valid: rd_valid_q, buf_row: rd_row_q, beat: rd_beat_q};

  // An answered update takes the slot of a beat 0
  logic    own_q;
  status_e own_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= 1'b0;
    end else begin
      own_q <= take && head_own;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && head_own) begin
      own_status_q <= head.side.status;
    end
  end

  // Release every taken entry a fixed delay later
  logic [ReleaseDelay-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[ReleaseDelay-2:0], take};
    end
  end

  assign release_o = release_q[ReleaseDelay-1];

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // Carry the entry beside the lanes, from the read to the output register
  logic   [PipeStages:0] pipe_valid;
  entry_t [PipeStages:0] pipe_entry;
  logic   [PipeStages:1] pipe_valid_q;
  entry_t [PipeStages:1] pipe_entry_q;

  assign pipe_valid[0] = rd_valid_q || own_q;
  assign pipe_entry[0] = '{
          own: own_q,
          status: own_q ? own_status_q : ST_OKAY,
          beat: own_q ? '0 : rd_beat_q,
          mode: row_mode_q
      };

  for (genvar stage = 1; stage <= PipeStages; stage++) begin : g_pipe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_valid_q[stage] <= 1'b0;
      end else begin
        pipe_valid_q[stage] <= pipe_valid[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pipe_valid[stage-1]) begin
        pipe_entry_q[stage] <= pipe_entry[stage-1];
      end
    end

    assign pipe_valid[stage] = pipe_valid_q[stage];
    assign pipe_entry[stage] = pipe_entry_q[stage];
  end

  // Multiply every element by its group's operand. Each group keeps its own
  // copy of the row's operand and mode, because synthesis otherwise merges
  // them, and the first multiply stage of every lane, into registers that
  // drive all lanes.
  fp32_t [AdaLanes-1:0] product;
  bf16_t [AdaLanes-1:0] narrow;
  logic  [AdaLanes-1:0] lane_valid;
  logic                 row_start;

  assign row_start = rd_valid_q && (rd_beat_q == '0);

  for (genvar group = 0; group < LaneGroups; group++) begin : g_group
    (* keep *)logic       valid_q;
    (* keep *)fp32_t      operand_q;
    (* keep *)lane_mode_e mode_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= rd_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (row_start) begin
        operand_q <= row_operand_q;
        mode_q    <= row_mode_q;
      end
    end

    for (genvar member = 0; member < GroupLanes; member++) begin : g_lane
      localparam int unsigned Lane = group * GroupLanes + member;

      logic  [AdaBf16W-1:0] half;
      fp32_t                element;
      logic                 in_valid;

      assign half = grad_data_i[Lane*AdaBf16W+:AdaBf16W];

      // Widen BF16 elements exactly, or wrap raw bits in a carrier
      if (Lane < AdaFp32PerBeat) begin : g_word
        logic [AdaFp32W-1:0] word;

        assign word = grad_data_i[Lane*AdaFp32W+:AdaFp32W];

        always_comb begin
          unique case (mode_q)
            LANE_FP32:     element = word;
            LANE_BF16:     element = {half, {AdaBf16W{1'b0}}};
            LANE_RAW_FP32: element = {CarrierHead, word[Fp32ManW-1:0]};
            default:       element = {CarrierHead, half, {Bf16PadW{1'b0}}};
          endcase
        end

        assign in_valid = valid_q;
      end else begin : g_upper
        logic [WordHighW-1:0] word_high;

        assign word_high = grad_data_i[(Lane-AdaFp32PerBeat)*AdaFp32W+Fp32ManW+:WordHighW];

        always_comb begin
          unique case (mode_q)
            LANE_RAW_FP32: element = {CarrierHead, {(Fp32ManW - WordHighW) {1'b0}}, word_high};
            LANE_RAW_BF16: element = {CarrierHead, half, {Bf16PadW{1'b0}}};
            default:       element = {half, {AdaBf16W{1'b0}}};
          endcase
        end

        assign in_valid = valid_q && (mode_q != LANE_FP32);
      end

      bzt_fp_mul u_mul (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .valid_i  (in_valid),
          .a_i      (operand_q),
          .b_i      (element),
          .valid_o  (lane_valid[Lane]),
          .product_o(product[Lane])
      );

      bzt_fp_narrow u_narrow (
          .value_i(product[Lane]),
          .value_o(narrow[Lane])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Payload beat
  // ---------------------------------------------------------------------------

  // Pick the beat in the row's format, or unwrap the raw bits
  entry_t last_entry;
  logic   last_data;
  data_t  beat_data;

  assign last_entry = pipe_entry[PipeStages];
  assign last_data  = pipe_valid[PipeStages] && !last_entry.own;

  always_comb begin
    beat_data = '0;
    unique case (last_entry.mode)
      LANE_FP32: begin
        for (int lane = 0; lane < AdaFp32PerBeat; lane++) begin
          beat_data[lane*AdaFp32W+:AdaFp32W] = product[lane];
        end
      end
      LANE_BF16: begin
        for (int lane = 0; lane < AdaBf16PerBeat; lane++) begin
          beat_data[lane*AdaBf16W+:AdaBf16W] = narrow[lane];
        end
      end
      LANE_RAW_FP32: begin
        for (int lane = 0; lane < AdaFp32PerBeat; lane++) begin
          beat_data[lane*AdaFp32W+:AdaFp32W] = {
            product[lane+AdaFp32PerBeat][WordHighW-1:0], product[lane][Fp32ManW-1:0]
          };
        end
      end
      default: begin
        for (int lane = 0; lane < AdaBf16PerBeat; lane++) begin
          beat_data[lane*AdaBf16W+:AdaBf16W] = product[lane][Fp32ManW-1-:AdaBf16W];
        end
      end
    endcase
  end

  logic    out_valid_q;
  logic    out_own_q;
  status_e out_status_q;
  beat_t   out_beat_q;
  data_t   out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pipe_valid[PipeStages];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid[PipeStages]) begin
      out_own_q    <= last_entry.own;
      out_status_q <= last_entry.status;
      out_beat_q   <= last_entry.beat;
    end
    if (last_data) begin
      out_data_q <= beat_data;
    end
  end

  assign pay_o = '{
          valid: out_valid_q,
          own: out_own_q,
          status: out_status_q,
          beat: out_beat_q,
          data: out_data_q
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [AdaLanes-1:0] lanes_expected;
  logic                row_steps;

  assign row_steps = pipe_valid[PipeStages] && !last_entry.own;
  always_comb begin
    lanes_expected = '0;
    lanes_expected[AdaFp32PerBeat-1:0] = {AdaFp32PerBeat{row_steps}};
    lanes_expected[AdaLanes-1:AdaFp32PerBeat] = {
      (AdaLanes - AdaFp32PerBeat) {row_steps && (last_entry.mode != LANE_FP32)}
    };
  end

  // Entries from rate: updates only, with the status their kind allows
  `BZT_ASSERT_KNOWN(RateValidKnown, rate_i.valid)
  `BZT_ASSERT(RateKnown, rate_i.valid |-> !$isunknown(rate_i))
  `BZT_ASSERT(RateInTakePhase, rate_i.valid |-> phase_i == TakePhase)
  `BZT_ASSERT(RateIsUpdate, rate_i.valid |-> rate_i.side.kind != ADA_KIND_LOOKUP)
  `BZT_ASSERT(RawIsOkay,
              rate_i.valid && (rate_i.side.kind == ADA_KIND_RAW) |-> rate_i.side.status == ST_OKAY)
  `BZT_ASSERT(
      RangeIsDecerr,
      rate_i.valid && (rate_i.side.kind == ADA_KIND_RANGE) |-> rate_i.side.status == ST_DECERR)
  `BZT_ASSERT(
      StepStatus,
      rate_i.valid && (rate_i.side.kind == ADA_KIND_STEP) |-> rate_i.side.status inside {ST_OKAY, ST_POISON})
  `BZT_ASSERT_KNOWN(PhaseKnown, phase_i)
  `BZT_ASSERT(PhaseAdvances, $past(rst_ni) |-> phase_i == $past(phase_i) + 1'b1)

  // Scalar queue: one place for each admitted update, so it never overflows
  `BZT_ASSERT(QueueNoOverflow, push && !pop |-> count_q < scalar_count_t'(AdaScalarDepth))
  `BZT_ASSERT(QueueNoUnderflow, pop |-> !queue_empty)
  `BZT_ASSERT(QueueCount, count_q <= scalar_count_t'(AdaScalarDepth))
  `BZT_ASSERT(CountMatchesPointers,
              32'(count_q) == ((32'(wr_ptr_q) + AdaScalarDepth - 32'(rd_ptr_q)) % AdaScalarDepth) ||
              (32'(count_q) == AdaScalarDepth) && (wr_ptr_q == rd_ptr_q))
  `BZT_ASSERT(
      PointersInQueue,
      (rd_ptr_q < scalar_ptr_t'(AdaScalarDepth)) && (wr_ptr_q < scalar_ptr_t'(AdaScalarDepth)))

  // Payload queue places: every freed place was held
  `BZT_ASSERT_KNOWN(PayFreeKnown, pay_free_i)
  `BZT_ASSERT(PlacesBound, places_q <= places_t'(AdaPayQueueBeats))
  `BZT_ASSERT(FreeWasHeld, pay_free_i |-> places_q < places_t'(AdaPayQueueBeats))

  // Reads: four beats in a row, each in its bank's slot, one row at a time
  `BZT_ASSERT(TakeBetweenRows, take |-> !rd_valid_q || (rd_beat_q == LastBeat))
  `BZT_ASSERT(
      ReadInSlot,
      grad_rd_o.valid |-> phase_i == frame_phase_t'(ScaleReadPhase) + frame_phase_t'(grad_rd_o.beat))
  `BZT_ASSERT(
      ReadsInRow,
      grad_rd_o.valid && (grad_rd_o.beat != LastBeat) |=> grad_rd_o.valid && (grad_rd_o.beat == $past
      (grad_rd_o.beat) + 1'b1) && (grad_rd_o.buf_row == $past(grad_rd_o.buf_row)))
  `BZT_ASSERT(ReadStartsAtZero, grad_rd_o.valid && !$past(grad_rd_o.valid) |-> grad_rd_o.beat == '0)
  `BZT_ASSERT(GradDataKnown, $past(grad_rd_o.valid) |-> !$isunknown(grad_data_i))
  `BZT_ASSERT(OwnNotRead, own_q |-> !rd_valid_q)
  `BZT_ASSERT(ReleaseInSlot, release_o |-> phase_i == frame_phase_t'(ScaleReadPhase))
  `BZT_ASSERT(ReleaseAfterRead, release_o |-> $past(own_q, BeatsPerRow) || $past
                                (grad_rd_o.valid && (grad_rd_o.beat == LastBeat)))

  // Lanes run in step with the entries, the upper half for BF16 and raw rows
  `BZT_ASSERT(LanesInStep, lane_valid == lanes_expected)
  `BZT_ASSERT_ONEHOT0(EntryKind, {rd_valid_q, own_q})

  // Payload entries at the fixed latency, in order
  `BZT_ASSERT_KNOWN(PayValidKnown, pay_o.valid)
  `BZT_ASSERT(PayKnown, pay_o.valid |-> !$isunknown({pay_o.own, pay_o.status, pay_o.beat})
                        && (pay_o.own || !$isunknown(pay_o.data)))
  `BZT_ASSERT(
      BeatLatency,
      grad_rd_o.valid |-> ##AdaScaleLatency pay_o.valid && !pay_o.own && (pay_o.beat == $past
      (grad_rd_o.beat, AdaScaleLatency)))
  `BZT_ASSERT(OwnLatency,
              own_q |-> ##AdaScaleLatency pay_o.valid && pay_o.own && (pay_o.status != ST_OKAY))
  `BZT_ASSERT(NoStrayPay, !(grad_rd_o.valid || own_q) |-> ##AdaScaleLatency !pay_o.valid)
  `BZT_ASSERT_INIT(LatencySplit, AdaScaleLatency == PipeStages + 1)
  `BZT_ASSERT_INIT(GroupsFill,
                   (GroupLanes * LaneGroups == AdaLanes) && (AdaLanes == 2 * AdaFp32PerBeat))
`endif

endmodule

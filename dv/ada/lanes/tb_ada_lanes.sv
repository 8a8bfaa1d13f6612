// Adagrad norm and scale test

module tb_ada_lanes;

  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_scale(
    input int unsigned value,
    input int shift
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_neg(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);

  localparam string StepFile = "dv/tests/cases/ada/ada_steps.txt";
  localparam int unsigned RandomRows = 2500;
  localparam int unsigned RandomUpdates = 2500;
  localparam int unsigned FullRateRows = 200;
  localparam int unsigned MinCorner = 20;
  localparam int unsigned MaxErrorsShown = 30;
  localparam longint WatchdogCycles = 1_000_000;
  localparam int unsigned NormLatency = AdmitToG - AdmitToNormBeat;
  localparam int unsigned Fp32Shift = 6;
  localparam int unsigned Bf16Shift = 7;

  typedef logic [BeatsPerRow*DataW-1:0] row_t;

  // Special operands: zeros, the ends of the subnormal and normal ranges,
  // one, infinities and NaNs, each of both signs
  localparam int unsigned NumSpecials = 20;
  localparam fp32_t Specials[NumSpecials] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'hFF80_0001,
      32'h7FA0_0000,
      32'hFFFF_FFFF
  };

  // Element mixes of a drawn row
  typedef enum int {
    MIX_MID,
    MIX_TINY,
    MIX_HUGE,
    MIX_SPECIAL,
    MIX_ZERO,
    MIX_BITS,
    NUM_MIXES
  } mix_e;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;

  // Norm ports
  ada_norm_beat_t norm_beat;
  data_t          norm_data;
  ada_g_t         g_out;

  // Scale ports
  ada_rate_out_t  rate_in;
  frame_phase_t   phase;
  ada_grad_rd_t   grad_rd;
  data_t          grad_data;
  logic           release_out;
  ada_pay_t       pay;
  logic           pay_free;

  bzt_ada_norm u_norm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .norm_beat_i(norm_beat),
      .norm_data_i(norm_data),
      .g_o        (g_out)
  );

  bzt_ada_scale u_scale (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rate_i     (rate_in),
      .phase_i    (phase),
      .grad_rd_o  (grad_rd),
      .grad_data_i(grad_data),
      .release_o  (release_out),
      .pay_o      (pay),
      .pay_free_i (pay_free)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  int     errors = 0;

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_ada_lanes: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("tb_ada_lanes: cycle %0d: %s", cycle, text);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------

  function automatic int row_elements(input format_e format);
    return (format == FMT_BF16) ? BeatsPerRow * AdaBf16PerBeat : BeatsPerRow * AdaFp32PerBeat;
  endfunction

  // Element e of a row as FP32, BF16 widened exactly
  function automatic fp32_t row_element(input row_t row, input format_e format, input int index);
    if (format == FMT_BF16) return {row[index*AdaBf16W+:AdaBf16W], 16'h0000};
    return row[index*AdaFp32W+:AdaFp32W];
  endfunction

  // Pairwise sum of squares over element index, level by level, then the
  // scale to G
  function automatic fp32_t pairwise_g(input row_t row, input format_e format);
    fp32_t level[$];
    fp32_t next[$];
    fp32_t element;
    for (int index = 0; index < row_elements(format); index++) begin
      element = row_element(row, format, index);
      level.push_back(bzt_ref_fp32_mul(element, element));
    end
    while (level.size() > 1) begin
      next.delete();
      for (int index = 0; index < level.size() / 2; index++) begin
        next.push_back(bzt_ref_fp32_add(level[2*index], level[2*index+1]));
      end
      level = next;
    end
    return bzt_ref_fp32_scale(level[0], (format == FMT_BF16) ? Bf16Shift : Fp32Shift);
  endfunction

  // Payload -(k x g), rounded again to BF16 for a BF16 row
  function automatic row_t scaled_row(input row_t grad, input format_e format, input fp32_t k);
    row_t  result;
    fp32_t product;
    result = '0;
    for (int index = 0; index < row_elements(format); index++) begin
      product = bzt_ref_fp32_neg(bzt_ref_fp32_mul(k, row_element(grad, format, index)));
      if (format == FMT_BF16) begin
        result[index*AdaBf16W+:AdaBf16W] = bf16_t'(bzt_ref_bf16_round(product));
      end else begin
        result[index*AdaFp32W+:AdaFp32W] = product;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------

  function automatic fp32_t make_fp32(input bit sign, input int unsigned exponent,
                                      input logic [22:0] fraction);
    return {sign, 8'(exponent), fraction};
  endfunction

  function automatic fp32_t draw_fp32(input mix_e mix);
    int unsigned pick;
    pick = $urandom_range(99);
    case (mix)
      MIX_MID: begin
        return make_fp32(1'($urandom), $urandom_range(100, 150), 23'($urandom));
      end
      // Squares and sums below the normal range, and G below it too
      MIX_TINY: begin
        if (pick < 20) return make_fp32(1'($urandom), 0, 23'($urandom));
        return make_fp32(1'($urandom), $urandom_range(40, 66), 23'($urandom));
      end
      MIX_HUGE: begin
        if (pick < 30) return make_fp32(1'($urandom), $urandom_range(180, 254), 23'($urandom));
        return make_fp32(1'($urandom), $urandom_range(150, 190), 23'($urandom));
      end
      MIX_SPECIAL: begin
        if (pick < 3) return Specials[$urandom_range(NumSpecials-1)];
        return make_fp32(1'($urandom), $urandom_range(90, 160), 23'($urandom));
      end
      MIX_ZERO: begin
        if (pick < 90) return make_fp32(1'($urandom), 0, 0);
        return make_fp32(1'($urandom), 0, 23'($urandom));
      end
      default: return $urandom();
    endcase
  endfunction

  // A BF16 element keeps the upper half, with a NaN kept a NaN
  function automatic bf16_t draw_bf16(input mix_e mix);
    fp32_t value;
    value = draw_fp32(mix);
    if (value[30:23] == 8'hFF && value[22:16] == '0 && value[15:0] != '0) value[16] = 1'b1;
    return value[31:16];
  endfunction

  function automatic row_t draw_row(input format_e format, input mix_e mix);
    row_t row;
    row = '0;
    for (int index = 0; index < row_elements(format); index++) begin
      if (format == FMT_BF16) row[index*AdaBf16W+:AdaBf16W] = draw_bf16(mix);
      else row[index*AdaFp32W+:AdaFp32W] = draw_fp32(mix);
    end
    return row;
  endfunction

  // k: mostly a learning-rate size, sometimes special or at the range ends
  function automatic fp32_t draw_k();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 15) return Specials[$urandom_range(NumSpecials-1)];
    if (pick < 25) return make_fp32(1'($urandom), $urandom_range(1, 40), 23'($urandom));
    if (pick < 35) return make_fp32(1'($urandom), $urandom_range(200, 254), 23'($urandom));
    // Low half 0x8000 against power-of-two elements gives BF16 ties
    if (pick < 45) return make_fp32(1'b0, $urandom_range(110, 130), {7'($urandom), 16'h8000});
    return make_fp32(1'b0, $urandom_range(100, 130), 23'($urandom));
  endfunction

  // ---------------------------------------------------------------------------
  // Frame phase, as intake counts it
  // ---------------------------------------------------------------------------

  function automatic frame_phase_t next_phase();
    return rst_n ? phase + 1'b1 : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Norm
  // ---------------------------------------------------------------------------

  typedef struct {
    format_e format;
    row_t    data;
    fp32_t   g;
    string   source;
  } norm_row_t;

  typedef struct {
    longint  due;
    fp32_t   g;
    format_e format;
    string   source;
  } norm_expect_t;

  norm_row_t    norm_pending          [$];
  norm_expect_t norm_expect           [$];
  norm_row_t    norm_current;
  int           norm_beat_next = -1;
  int           norm_gap_max = 3;
  int           norm_gap = 0;
  int           norm_rows_checked = 0;

  // Corners of G
  int           g_nan = 0;
  int           g_inf = 0;
  int           g_zero = 0;
  int           g_subnormal = 0;
  int           g_normal = 0;

  function automatic void queue_norm_row(input format_e format, input row_t data,
                                         input string source);
    norm_row_t item;
    item.format = format;
    item.data   = data;
    item.g      = pairwise_g(data, format);
    item.source = source;
    norm_pending.push_back(item);
  endfunction

  function automatic void count_g(input fp32_t g);
    if (g[30:23] == 8'hFF && g[22:0] != '0) g_nan++;
    else if (g[30:0] == 31'h7F80_0000) g_inf++;
    else if (g[30:0] == '0) g_zero++;
    else if (g[30:23] == 8'h00) g_subnormal++;
    else g_normal++;
  endfunction

  // Check G, then drive the beat of this cycle
  function automatic void norm_cycle();
    if (!rst_n) begin
      if (g_out.valid !== 1'b0) report_error("g_o valid in reset");
    end else if (norm_expect.size() != 0 && norm_expect[0].due == cycle) begin
      norm_expect_t want;
      want = norm_expect.pop_front();
      if (g_out.valid !== 1'b1) begin
        report_error($sformatf("G of a %s row missing", want.source));
      end else if (g_out.value !== want.g) begin
        report_error($sformatf(
                     "G of a %s %s row: expected %h, seen %h",
                     want.source,
                     want.format.name(),
                     want.g,
                     g_out.value
                     ));
      end
      count_g(want.g);
      norm_rows_checked++;
    end else if (g_out.valid !== 1'b0) begin
      report_error($sformatf("g_o valid with no row due, value %h", g_out.value));
    end

    norm_beat = '0;
    norm_beat.beat = beat_t'($urandom());
    norm_beat.format = format_e'($urandom_range(1));
    norm_data = random_data();
    if (!rst_n) return;

    if (norm_beat_next < 0) begin
      if (norm_gap > 0) begin
        norm_gap--;
      end else if (norm_pending.size() != 0) begin
        norm_expect_t want;
        norm_current = norm_pending.pop_front();
        norm_beat_next = 0;
        want.due = cycle + longint'(NormLatency);
        want.g = norm_current.g;
        want.format = norm_current.format;
        want.source = norm_current.source;
        norm_expect.push_back(want);
      end
    end
    if (norm_beat_next >= 0) begin
      norm_beat.valid = 1'b1;
      norm_beat.beat = beat_t'(norm_beat_next);
      norm_beat.format = norm_current.format;
      norm_data = norm_current.data[norm_beat_next*DataW+:DataW];
      if (norm_beat_next == BeatsPerRow - 1) begin
        norm_beat_next = -1;
        norm_gap = $urandom_range(norm_gap_max);
      end else begin
        norm_beat_next++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scale: intake's buffer and places, rate's entries, issue's payload queue
  // ---------------------------------------------------------------------------

  typedef struct {
    ada_kind_e kind;
    status_e   status;
    format_e   format;
    fp32_t     k;
    row_t      grad;
    row_t      payload;
    string     source;
  } update_t;

  typedef struct {
    int       id;
    buf_row_t buf_row;
    bit       own;
  } held_t;

  typedef struct {
    int      id;
    bit      own;
    status_e status;
    beat_t   beat;
    format_e format;
    bit      raw;
    data_t   data;
    data_t   grad;
    fp32_t   k;
  } pay_expect_t;

  update_t     scale_pending        [            $];
  held_t       held                 [            $];
  held_t       read_order           [            $];
  pay_expect_t pay_expect           [            $];
  longint      issue_queue          [            $];
  row_t        buffer               [AdaBufferRows];
  int          reads_done           [int];
  longint      last_read            [int];
  longint      own_release          [int];
  int          ring_ptr = 0;
  int          next_id = 0;
  int          read_beat = 0;
  bit          grad_due = 1'b0;
  data_t       grad_next;
  bit          free_due = 1'b0;
  int          present_percent = 60;
  int          pop_percent = 70;
  int          updates_checked = 0;
  int          beats_checked = 0;
  int          own_checked = 0;
  int          releases = 0;
  int          places_max_seen = 0;
  int          queue_max_seen = 0;

  // Corners of the payload
  int          pay_nan = 0;
  int          pay_inf = 0;
  int          pay_subnormal = 0;
  int          pay_neg_zero = 0;
  int          pay_pos_zero = 0;
  int          bf16_ties = 0;
  int          bf16_overflow = 0;
  int          raw_nan = 0;
  int          own_poison = 0;
  int          own_decerr = 0;

  // Full-rate window: cycles with a payload beat out of all cycles
  bit          rate_window = 1'b0;
  longint      window_cycles = 0;
  longint      window_beats = 0;

  function automatic void queue_update(input ada_kind_e kind, input status_e status,
                                       input format_e format, input fp32_t k, input row_t grad,
                                       input string source);
    update_t item;
    item.kind   = kind;
    item.status = status;
    item.format = format;
    item.k      = k;
    item.grad   = grad;
    item.source = source;
    if (kind == ADA_KIND_RAW) item.payload = grad;
    else item.payload = scaled_row(grad, format, k);
    scale_pending.push_back(item);
  endfunction

  function automatic void count_payload(input pay_expect_t want);
    if (want.raw) begin
      for (int index = 0; index < DataW / AdaBf16W; index++) begin
        if (want.format == FMT_BF16 && want.data[index*16+:16] != Bf16QuietNan &&
            want.data[index*16+7+:8] == 8'hFF && want.data[index*16+:7] != '0)
          raw_nan++;
      end
      return;
    end
    if (want.format == FMT_FP32) begin
      for (int lane = 0; lane < AdaFp32PerBeat; lane++) begin
        fp32_t value;
        value = want.data[lane*32+:32];
        if (value == Fp32QuietNan) pay_nan++;
        else if (value[30:0] == 31'h7F80_0000) pay_inf++;
        else if (value == Fp32NegZero) pay_neg_zero++;
        else if (value == Fp32PosZero) pay_pos_zero++;
        else if (value[30:23] == 8'h00) pay_subnormal++;
      end
    end else begin
      for (int lane = 0; lane < AdaBf16PerBeat; lane++) begin
        bf16_t value;
        fp32_t product;
        value   = want.data[lane*16+:16];
        product = bzt_ref_fp32_neg(bzt_ref_fp32_mul(want.k, {want.grad[lane*16+:16], 16'h0000}));
        if (value == Bf16QuietNan) pay_nan++;
        else if (value[14:0] == 15'h7F80) pay_inf++;
        else if (value == Bf16NegZero) pay_neg_zero++;
        else if (value == Bf16PosZero) pay_pos_zero++;
        else if (value[14:7] == 8'h00) pay_subnormal++;
        if (product[30:23] != 8'hFF && product[15:0] == 16'h8000) bf16_ties++;
        if (product[30:23] != 8'hFF && value[14:0] == 15'h7F80) bf16_overflow++;
      end
    end
  endfunction

  // Present the next update in a cycle of rate's phase, as intake admits
  // it, if a place is free
  function automatic void present_update();
    update_t     item;
    held_t       entry;
    pay_expect_t want;
    item = scale_pending.pop_front();

    rate_in.valid = 1'b1;
    rate_in.k = item.k;
    rate_in.side.kind = item.kind;
    rate_in.side.status = item.status;
    rate_in.side.format = item.format;
    rate_in.side.buf_row = buf_row_t'(ring_ptr);

    buffer[ring_ptr] = item.grad;
    entry.id = next_id;
    entry.buf_row = buf_row_t'(ring_ptr);
    entry.own = (item.status != ST_OKAY);
    held.push_back(entry);
    if (!entry.own) begin
      read_order.push_back(entry);
      reads_done[entry.id] = 0;
    end
    if (held.size() > places_max_seen) places_max_seen = held.size();
    ring_ptr = (ring_ptr + 1) % AdaBufferRows;

    want.id = next_id;
    want.own = entry.own;
    want.status = item.status;
    want.format = item.format;
    want.raw = (item.kind == ADA_KIND_RAW);
    want.k = item.k;
    if (entry.own) begin
      want.beat = '0;
      want.data = '0;
      want.grad = '0;
      pay_expect.push_back(want);
    end else begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        want.beat = beat_t'(beat);
        want.data = item.payload[beat*DataW+:DataW];
        want.grad = item.grad[beat*DataW+:DataW];
        pay_expect.push_back(want);
      end
    end
    next_id++;
  endfunction

  function automatic void check_payload();
    pay_expect_t want;
    if (pay_expect.size() == 0) begin
      report_error($sformatf("payload entry with none due: own %b beat %0d", pay.own, pay.beat));
      return;
    end
    want = pay_expect.pop_front();
    if (pay.own !== want.own || pay.beat !== want.beat ||
        (want.own && pay.status !== want.status)) begin
      report_error($sformatf(
                   "update %0d: entry own %b status %s beat %0d, expected own %b status %s beat %0d",
                   want.id,
                   pay.own,
                   pay.status.name(),
                   pay.beat,
                   want.own,
                   want.status.name(),
                   want.beat
                   ));
    end else if (!want.own) begin
      if (pay.data !== want.data) begin
        for (int word = 0; word < DataW / 32; word++) begin
          if (pay.data[word*32+:32] !== want.data[word*32+:32]) begin
            report_error($sformatf(
                         "update %0d %s%s beat %0d word %0d: k %h, g %h, expected %h, seen %h",
                         want.id,
                         want.raw ? "raw " : "",
                         want.format.name(),
                         want.beat,
                         word,
                         want.k,
                         want.grad[word*32+:32],
                         want.data[word*32+:32],
                         pay.data[word*32+:32]
                         ));
            break;
          end
        end
      end
      beats_checked++;
      if (want.beat == beat_t'(BeatsPerRow - 1)) updates_checked++;
      count_payload(want);
    end else begin
      if (!own_release.exists(want.id)) begin
        report_error($sformatf("update %0d answered before its row was released", want.id));
      end else if (own_release[want.id] != cycle - longint'(AdaScaleLatency - BeatsPerRow)) begin
        report_error($sformatf(
                     "update %0d: row released %0d cycles before its own entry",
                     want.id,
                     cycle - own_release[want.id]
                     ));
      end
      own_release.delete(want.id);
      own_checked++;
      updates_checked++;
      if (want.status == ST_POISON) own_poison++;
      if (want.status == ST_DECERR) own_decerr++;
    end
    if (issue_queue.size() >= AdaPayQueueBeats) begin
      report_error("payload queue overflow: scale gave more entries than its places");
    end
    issue_queue.push_back(cycle);
    if (issue_queue.size() > queue_max_seen) queue_max_seen = issue_queue.size();
  endfunction

  function automatic void check_read();
    held_t front;
    if (read_order.size() == 0) begin
      report_error($sformatf(
                   "read of row %0d beat %0d with no row due", grad_rd.buf_row, grad_rd.beat));
      return;
    end
    front = read_order[0];
    if (grad_rd.buf_row !== front.buf_row || grad_rd.beat !== beat_t'(read_beat)) begin
      report_error($sformatf(
                   "read of row %0d beat %0d, expected row %0d beat %0d",
                   grad_rd.buf_row,
                   grad_rd.beat,
                   front.buf_row,
                   read_beat
                   ));
    end
    if (phase !== frame_phase_t'(ScaleReadPhase + read_beat)) begin
      report_error($sformatf("beat %0d read in phase %0d", read_beat, phase));
    end
    grad_next = buffer[front.buf_row][read_beat*DataW+:DataW];
    grad_due  = 1'b1;
    read_beat++;
    reads_done[front.id] = read_beat;
    if (read_beat == BeatsPerRow) begin
      last_read[front.id] = cycle;
      void'(read_order.pop_front());
      read_beat = 0;
    end
  endfunction

  // A release frees the oldest row in the cycle after its last read, or for
  // an answered update where that read would have been
  function automatic void check_release();
    held_t oldest;
    if (held.size() == 0) begin
      report_error("release with no row held");
      return;
    end
    oldest = held.pop_front();
    if (!oldest.own) begin
      if (!reads_done.exists(oldest.id) || reads_done[oldest.id] != BeatsPerRow) begin
        report_error(
            $sformatf(
            "row %0d of update %0d released before its last read", oldest.buf_row, oldest.id));
      end else if (last_read[oldest.id] != cycle - 1) begin
        report_error($sformatf(
                     "row %0d of update %0d released %0d cycles after its last read",
                     oldest.buf_row,
                     oldest.id,
                     cycle - last_read[oldest.id]
                     ));
      end
      reads_done.delete(oldest.id);
      last_read.delete(oldest.id);
    end else begin
      own_release[oldest.id] = cycle;
    end
    // Spoil the freed row, so that a late read shows
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      buffer[oldest.buf_row][beat*DataW+:DataW] = random_data();
    end
    releases++;
  endfunction

  // Check this cycle's outputs, then drive its inputs
  function automatic void scale_cycle();
    // Give the gradient beat read in the cycle before
    grad_data = random_data();
    if (grad_due) begin
      grad_data = grad_next;
      grad_due  = 1'b0;
    end

    if (!rst_n) begin
      if (grad_rd.valid !== 1'b0 || release_out !== 1'b0 || pay.valid !== 1'b0) begin
        report_error("scale output valid in reset");
      end
    end else begin
      if ($isunknown({grad_rd.valid, release_out, pay.valid})) begin
        report_error("scale valid outputs unknown");
      end
      if (pay.valid === 1'b1) check_payload();
      if (grad_rd.valid === 1'b1) check_read();
      if (release_out === 1'b1) check_release();
      if (rate_window) begin
        window_cycles++;
        if (pay.valid === 1'b1) window_beats++;
      end
    end

    // Issue sends one payload entry a cycle and frees its place a cycle later
    pay_free = free_due;
    free_due = 1'b0;
    if (rst_n && issue_queue.size() != 0 && issue_queue[0] < cycle && $urandom_range(
            99
        ) < pop_percent) begin
      void'(issue_queue.pop_front());
      free_due = 1'b1;
    end

    rate_in = '0;
    rate_in.k = $urandom();
    rate_in.side = ada_side_t'(AdaSideW'($urandom()));
    if (rst_n && phase == frame_phase_t'(ScaleReadPhase - 1) && scale_pending.size() != 0 &&
        held.size() < AdaAdmittedRows && $urandom_range(
            99
        ) < present_percent) begin
      present_update();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  // Drive each cycle's inputs at the falling edge before its rising edge
  task automatic run_cycle();
    norm_cycle();
    scale_cycle();
    @(negedge clk);
    cycle++;
    phase = next_phase();
  endtask

  task automatic run_until_idle(input int limit);
    int spent;
    spent = 0;
    while ((norm_pending.size() != 0 || norm_expect.size() != 0 || norm_beat_next >= 0 ||
            scale_pending.size() != 0 || held.size() != 0 || pay_expect.size() != 0 ||
            issue_queue.size() != 0) && spent < limit) begin
      run_cycle();
      spent++;
    end
    if (spent >= limit) report_error("traffic did not drain");
    repeat (NormLatency + 2) run_cycle();
  endtask

  // Reset both units with traffic in flight. Nothing sent before the reset
  // may come out after it.
  task automatic reset_in_traffic();
    rst_n = 1'b0;
    #1;
    norm_expect.delete();
    norm_beat_next = -1;
    norm_gap = 0;
    held.delete();
    read_order.delete();
    pay_expect.delete();
    issue_queue.delete();
    reads_done.delete();
    last_read.delete();
    own_release.delete();
    ring_ptr = 0;
    read_beat = 0;
    grad_due = 1'b0;
    free_due = 1'b0;
    phase = '0;
    repeat (3) run_cycle();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Rows built from every special value, in every lane of both formats
  task automatic queue_special_rows();
    row_t row;
    for (int special = 0; special < NumSpecials; special++) begin
      for (int format = 0; format < 2; format++) begin
        // One special among mid-range elements, at a drawn element
        row = draw_row(format_e'(format), MIX_MID);
        if (format_e'(format) == FMT_BF16) begin
          row[$urandom_range(127)*16+:16] = Specials[special][31:16];
        end else begin
          row[$urandom_range(63)*32+:32] = Specials[special];
        end
        queue_norm_row(format_e'(format), row, "special");
        queue_update(ADA_KIND_STEP, ST_OKAY, format_e'(format), Specials[special], draw_row(
                     format_e'(format), MIX_SPECIAL), "special k");

        // Every element the special value
        row = '0;
        for (int index = 0; index < row_elements(format_e'(format)); index++) begin
          if (format_e'(format) == FMT_BF16) row[index*16+:16] = Specials[special][31:16];
          else row[index*32+:32] = Specials[special];
        end
        queue_norm_row(format_e'(format), row, "special");
        queue_update(ADA_KIND_STEP, ST_OKAY, format_e'(format), draw_k(), row, "special g");
        queue_update(ADA_KIND_RAW, ST_OKAY, format_e'(format), draw_k(), row, "special raw");
      end
    end
  endtask

  function automatic format_e draw_format();
    return format_e'($urandom_range(1));
  endfunction

  function automatic mix_e draw_mix();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 35) return MIX_MID;
    if (pick < 55) return MIX_TINY;
    if (pick < 65) return MIX_HUGE;
    if (pick < 80) return MIX_SPECIAL;
    if (pick < 85) return MIX_ZERO;
    return MIX_BITS;
  endfunction

  // BF16 elements next to the largest finite value and k just above 1.0,
  // so that the FP32 product is finite and its BF16 rounding overflows
  task automatic queue_overflow_updates();
    row_t  row;
    fp32_t k;
    for (int update = 0; update < 30; update++) begin
      for (int index = 0; index < row_elements(FMT_BF16); index++) begin
        row[index*16+:16] = {1'($urandom), 8'hFE, 7'h7F};
      end
      k = make_fp32(1'($urandom), 127, 23'h6000 | 23'($urandom_range(13'h1FFF)));
      queue_update(ADA_KIND_STEP, ST_OKAY, FMT_BF16, k, row, "BF16 overflow");
    end
  endtask

  // Updates of every kind: stepped, raw, poisoned and out of range
  function automatic void queue_random_update(input string source);
    int unsigned pick;
    format_e     format;
    format = draw_format();
    pick   = $urandom_range(99);
    if (pick < 60) begin
      queue_update(ADA_KIND_STEP, ST_OKAY, format, draw_k(), draw_row(format, draw_mix()), source);
    end else if (pick < 80) begin
      row_t row;
      for (int word = 0; word < BeatsPerRow * DataW / 32; word++) row[word*32+:32] = $urandom();
      queue_update(ADA_KIND_RAW, ST_OKAY, format, draw_k(), row, source);
    end else if (pick < 90) begin
      queue_update(ADA_KIND_STEP, ST_POISON, format, draw_k(), draw_row(format, draw_mix()),
                   source);
    end else begin
      queue_update(ADA_KIND_RANGE, ST_DECERR, format, draw_k(), draw_row(format, draw_mix()),
                   source);
    end
  endfunction

  // Next line of a case file that is not a comment, or an empty string at its end
  function automatic string case_line(input int handle);
    string line;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) return "";
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if (line.len() > 1) return line;
    end
    return "";
  endfunction

  // Stepped updates of the NumPy case file: G to norm, k and the row to scale
  task automatic queue_case_steps();
    int    handle;
    int    steps;
    string line;
    handle = $fopen(StepFile, "r");
    if (handle == 0) begin
      report_error({StepFile, " missing"});
      return;
    end
    steps = 0;
    forever begin
      int format;
      fp32_t m, lr, eps;
      fp32_t scalars[6];
      row_t grad, payload;
      string word;
      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(
              line, "step %d %h %h %h", format, m, lr, eps
          ) != 4 || $sscanf(
              case_line(handle), "grad %h", grad
          ) != 1) begin
        report_error($sformatf("unparsed step line: %s", line));
        break;
      end
      // Skip squares and levels up to the scalars
      forever begin
        line = case_line(handle);
        if (line == "" || $sscanf(line, "%s", word) != 1 || word == "scalars") break;
      end
      if ($sscanf(
              line,
              "scalars %h %h %h %h %h %h",
              scalars[0],
              scalars[1],
              scalars[2],
              scalars[3],
              scalars[4],
              scalars[5]
          ) != 6) begin
        report_error($sformatf("step %0d: scalars missing", steps));
        break;
      end
      void'(case_line(handle));
      if ($sscanf(case_line(handle), "payload %h", payload) != 1) begin
        report_error($sformatf("step %0d: payload missing", steps));
        break;
      end
      if (pairwise_g(grad, format_e'(format)) !== scalars[1]) begin
        report_error($sformatf(
                     "step %0d: testbench G %h, case G %h",
                     steps,
                     pairwise_g(
                         grad, format_e'(format)
                     ),
                     scalars[1]
                     ));
      end
      if (scaled_row(grad, format_e'(format), scalars[5]) !== payload) begin
        report_error($sformatf("step %0d: testbench payload differs from the case's", steps));
      end
      queue_norm_row(format_e'(format), grad, "case");
      queue_update(ADA_KIND_STEP, ST_OKAY, format_e'(format), scalars[5], grad, "case");
      steps++;
    end
    $fclose(handle);
    $display("tb_ada_lanes: %0d stepped updates read from %s", steps, StepFile);
    if (steps == 0) report_error("no case read");
  endtask

  function automatic void require(input string name, input int count, input int minimum);
    if (count < minimum)
      report_error($sformatf("%s seen %0d times, need %0d", name, count, minimum));
  endfunction

  initial begin
    norm_beat = '0;
    norm_data = '0;
    rate_in   = '0;
    grad_data = '0;
    pay_free  = 1'b0;
    phase     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // NumPy cases, then every special value
    $display("tb_ada_lanes: case file and special values");
    queue_case_steps();
    queue_special_rows();
    queue_overflow_updates();
    run_until_idle(200_000);

    // Full rate: rows back to back into norm, an update a frame into scale
    // with the payload queue drained at once
    $display("tb_ada_lanes: full rate");
    norm_gap_max = 0;
    present_percent = 100;
    pop_percent = 100;
    for (int row = 0; row < FullRateRows; row++) begin
      format_e format;
      format = draw_format();
      queue_norm_row(format, draw_row(format, MIX_MID), "full-rate");
      queue_update(($urandom_range(3) == 0) ? ADA_KIND_RAW : ADA_KIND_STEP, ST_OKAY, format,
                   draw_k(), draw_row(format, MIX_MID), "full-rate");
    end
    repeat (AdaScaleLatency + 8) run_cycle();
    rate_window = 1'b1;
    repeat (FullRateRows * FrameCycles - 16) run_cycle();
    rate_window = 1'b0;
    run_until_idle(200_000);
    if (window_beats != window_cycles) begin
      report_error($sformatf(
                   "full rate: payload beats in %0d of %0d cycles", window_beats, window_cycles));
    end
    $display("tb_ada_lanes: full rate gave payload beats in %0d of %0d cycles", window_beats,
             window_cycles);

    // Random traffic with payload backpressure, stalls that fill every place
    $display("tb_ada_lanes: random traffic");
    norm_gap_max = 6;
    for (int round = 0; round < 5; round++) begin
      present_percent = (round == 2) ? 100 : $urandom_range(40, 100);
      pop_percent = (round == 2) ? 5 : $urandom_range(20, 100);
      for (int row = 0; row < RandomRows / 5; row++) begin
        format_e format;
        format = draw_format();
        queue_norm_row(format, draw_row(format, draw_mix()), "random");
      end
      for (int update = 0; update < RandomUpdates / 5; update++) begin
        queue_random_update("random");
      end
      run_until_idle(400_000);
      $display("tb_ada_lanes: round %0d, %0d rows and %0d updates checked", round,
               norm_rows_checked, updates_checked);
    end

    // Reset in mid-traffic, then a beat in the first cycle after it
    $display("tb_ada_lanes: reset in traffic");
    present_percent = 100;
    pop_percent = 50;
    norm_gap_max = 2;
    for (int row = 0; row < 40; row++) begin
      format_e format;
      format = draw_format();
      queue_norm_row(format, draw_row(format, MIX_MID), "before reset");
      queue_random_update("before reset");
    end
    repeat (150) run_cycle();
    scale_pending.delete();
    norm_pending.delete();
    queue_norm_row(FMT_BF16, draw_row(FMT_BF16, MIX_MID), "after reset");
    for (int update = 0; update < 30; update++) queue_random_update("after reset");
    reset_in_traffic();
    run_until_idle(100_000);

    require("NaN G", g_nan, 5);
    require("infinite G", g_inf, 5);
    require("zero G", g_zero, 5);
    require("subnormal G", g_subnormal, 5);
    require("NaN payload element", pay_nan, MinCorner);
    require("infinite payload element", pay_inf, MinCorner);
    require("subnormal payload element", pay_subnormal, MinCorner);
    require("-0.0 payload element", pay_neg_zero, MinCorner);
    require("+0.0 payload element", pay_pos_zero, MinCorner);
    require("BF16 tie", bf16_ties, MinCorner);
    require("BF16 overflow", bf16_overflow, MinCorner);
    require("raw BF16 NaN kept", raw_nan, MinCorner);
    require("own POISON entry", own_poison, MinCorner);
    require("own DECERR entry", own_decerr, MinCorner);
    require("every place held", places_max_seen, AdaAdmittedRows);
    require("payload queue full", queue_max_seen, AdaPayQueueBeats);

    $display("tb_ada_lanes: norm %0d rows; G NaN %0d, infinite %0d, zero %0d, subnormal %0d",
             norm_rows_checked, g_nan, g_inf, g_zero, g_subnormal);
    $display("tb_ada_lanes: scale %0d updates, %0d beats, %0d own entries, %0d releases",
             updates_checked, beats_checked, own_checked, releases);
    $display(
        "tb_ada_lanes: payload NaN %0d, infinite %0d, subnormal %0d, BF16 ties %0d, BF16 overflow %0d",
        pay_nan, pay_inf, pay_subnormal, bf16_ties, bf16_overflow);
    if (errors != 0) begin
      $error("tb_ada_lanes: FAIL with %0d errors", errors);
      $finish(1);
    end
    $display("tb_ada_lanes: PASS");
    $finish;
  end

endmodule

// Pooling engine review test bench, shared by the review test modules

  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);

`ifndef POOL_SLOTS
  `define POOL_SLOTS 128
`endif
`ifndef POOL_TENANTS
  `define POOL_TENANTS 8
`endif

  localparam int unsigned NumSlots = `POOL_SLOTS;
  localparam int unsigned NumTenants = `POOL_TENANTS;
  localparam int unsigned ReqCredits = DefaultReqCredits;
`ifdef POOL_INFER
  localparam bit Training = 1'b0;
  localparam int unsigned PayCredits = 0;
`else
  localparam bit Training = 1'b1;
  localparam int unsigned PayCredits = DefaultPayCredits;
`endif
  localparam int unsigned MaxErrorsShown = 30;

  // Rows, gradients and weights with special values, set before any traffic
  bit special_values = 1'b0;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       idx_tvalid;
  logic                       idx_tready;
  logic      [    EntryW-1:0] idx_tdata;
  logic                       idx_tlast;
  logic                       grad_tvalid;
  logic                       grad_tready;
  data_t                      grad_tdata;
  logic                       grad_tlast;
  logic                       out_tvalid;
  logic                       out_tready;
  data_t                      out_tdata;
  logic                       out_tlast;
  logic      [  OutUserW-1:0] out_tuser;
  logic                       req_valid;
  logic                       req_ready;
  tenant_t                    req_tenant;
  table_t                     req_table;
  row_t                       req_row;
  tag_t                       req_tag;
  logic                       req_opcode;
  logic      [NumTenants-1:0] req_credit;
  logic                       pay_tvalid;
  logic                       pay_tready;
  data_t                      pay_tdata;
  tenant_t                    pay_tid;
  logic                       pay_tlast;
  logic      [NumTenants-1:0] pay_credit;
  logic                       rsp_tvalid;
  logic                       rsp_tready;
  data_t                      rsp_tdata;
  tenant_t                    rsp_tid;
  logic                       rsp_tlast;
  rsp_user_t                  rsp_tuser;
  logic      [NumTenants-1:0] rsp_credit;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic      [  ApbAddrW-1:0] paddr;
  logic      [          31:0] pwdata;
  logic      [           3:0] pstrb;
  logic      [           2:0] pprot;
  logic                       pready;
  logic      [          31:0] prdata;
  logic                       pslverr;
  logic                       irq;

`ifdef POOL_INFER
  bzt_pool_infer_top #(
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .idx_tvalid_i(idx_tvalid),
      .idx_tready_o(idx_tready),
      .idx_tdata_i (idx_tdata),
      .idx_tlast_i (idx_tlast),
      .out_tvalid_o(out_tvalid),
      .out_tready_i(out_tready),
      .out_tdata_o (out_tdata),
      .out_tlast_o (out_tlast),
      .out_tuser_o (out_tuser),
      .req_valid_o (req_valid),
      .req_ready_i (req_ready),
      .req_tenant_o(req_tenant),
      .req_table_o (req_table),
      .req_row_o   (req_row),
      .req_tag_o   (req_tag),
      .req_credit_i(req_credit),
      .rsp_tvalid_i(rsp_tvalid),
      .rsp_tready_o(rsp_tready),
      .rsp_tdata_i (rsp_tdata),
      .rsp_tid_i   (rsp_tid),
      .rsp_tlast_i (rsp_tlast),
      .rsp_tuser_i (rsp_tuser),
      .rsp_credit_o(rsp_credit),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );
  assign grad_tready = 1'b0;
  assign pay_tvalid  = 1'b0;
  assign pay_tdata   = '0;
  assign pay_tid     = '0;
  assign pay_tlast   = 1'b0;
  assign req_opcode  = 1'b0;
`else
  bzt_pool_train_top #(
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .idx_tvalid_i (idx_tvalid),
      .idx_tready_o (idx_tready),
      .idx_tdata_i  (idx_tdata),
      .idx_tlast_i  (idx_tlast),
      .grad_tvalid_i(grad_tvalid),
      .grad_tready_o(grad_tready),
      .grad_tdata_i (grad_tdata),
      .grad_tlast_i (grad_tlast),
      .out_tvalid_o (out_tvalid),
      .out_tready_i (out_tready),
      .out_tdata_o  (out_tdata),
      .out_tlast_o  (out_tlast),
      .out_tuser_o  (out_tuser),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready),
      .req_tenant_o (req_tenant),
      .req_table_o  (req_table),
      .req_row_o    (req_row),
      .req_tag_o    (req_tag),
      .req_opcode_o (req_opcode),
      .req_credit_i (req_credit),
      .pay_tvalid_o (pay_tvalid),
      .pay_tready_i (pay_tready),
      .pay_tdata_o  (pay_tdata),
      .pay_tid_o    (pay_tid),
      .pay_tlast_o  (pay_tlast),
      .pay_credit_i (pay_credit),
      .rsp_tvalid_i (rsp_tvalid),
      .rsp_tready_o (rsp_tready),
      .rsp_tdata_i  (rsp_tdata),
      .rsp_tid_i    (rsp_tid),
      .rsp_tlast_i  (rsp_tlast),
      .rsp_tuser_i  (rsp_tuser),
      .rsp_credit_o (rsp_credit),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );
`endif

  always #5 clk = ~clk;

  // -------------------------------------------------------------------------
  // State of the sources, the row server and the checkers
  // -------------------------------------------------------------------------

  typedef struct {
    logic [EntryW-1:0] data;
    logic              last;
  } idx_beat_t;

  typedef struct {
    data_t data;
    logic  last;
  } stream_beat_t;

  typedef struct {
    data_t               data;
    logic                last;
    logic [OutUserW-1:0] user;
    int                  bag;
  } out_expect_t;

  typedef struct {
    tenant_t tenant;
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    logic    opcode;
  } req_expect_t;

  typedef struct {
    tag_t    tag;
    logic    opcode;
    tenant_t tenant;
    table_t  table_id;
    row_t    row;
    longint  ready;
  } pending_rsp_t;

  // Entry of a bag as the test writes it
  typedef struct {
    table_t     table_id;
    row_t       row;
    fp32_t      weight;
    direction_e direction;
    bit         empty;
  } entry_t;

  // Refused entry as the error log should keep it
  typedef struct {
    pool_err_e code;
    table_t    table_id;
    row_t      row;
    bag_id_t   bag_id;
  } refused_t;

  // Sources and checkers
  refused_t            refused_log              [         $];
  idx_beat_t           idx_q                    [         $];
  stream_beat_t        grad_q                   [         $];
  out_expect_t         out_expect               [         $];
  req_expect_t         req_expect               [         $];
  data_t               pay_expect               [         $];

  // Row server
  pending_rsp_t        rsp_pending              [         $];
  pending_rsp_t        pay_waiting              [         $];
  stream_beat_t        rsp_beats                [         $];
  int                  req_occupancy            [MaxTenants];
  int                  pay_occupancy            [MaxTenants];
  int                  rsp_credits              [MaxTenants];
  longint              req_credit_due           [MaxTenants] [$];
  longint              pay_credit_due           [MaxTenants] [$];
  int                  pay_beat_index = 0;
  rsp_user_t           rsp_user_now;
  tenant_t             rsp_tid_now;

  // Model of the engine's configuration
  tenant_t             tenant = '0;
  logic         [63:0] formats = '0;
  int                  entry_count = 0;
  bag_id_t             next_bag = '0;

  // Knobs
  int                  idx_gap_percent = 10;
  int                  grad_gap_percent = 10;
  int                  grad_hold_until = 0;
  int                  idx_hold_until = 0;
  int                  out_ready_percent = 80;
  int                  req_ready_percent = 80;
  int                  pay_ready_percent = 80;
  int                  min_latency = 20;
  int                  max_latency = 60;
  int                  foreign_percent = 0;
  int                  stray_credit_percent = 0;
  bit                  sources_on = 1'b1;

  // Counters
  longint              cycle = 0;
  int                  errors = 0;
  int                  bags_sent = 0;
  int                  bags_done = 0;
  int                  requests_seen = 0;
  int                  payloads_seen = 0;
  int                  responses_sent = 0;
  int                  foreign_sent = 0;
  int                  stray_credits = 0;
  int                  refused_entries = 0;
  int                  forward_bags = 0;
  int                  backward_bags = 0;
  int                  error_bags = 0;
  int                  grad_rows_sent = 0;
  int                  idx_first_cycle = 0;
  int                  grad_first_cycle = 0;

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Values
  // -------------------------------------------------------------------------

  function automatic logic [31:0] mix(logic [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h7FEB352D;
    value = value ^ (value >> 15);
    value = value * 32'h846CA68B;
    value = value ^ (value >> 16);
    return value;
  endfunction

  // Half-word of moderate BF16 value, so that both formats read sensible numbers
  function automatic logic [15:0] moderate_half(logic [31:0] bits);
    return {bits[15], 8'(120 + bits[3:0]), bits[10:4]};
  endfunction

  // Row contents held by the row server, a fixed function of the key
  // Half-words that read as zeros, subnormals, largest finite values,
  // infinities and NaN in BF16, and as FP32 with the next half-word below
  logic [15:0] special_halves[] = '{
      16'h0000,
      16'h8000,
      16'h0001,
      16'h807F,
      16'h7F7F,
      16'hFF7F,
      16'h7F80,
      16'hFF80,
      16'h7FC0,
      16'hFFC1,
      16'h7F81,
      16'h0080
  };

  // Some words of a beat replaced by specials when special values are on
  function automatic logic [31:0] special_word(logic [31:0] bits, logic [31:0] word);
    if (!special_values || bits[31:29] != 3'b000) return word;
    return {
      special_halves[bits[27:24]%special_halves.size()],
      special_halves[bits[23:20]%special_halves.size()]
    };
  endfunction

  function automatic data_t row_beat(table_t table_id, row_t row, int beat);
    data_t        data;
    logic  [31:0] bits;
    for (int word = 0; word < DataW / 32; word++) begin
      bits = mix({table_id, row[17:0], 2'(beat), 6'(word)} ^ 32'h9E37_79B9);
      data[word*32+:32] = special_word(mix(bits ^ 32'h5555_AAAA),
                                       {moderate_half(bits >> 16), moderate_half(mix(bits))});
    end
    return data;
  endfunction

  function automatic data_t random_moderate_beat();
    data_t data;
    for (int word = 0; word < DataW / 32; word++) begin
      data[word*32+:32] =
          special_word($urandom(), {moderate_half($urandom()), moderate_half($urandom())});
    end
    return data;
  endfunction

  function automatic fp32_t random_weight();
    if (special_values && $urandom_range(9) == 0) begin
      return {special_halves[$urandom_range(special_halves.size()-1)], 16'($urandom())};
    end
    case ($urandom_range(
        9
    ))
      0: return 32'h3F800000;
      1: return 32'hBF000000;
      default: return {1'($urandom), 8'($urandom_range(120, 130)), 23'($urandom())};
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Reference
  // -------------------------------------------------------------------------

  function automatic format_e table_format(table_t table_id);
    return format_e'(formats[table_id]);
  endfunction

  function automatic data_t scaled_payload(format_e format, fp32_t weight, data_t grad);
    data_t payload;
    payload = '0;
    if (format == FMT_FP32) begin
      for (int lane = 0; lane < Fp32PerBeat; lane++) begin
        payload[lane*32+:32] = bzt_ref_fp32_mul(weight, grad[lane*32+:32]);
      end
    end else begin
      for (int lane = 0; lane < Bf16PerBeat; lane++) begin
        payload[lane*16+:16] =
            16'(bzt_ref_bf16_round(bzt_ref_fp32_mul(weight, {grad[lane*16+:16], 16'h0})));
      end
    end
    return payload;
  endfunction

  // Queue one bag: index beats, expected requests, payloads and output.
  // grad is the bag's gradient row for a backward bag.
  task automatic send_bag(entry_t entries[$], data_t grad[BeatsPerRow],
                          status_e rsp_status = ST_OKAY);
    direction_e            direction;
    format_e               format;
    bag_id_t               bag_id;
    status_e               status;
    pool_entry_t           entry;
    idx_beat_t             beat;
    req_expect_t           request;
    bit                    refused;
    pool_err_e             code;
    bit                    sends;
    logic           [31:0] acc       [BeatsPerRow][Bf16PerBeat];
    out_expect_t           result;
    pool_out_user_t        user;

    direction = Training ? entries[0].direction : DIR_FORWARD;
    format    = table_format(entries[0].table_id);
    bag_id    = next_bag;
    next_bag  = next_bag + 1'b1;
    status    = ST_OKAY;
    foreach (acc[beat_index, lane]) acc[beat_index][lane] = Fp32PosZero;

    foreach (entries[index]) begin
      entry = '0;
      entry.bag_id = (index == 0) ? bag_id : bag_id_t'($urandom());
      entry.reserved_flags = 6'($urandom());
      entry.reserved_table = 2'($urandom());
      entry.reserved_row = 4'($urandom());
      entry.empty = entries[index].empty;
      entry.direction = entries[index].direction;
      entry.table_id = entries[index].table_id;
      entry.row = entries[index].row;
      entry.weight = entries[index].weight;
      beat.data = entry;
      beat.last = (index == entries.size() - 1);
      idx_q.push_back(beat);

      // Refusal in the order of the specification
      refused = 1'b1;
      code    = POOL_ERR_NONE;
      if (entries[index].empty) refused = 1'b0;
      else if (!Training && entries[index].direction == DIR_BACKWARD) code = POOL_ERR_BACKWARD;
      else if (entries[index].direction != direction) code = POOL_ERR_DIRECTION;
      else if (table_format(entries[index].table_id) != format) code = POOL_ERR_FORMAT;
      else refused = 1'b0;
      sends = !entries[index].empty && !refused;
      if (refused) begin
        status = ST_DECERR;
        refused_entries++;
        refused_log.push_back('{code, entries[index].table_id, entries[index].row, bag_id});
      end

      if (sends) begin
        request.tenant   = tenant;
        request.table_id = entries[index].table_id;
        request.row      = entries[index].row;
        request.tag      = tag_t'(entry_count % NumSlots);
        request.opcode   = (direction == DIR_BACKWARD);
        req_expect.push_back(request);
        if (rsp_status > status) status = rsp_status;
        if (direction == DIR_FORWARD) begin
          for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
            data_t row_data;
            fp32_t element;
            row_data = row_beat(entries[index].table_id, entries[index].row, beat_index);
            for (
                int lane = 0; lane < ((format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat); lane++
            ) begin
              element = (format == FMT_BF16) ? {row_data[lane*16+:16], 16'h0} : row_data[lane*32+:32];
              acc[beat_index][lane] = bzt_ref_fp32_add(
                  acc[beat_index][lane], bzt_ref_fp32_mul(entries[index].weight, element));
            end
          end
        end else begin
          for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
            pay_expect.push_back(scaled_payload(format, entries[index].weight, grad[beat_index]));
          end
        end
      end
      entry_count++;
    end

    // Output of the bag
    user.bag_id    = bag_id;
    user.direction = direction;
    user.status    = status;
    result.user    = user;
    result.bag     = bags_sent;
    if (direction == DIR_FORWARD) begin
      for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
        result.data = '0;
        for (int lane = 0; lane < ((format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat); lane++) begin
          if (format == FMT_BF16)
            result.data[lane*16+:16] = 16'(bzt_ref_bf16_round(acc[beat_index][lane]));
          else result.data[lane*32+:32] = acc[beat_index][lane];
        end
        result.last = (beat_index == BeatsPerRow - 1);
        out_expect.push_back(result);
      end
      forward_bags++;
    end else begin
      result.data = '0;
      result.last = 1'b1;
      out_expect.push_back(result);
      backward_bags++;
    end
    if (status != ST_OKAY) error_bags++;
    bags_sent++;
  endtask

  // Queue a gradient row on the gradient port
  task automatic send_grad(data_t grad[BeatsPerRow]);
    stream_beat_t beat;
    for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
      beat.data = grad[beat_index];
      beat.last = (beat_index == BeatsPerRow - 1);
      grad_q.push_back(beat);
    end
    grad_rows_sent++;
  endtask

  function automatic entry_t make_entry(table_t table_id, direction_e direction, bit empty = 1'b0);
    entry_t entry;
    entry.table_id  = table_id;
    entry.row       = row_t'($urandom());
    entry.weight    = random_weight();
    entry.direction = direction;
    entry.empty     = empty;
    return entry;
  endfunction

  // A table of the given format, from the formats the test has written
  function automatic table_t table_of(format_e format);
    table_t table_id;
    for (int attempt = 0; attempt < 256; attempt++) begin
      table_id = table_t'($urandom());
      if (table_format(table_id) == format) return table_id;
    end
    report_error("no table of the format asked for");
    return '0;
  endfunction

  // A bag of the given length, direction and format, and its gradient row
  task automatic send_plain_bag(int length, direction_e direction, format_e format);
    entry_t entries[$];
    data_t  grad   [BeatsPerRow];
    for (int index = 0; index < length; index++)
      entries.push_back(make_entry(table_of(format), direction));
    foreach (grad[beat_index]) grad[beat_index] = random_moderate_beat();
    send_bag(entries, grad);
    if (direction == DIR_BACKWARD) send_grad(grad);
  endtask

  // -------------------------------------------------------------------------
  // Drivers, at the falling edge
  // -------------------------------------------------------------------------

  bit idx_holding = 1'b0;
  bit grad_holding = 1'b0;
  bit rsp_holding = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      // Inputs are ignored in reset; keep valids random to show it
      idx_tvalid  <= 1'($urandom);
      grad_tvalid <= 1'($urandom);
      rsp_tvalid  <= 1'($urandom);
      req_credit  <= '0;
      pay_credit  <= '0;
      idx_holding  = 1'b0;
      grad_holding = 1'b0;
      rsp_holding  = 1'b0;
    end else begin
      // Index source
      if (!idx_holding && idx_q.size() > 0 && sources_on && cycle >= idx_hold_until &&
          $urandom_range(
              99
          ) >= idx_gap_percent) begin
        idx_holding = 1'b1;
      end
      idx_tvalid <= idx_holding;
      idx_tdata  <= idx_holding ? idx_q[0].data : EntryW'({$urandom(), $urandom(), $urandom()});
      idx_tlast  <= idx_holding ? idx_q[0].last : 1'($urandom);

      // Gradient source, independent of the index port
      if (!grad_holding && grad_q.size() > 0 && sources_on && cycle >= grad_hold_until &&
          $urandom_range(
              99
          ) >= grad_gap_percent) begin
        grad_holding = 1'b1;
      end
      grad_tvalid <= grad_holding;
      grad_tdata  <= grad_holding ? grad_q[0].data : random_moderate_beat();
      grad_tlast  <= grad_holding ? grad_q[0].last : 1'b0;

      // Output consumer and row server readies
      out_tready  <= ($urandom_range(99) < out_ready_percent);
      req_ready   <= ($urandom_range(99) < req_ready_percent);
      pay_tready  <= ($urandom_range(99) < pay_ready_percent);

      // Credit returns, one pulse a cycle per tenant, and stray pulses of
      // other tenants that must not count
      begin
        logic [NumTenants-1:0] req_pulses;
        logic [NumTenants-1:0] pay_pulses;
        req_pulses = '0;
        pay_pulses = '0;
        for (int index = 0; index < NumTenants; index++) begin
          if (req_credit_due[index].size() > 0 && req_credit_due[index][0] <= cycle) begin
            void'(req_credit_due[index].pop_front());
            req_pulses[index] = 1'b1;
            req_occupancy[index]--;
          end
          if (pay_credit_due[index].size() > 0 && pay_credit_due[index][0] <= cycle) begin
            void'(pay_credit_due[index].pop_front());
            pay_pulses[index] = 1'b1;
            pay_occupancy[index]--;
          end
          if (index != int'(tenant) && $urandom_range(999) < stray_credit_percent * 10) begin
            req_pulses[index] = 1'b1;
            stray_credits++;
          end
          if (Training && index != int'(tenant) && $urandom_range(
                  999
              ) < stray_credit_percent * 10) begin
            pay_pulses[index] = 1'b1;
          end
        end
        req_credit <= req_pulses;
        pay_credit <= Training ? pay_pulses : '0;
      end

      // Row server responses, in completion order
      if (!rsp_holding) begin
        if (rsp_beats.size() == 0) plan_response();
        if (rsp_beats.size() > 0) rsp_holding = 1'b1;
      end
      rsp_tvalid <= rsp_holding;
      rsp_tdata  <= rsp_holding ? rsp_beats[0].data : random_moderate_beat();
      rsp_tlast  <= rsp_holding ? rsp_beats[0].last : 1'($urandom);
      rsp_tid    <= rsp_holding ? rsp_tid_now : tenant_t'($urandom());
      rsp_tuser  <= rsp_holding ? rsp_user_now : rsp_user_t'($urandom());
    end
  end

  // Choose the next response: a ready one at random, or a foreign one
  task automatic plan_response();
    int           ready    [$];
    int           pick;
    pending_rsp_t response;
    stream_beat_t beat;
    if (foreign_percent > 0 && $urandom_range(999) < foreign_percent * 10) begin
      rsp_tid_now  = tenant_t'(tenant + tenant_t'($urandom_range(1, MaxTenants - 1)));
      rsp_user_now = rsp_user_t'($urandom());
      for (int index = $urandom_range(1, 4); index > 0; index--) begin
        beat.data = random_moderate_beat();
        beat.last = (index == 1);
        rsp_beats.push_back(beat);
      end
      foreign_sent++;
      return;
    end
    foreach (rsp_pending[index]) if (rsp_pending[index].ready <= cycle) ready.push_back(index);
    if (ready.size() == 0) return;
    pick = ready[$urandom_range(ready.size()-1)];
    response = rsp_pending[pick];
    if (rsp_credits[response.tenant] == 0) return;
    rsp_credits[response.tenant]--;
    rsp_pending.delete(pick);
    rsp_tid_now = response.tenant;
    rsp_user_now.tag = response.tag;
    rsp_user_now.opcode = opcode_e'(response.opcode);
    rsp_user_now.status = ST_OKAY;
    if (response.opcode) begin
      beat.data = random_moderate_beat();
      beat.last = 1'b1;
      rsp_beats.push_back(beat);
    end else begin
      for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
        beat.data = row_beat(response.table_id, response.row, beat_index);
        beat.last = (beat_index == BeatsPerRow - 1);
        rsp_beats.push_back(beat);
      end
    end
    responses_sent++;
  endtask

  // -------------------------------------------------------------------------
  // Monitors, at the rising edge
  // -------------------------------------------------------------------------

  req_expect_t  req_last;
  bit           req_stalled = 1'b0;
  stream_beat_t pay_last;
  bit           pay_stalled = 1'b0;
  out_expect_t  out_last;
  bit           out_stalled = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      monitor_index();
      monitor_request();
      monitor_payload();
      monitor_response();
      monitor_output();
      monitor_credits();
    end else begin
      req_stalled <= 1'b0;
      pay_stalled <= 1'b0;
      out_stalled <= 1'b0;
    end
  end

  task automatic monitor_index();
    if (idx_tvalid && idx_tready === 1'b1) begin
      void'(idx_q.pop_front());
      idx_holding = 1'b0;
    end
    if (grad_tvalid && grad_tready === 1'b1) begin
      void'(grad_q.pop_front());
      grad_holding = 1'b0;
    end
  endtask

  task automatic monitor_request();
    req_expect_t  want;
    pending_rsp_t pending;
    if ($isunknown(req_valid)) report_error("req_valid unknown");
    // A presented request holds its fields until taken
    if (req_stalled && (req_valid !== 1'b1 || req_tenant !== req_last.tenant ||
                        req_table !== req_last.table_id || req_row !== req_last.row ||
                        req_tag !== req_last.tag || req_opcode !== req_last.opcode)) begin
      report_error("request changed before it was taken");
    end
    req_last = '{req_tenant, req_table, req_row, req_tag, req_opcode};
    req_stalled <= req_valid && !req_ready;
    if (!(req_valid && req_ready)) return;
    requests_seen++;
    if (req_expect.size() == 0) begin
      report_error($sformatf(
                   "request not expected: table %0d row %h tag %0d", req_table, req_row, req_tag));
      return;
    end
    want = req_expect.pop_front();
    if (req_tenant !== want.tenant || req_table !== want.table_id || req_row !== want.row ||
        req_tag !== want.tag || req_opcode !== want.opcode) begin
      report_error($sformatf(
                   "request tenant %0d table %0d row %h tag %0d opcode %0d, expected %0d %0d %h %0d %0d",
                   req_tenant,
                   req_table,
                   req_row,
                   req_tag,
                   req_opcode,
                   want.tenant,
                   want.table_id,
                   want.row,
                   want.tag,
                   want.opcode
                   ));
    end

    // The engine presents a request only while it holds a credit
    req_occupancy[req_tenant]++;
    if (req_occupancy[req_tenant] > int'(ReqCredits)) begin
      report_error($sformatf(
                   "tenant %0d has %0d requests queued, above its %0d credits",
                   req_tenant,
                   req_occupancy[req_tenant],
                   ReqCredits
                   ));
    end
    req_credit_due[req_tenant].push_back(cycle + $urandom_range(1, 12));

    pending.tag      = req_tag;
    pending.opcode   = req_opcode;
    pending.tenant   = req_tenant;
    pending.table_id = req_table;
    pending.row      = req_row;
    pending.ready    = cycle + $urandom_range(min_latency, max_latency);
    if (req_opcode) begin
      pay_occupancy[req_tenant]++;
      if (pay_occupancy[req_tenant] > int'(PayCredits)) begin
        report_error($sformatf(
                     "tenant %0d has %0d payloads held, above its %0d credits",
                     req_tenant,
                     pay_occupancy[req_tenant],
                     PayCredits
                     ));
      end
      pay_waiting.push_back(pending);
    end else begin
      rsp_pending.push_back(pending);
    end
  endtask

  task automatic monitor_payload();
    pending_rsp_t pending;
    if (!Training) return;
    if ($isunknown(pay_tvalid)) report_error("pay_tvalid unknown");
    if (pay_stalled && (pay_tvalid !== 1'b1 || pay_tdata !== pay_last.data || pay_tlast !== pay_last.last)) begin
      report_error("payload beat changed before it was taken");
    end
    pay_last = '{pay_tdata, pay_tlast};
    pay_stalled <= pay_tvalid && !pay_tready;
    if (!(pay_tvalid && pay_tready)) return;
    if (pay_waiting.size() == 0) begin
      report_error("payload beat before its update was taken");
      return;
    end
    if (pay_tid !== pay_waiting[0].tenant) begin
      report_error($sformatf("payload tenant %0d, expected %0d", pay_tid, pay_waiting[0].tenant));
    end
    if (pay_tlast !== (pay_beat_index == BeatsPerRow - 1)) report_error("payload TLAST misplaced");
    if (pay_expect.size() == 0) begin
      report_error("payload beat not expected");
    end else begin
      if (pay_tdata !== pay_expect[0]) begin
        report_error($sformatf(
                     "payload beat %0d of update tag %0d differs from the model",
                     pay_beat_index,
                     pay_waiting[0].tag
                     ));
      end
      void'(pay_expect.pop_front());
    end
    payloads_seen++;
    pay_beat_index++;
    if (pay_beat_index == BeatsPerRow) begin
      pay_beat_index = 0;
      pending = pay_waiting.pop_front();
      pay_credit_due[pending.tenant].push_back(cycle + $urandom_range(1, 12));
      if (pending.ready < cycle) pending.ready = cycle + 1;
      rsp_pending.push_back(pending);
    end
  endtask

  task automatic monitor_response();
    if (rsp_tvalid && rsp_tready === 1'b1) begin
      void'(rsp_beats.pop_front());
      rsp_holding = 1'b0;
    end
  endtask

  task automatic monitor_output();
    out_expect_t want;
    if ($isunknown(out_tvalid)) report_error("out_tvalid unknown");
    if (out_stalled && (out_tvalid !== 1'b1 || out_tdata !== out_last.data ||
                        out_tlast !== out_last.last || out_tuser !== out_last.user)) begin
      report_error("output beat changed before it was taken");
    end
    out_last.data = out_tdata;
    out_last.last = out_tlast;
    out_last.user = out_tuser;
    out_stalled <= out_tvalid && !out_tready;
    if (!(out_tvalid && out_tready)) return;
    if (out_expect.size() == 0) begin
      report_error($sformatf("output beat not expected, TUSER %h", out_tuser));
      return;
    end
    want = out_expect.pop_front();
    if (out_tuser !== want.user || out_tlast !== want.last) begin
      report_error($sformatf(
                   "bag %0d: TUSER %h TLAST %0d, expected %h %0d",
                   want.bag,
                   out_tuser,
                   out_tlast,
                   want.user,
                   want.last
                   ));
    end
    if (out_tdata !== want.data) begin
      for (int word = 0; word < DataW / 32; word++) begin
        if (out_tdata[word*32+:32] !== want.data[word*32+:32]) begin
          report_error($sformatf(
                       "bag %0d: output word %0d is %h, expected %h",
                       want.bag,
                       word,
                       out_tdata[word*32+:32],
                       want.data[word*32+:32]
                       ));
          break;
        end
      end
    end
    if (want.last) bags_done++;
  endtask

  task automatic monitor_credits();
    for (int index = 0; index < NumTenants; index++) begin
      if (rsp_credit[index] === 1'b1) begin
        if (index != int'(tenant)) begin
          report_error($sformatf("response credit on tenant %0d, engine tenant %0d", index, tenant
                       ));
        end
        rsp_credits[index]++;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------

  task automatic apb_access(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    int wait_cycles;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    pprot   = '0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      rdata = prdata;
      error = pslverr;
    end while (pready !== 1'b1 && wait_cycles < 8);
    if (pready !== 1'b1) report_error($sformatf("apb: no PREADY at %h", addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, output logic error);
    logic [31:0] rdata;
    apb_access(1'b1, addr, data, rdata, error);
  endtask

  task automatic apb_write_ok(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    logic error;
    apb_write(addr, data, error);
    if (error !== 1'b0) report_error($sformatf("apb: write of %h to %h refused", data, addr));
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (error !== 1'b0) report_error($sformatf("apb: read of %h refused", addr));
  endtask

  // Table formats, tenant and enable
  task automatic configure(logic [63:0] table_formats, tenant_t new_tenant);
    apb_write_ok(PoolRegFormatLo, table_formats[31:0]);
    apb_write_ok(PoolRegFormatHi, table_formats[63:32]);
    formats = table_formats;
    apb_write_ok(PoolRegTenant, 32'(new_tenant));
    tenant = new_tenant;
    apb_write_ok(PoolRegCtrl, 32'h1);
  endtask

  // -------------------------------------------------------------------------
  // Start and completion
  // -------------------------------------------------------------------------

  task automatic clear_env();
    idx_q.delete();
    grad_q.delete();
    out_expect.delete();
    req_expect.delete();
    pay_expect.delete();
    rsp_pending.delete();
    pay_waiting.delete();
    rsp_beats.delete();
    for (int index = 0; index < MaxTenants; index++) begin
      req_occupancy[index] = 0;
      pay_occupancy[index] = 0;
      rsp_credits[index]   = 0;
      req_credit_due[index].delete();
      pay_credit_due[index].delete();
    end
    pay_beat_index = 0;
    entry_count = 0;
    tenant = '0;
    formats = '0;
  endtask

  task automatic start_env();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    idx_tvalid = 1'b0;
    idx_tdata = '0;
    idx_tlast = 1'b0;
    grad_tvalid = 1'b0;
    grad_tdata = '0;
    grad_tlast = 1'b0;
    out_tready = 1'b0;
    req_ready = 1'b0;
    pay_tready = 1'b0;
    rsp_tvalid = 1'b0;
    rsp_tdata = '0;
    rsp_tid = '0;
    rsp_tlast = 1'b0;
    rsp_tuser = '0;
    req_credit = '0;
    pay_credit = '0;
    clear_env();
    repeat (4) @(negedge clk);
    release_reset();
  endtask

  // Release reset just after a rising edge, so that the first cycle after it
  // is driven as a whole by the sources
  task automatic release_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  function automatic bit all_done();
    return idx_q.size() == 0 && grad_q.size() == 0 && out_expect.size() == 0 &&
        req_expect.size() == 0 && pay_expect.size() == 0 && rsp_pending.size() == 0 &&
        pay_waiting.size() == 0 && rsp_beats.size() == 0;
  endfunction

  // Wait for every queued bag, or report a hang with what is left
  task automatic wait_done(string name, int limit);
    int count;
    count = 0;
    while (!all_done() && count < limit) begin
      @(negedge clk);
      count++;
      if (count % 20000 == 0) begin
        $display("%m: %s, %0d of %0d bags out, %0d entries and %0d gradient beats to take", name,
                 bags_done, bags_sent, idx_q.size(), grad_q.size());
      end
    end
    if (!all_done()) begin
      report_error($sformatf(
                   "%s hung: %0d entries, %0d gradient beats, %0d requests, %0d payload beats, %0d output beats left",
                   name,
                   idx_q.size(),
                   grad_q.size(),
                   req_expect.size(),
                   pay_expect.size(),
                   out_expect.size()
                   ));
    end
  endtask

  // Counters and error count against the bags sent since the last clear
  task automatic check_counters(int refused_since);
    logic [31:0] value;
    apb_read(PoolRegCounterBase + 0, value);
    if (value != forward_bags)
      report_error($sformatf("FWD_BAGS %0d, sent %0d", value, forward_bags));
    apb_read(PoolRegCounterBase + 4, value);
    if (value != backward_bags)
      report_error($sformatf("BWD_BAGS %0d, sent %0d", value, backward_bags));
    apb_read(PoolRegCounterBase + 16, value);
    if (value != error_bags)
      report_error($sformatf("ERR_BAGS %0d, expected %0d", value, error_bags));
    apb_read(PoolRegErrCount, value);
    if (value != refused_since) begin
      report_error($sformatf("ERR_COUNT %0d, expected %0d refused entries", value, refused_since));
    end
  endtask

  // The log keeps the first refused entry since the last clear
  task automatic check_error_log();
    logic [31:0] value;
    if (refused_log.size() == 0) return;
    apb_read(PoolRegErrStatus, value);
    if (value[0] !== 1'b1 || value[7:4] !== 4'(refused_log[0].code) ||
        value[21:16] !== refused_log[0].table_id || value[14:8] !== '0 ||
        value[1] !== (refused_log.size() > 1)) begin
      report_error($sformatf(
                   "ERR_STATUS %h, expected code %0d table %0d overflow %0d",
                   value,
                   refused_log[0].code,
                   refused_log[0].table_id,
                   refused_log.size() > 1
                   ));
    end
    apb_read(PoolRegErrRow, value);
    if (value[27:0] !== refused_log[0].row) report_error($sformatf("ERR_ROW %h", value));
    apb_read(PoolRegErrBag, value);
    if (value[15:0] !== refused_log[0].bag_id) report_error($sformatf("ERR_BAG %h", value));
  endtask

  function automatic void summary(string name);
    $display("%s: %0d bags (%0d forward, %0d backward, %0d not OKAY), %0d out", name, bags_sent,
             forward_bags, backward_bags, error_bags, bags_done);
    $display(
        "%s: %0d requests, %0d payload beats, %0d responses, %0d gradient rows, %0d refused entries",
        name, requests_seen, payloads_seen, responses_sent, grad_rows_sent, refused_entries);
  endfunction

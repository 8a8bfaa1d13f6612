// Adagrad state step proof harness, k-induction depth 4

module bzt_ada_state_formal
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned StateRows = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input ada_admit_t     admit_any,
    input fp32_t          g_any,
    input ada_state_cmd_t cmd_any,
    input logic [StateRows-1:0][StateCodeW-1:0] fault_any
);

  localparam int unsigned AddrW = $clog2(StateRows);
  localparam int unsigned Slots = (AdmitToRate - 2) / FrameCycles + 1;
  localparam logic [2:0] CmdIdle = 3'd0;
  localparam logic [2:0] CmdDrain = 3'd1;
  localparam logic [2:0] CmdWalk = 3'd2;
  localparam logic [2:0] CmdRead = 3'd3;
  localparam logic [2:0] CmdWait = 3'd4;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Ages = AdmitToStateWrite + 2;
  localparam int unsigned AgeReadCmd = AdmitToStateRead - 1;
  localparam int unsigned AgeRead = AdmitToStateRead;
  localparam int unsigned AgePick = AdmitToG;
  localparam int unsigned AgeSum = AdmitToRate - 1;
  localparam int unsigned AgeRate = AdmitToRate;
  localparam int unsigned AgeWrite = AdmitToStateWrite;
  localparam int unsigned ReadValues = 3;
`ifdef STORE_FAULTS
  localparam bit Faults = 1'b1;
`else
  localparam bit Faults = 1'b0;
`endif

  typedef logic [AddrW-1:0] word_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SlotW:0] slot_count_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ---------------------------------------------------------------------------
  // Updates by age, from the checker's pipeline
  // ---------------------------------------------------------------------------

  ada_admit_t    admit;
  logic [Ages:1] valid;
  logic [Ages:1] stepped;
  word_t         word     [1:Ages];

  always_comb begin
    admit       = admit_any;
    admit.valid = admit_any.valid && rst_ni;
    valid       = u_state.u_rules.valid;
    stepped     = u_state.u_rules.stepped;
    for (int age = 1; age <= Ages; age++) begin
      word[age] = u_state.u_rules.word[age];
    end
  end

  // Updates only, a word inside the store, address zero for other kinds
  always_comb begin
    if (admit.valid) begin
      assume (admit.kind != ADA_KIND_LOOKUP);
      if (admit.kind == ADA_KIND_STEP) begin
        assume (32'(admit.addr) < StateRows);
      end else begin
        assume (admit.addr == '0);
      end
    end
  end

  // G of each stepped update in A + 34
  ada_g_t g;

  assign g = '{valid: stepped[AgePick], value: g_any};

  // ---------------------------------------------------------------------------
  // Commands, one at a time, inside the store
  // ---------------------------------------------------------------------------

  ada_state_cmd_t cmd;
  logic           busy_q;
  ada_state_done_t done;

  always_comb begin
    cmd       = cmd_any;
    cmd.valid = cmd_any.valid && rst_ni;
    if (cmd.valid) begin
      assume (!busy_q || done.valid);
      assume (cmd.op != STATE_OP_NONE);
      if (cmd.op == STATE_OP_INIT) begin
        assume (32'(cmd.addr) + 32'(cmd.count) <= StateRows);
        assume ((32'(cmd.addr) < StateRows) || (cmd.count == '0));
      end else begin
        assume (32'(cmd.addr) < StateRows);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (cmd.valid) begin
      busy_q <= 1'b1;
    end else if (done.valid) begin
      busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Faults at rest, at most two bits of a word between its writes
  // ---------------------------------------------------------------------------

  // The store model reads this by name and applies it to written words only
  logic [StateRows-1:0][StateCodeW-1:0] store_fault;

  assign store_fault = Faults ? fault_any : '0;

  for (genvar row = 0; row < StateRows; row++) begin : g_fault
    state_code_t flips;
    state_code_t rest;

    assign flips = u_state.u_ram.flip_q[row] | store_fault[row];
    assign rest  = flips & (flips - 1'b1);

    always_comb begin
      assume ((rest & (rest - 1'b1)) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  ada_rate_in_t rate;
  ada_err_evt_t err;
  logic         corrected;

  bzt_ada_state #(
      .StateRows(StateRows)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .g_i            (g),
      .rate_o         (rate),
      .cmd_i          (cmd),
      .done_o         (done),
      .err_o          (err),
      .ctr_corrected_o(corrected)
  );

  // Environment rules of the checker, assumed here
  always_comb begin
    assume (!admit.valid || !(|valid[FrameCycles:2]));
    assume (!stepped[1] || !stepped[AgeWrite-AgeRead+1]);
    assume (!stepped[1] || !u_state.u_rules.fence_prev_q);
  end

  // ---------------------------------------------------------------------------
  // Views of the unit and the store
  // ---------------------------------------------------------------------------

  fp32_t store_data    [StateRows];
  logic  store_poison  [StateRows];
  logic  store_corrected [StateRows];
  logic  code_valid    [StateRows];
  fp32_t code_data     [StateRows];
  logic  [1:0] flip_count [StateRows];
  logic  [StateRows-1:0] written;
  logic  [StateRows-1:0] known;
  logic  [StateRows-1:0] poison;
  fp32_t value         [StateRows];
  logic  rate_poisoned;
  state_code_t walk_code;

  // Decode each word as a read finds it, and check that the word as written
  // is a code word
  for (genvar row = 0; row < StateRows; row++) begin : g_store
    state_code_t recoded;

    bzt_secded_dec #(
        .DataBits(StateDataW)
    ) u_dec (
        .code_i         (u_state.u_ram.view[row]),
        .data_o         (store_data[row]),
        .corrected_o    (store_corrected[row]),
        .uncorrectable_o(store_poison[row])
    );

    bzt_secded_enc #(
        .DataBits(StateDataW)
    ) u_enc (
        .data_i(u_state.u_ram.code_q[row][StateDataW-1:0]),
        .code_o(recoded)
    );

    state_code_t flip_rest;

    assign flip_rest = u_state.u_ram.flip_q[row] & (u_state.u_ram.flip_q[row] - 1'b1);
    assign flip_count[row] = (u_state.u_ram.flip_q[row] == '0) ? 2'd0 :
                             (flip_rest == '0) ? 2'd1 : 2'd2;
    assign code_data[row]  = u_state.u_ram.code_q[row][StateDataW-1:0];
    assign code_valid[row] = (recoded == u_state.u_ram.code_q[row]);
    assign value[row]      = u_state.u_rules.value_q[row];
  end

  // A word read for an update: a word not yet known reads as the store holds
  // it, a known poisoned one uncorrectable, and a known clean one its value,
  // or uncorrectable after a fault, which the store then still shows
  function automatic logic pick_right(word_t pick_word, logic read_poison, fp32_t read_data);
    logic right;
    if (!known[pick_word]) begin
      right = (read_poison == store_poison[pick_word]) &&
              (read_poison || (read_data == store_data[pick_word]));
    end else if (poison[pick_word]) begin
      right = read_poison;
    end else if (read_poison) begin
      right = Faults && store_poison[pick_word];
    end else begin
      right = (read_data == value[pick_word]);
    end
    return right;
  endfunction

  bzt_secded_enc #(
      .DataBits(StateDataW)
  ) u_walk_enc (
      .data_i(u_state.u_rules.cmd_data_q),
      .code_o(walk_code)
  );

  logic rdata_poison;
  fp32_t rdata_data;
  logic unused_rdata_corrected;

  bzt_secded_dec #(
      .DataBits(StateDataW)
  ) u_rdata_dec (
      .code_i         (u_state.u_ram.rdata_q),
      .data_o         (rdata_data),
      .corrected_o    (unused_rdata_corrected),
      .uncorrectable_o(rdata_poison)
  );

  assign written       = u_state.u_ram.written_q;
  assign known         = u_state.u_rules.known_q;
  assign poison        = u_state.u_rules.poison_q;
  assign rate_poisoned = (u_state.rate_side_q.status == ST_POISON);

  // Slot of the update at each age, counted back from the write pointer
  slot_t       slot_of   [2:AgeSum];
  slot_count_t held_to_read;
  slot_count_t held_to_sum;

  always_comb begin
    slot_count_t count;
    logic [SlotW+1:0] back;
    count = '0;
    held_to_read = '0;
    for (int age = 2; age <= AgeSum; age++) begin
      count = count + slot_count_t'(valid[age]);
      back  = (SlotW + 2)'(u_state.write_slot_q) + (SlotW + 2)'(Slots) - (SlotW + 2)'(count);
      slot_of[age] = (back >= (SlotW + 2)'(Slots)) ? slot_t'(back - (SlotW + 2)'(Slots)) : slot_t'(back);
      if (age == AgeReadCmd) held_to_read = count;
    end
    held_to_sum = count;
  end

  function automatic slot_t back_from(slot_t slot, slot_count_t count);
    logic [SlotW+1:0] back;
    back = (SlotW + 2)'(slot) + (SlotW + 2)'(Slots) - (SlotW + 2)'(count);
    return (back >= (SlotW + 2)'(Slots)) ? slot_t'(back - (SlotW + 2)'(Slots)) : slot_t'(back);
  endfunction

  // The word a walk has written so far, from the region's start
  logic              walking;
  logic [AddrW:0]    walked_end;
  logic              walk_done;

  assign walk_done  = done.valid && (u_state.u_rules.cmd_op_q != STATE_OP_READ) && busy_q;
  assign walking    = (u_state.cmd_state_q == CmdWalk) || walk_done;
  assign walked_end = walk_done ? u_state.u_rules.cmd_end_q :
                      u_state.u_rules.cmd_end_q - (AddrW + 1)'(u_state.cmd_left_q);

  // The values of a READ, kept by the checker from its access cycle, and
  // which of them the port cycle read
  logic                          read_busy;
  logic                          read_done;
  word_t                         read_word;
  logic [$clog2(ReadValues)-1:0] read_index_q;

  assign read_busy = u_state.u_rules.read_busy;
  assign read_done = done.valid && read_busy;
  assign read_word = u_state.u_rules.read_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
    end else if (u_state.indirect_port_q) begin
      read_index_q <= $bits(read_index_q)'(u_state.u_rules.read_step);
    end else if (u_state.u_rules.read_step && (32'(read_index_q) < ReadValues - 1)) begin
      read_index_q <= read_index_q + 1'b1;
    end
  end

  logic  read_known;
  logic  read_poison;
  fp32_t read_value;

  always_comb begin
    read_known  = 1'b0;
    read_poison = 1'b0;
    read_value  = '0;
    for (int index = 0; index < ReadValues; index++) begin
      if (32'(read_index_q) == index) begin
        read_known  = u_state.u_rules.read_known_q[index];
        read_poison = u_state.u_rules.read_poison_q[index];
        read_value  = u_state.u_rules.read_value_q[index];
      end
    end
  end

  // A READ of a value not known gives anything, of a poisoned one
  // uncorrectable, and of a clean one its value, or uncorrectable after a
  // fault
  function automatic logic read_right(logic got_poison, fp32_t got_data);
    logic right;
    if (!read_known) begin
      right = 1'b1;
    end else if (read_poison) begin
      right = got_poison;
    end else if (got_poison) begin
      right = Faults;
    end else begin
      right = (got_data == read_value);
    end
    return right;
  endfunction

  // ---------------------------------------------------------------------------
  // Harness invariants
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Pipelines and the spacing of updates
      assert (u_state.age_valid_q == valid[AgeSum:2]);
      assert (u_state.age_stepped_q == stepped[AgeWrite-1:2]);
      for (int age = 2; age <= Ages; age++) begin
        if (stepped[age]) assert (valid[age]);
        for (int later = age + 1; later <= Ages && later < age + FrameCycles; later++) begin
          assert (!(valid[age] && valid[later]));
        end
        if (age + AgeWrite - AgeRead <= Ages) begin
          assert (!(stepped[age] && stepped[age+AgeWrite-AgeRead]));
        end
      end

      // Slot ring pointers and contents
      assert (32'(u_state.write_slot_q) < Slots);
      assert (32'(held_to_sum) <= Slots);
      assert (u_state.read_slot_q == back_from(u_state.write_slot_q, held_to_read));
      assert (u_state.head_slot_q == back_from(u_state.write_slot_q, held_to_sum));
      for (int age = 2; age <= AgeSum; age++) begin
        if (valid[age]) begin
          assert ((u_state.slot_q[slot_of[age]].kind == ADA_KIND_STEP) == stepped[age]);
          assert (u_state.slot_q[slot_of[age]].kind != ADA_KIND_LOOKUP);
          if (stepped[age]) assert (u_state.slot_q[slot_of[age]].addr == state_addr_t'(word[age]));
        end
      end

      // Commands
      assert (busy_q == u_state.u_rules.busy_q);
      assert (busy_q == ((u_state.cmd_state_q != CmdIdle) || done.valid));
      assert (u_state.cmd_state_q <= CmdWait);
      if (u_state.cmd_state_q != CmdIdle) begin
        assert (!done.valid);
        assert (((u_state.cmd_state_q == CmdRead) || (u_state.cmd_state_q == CmdWait)) ==
                (u_state.u_rules.cmd_op_q == STATE_OP_READ));
      end
      assert (32'(u_state.indirect_port_q) + 32'(u_state.indirect_data_q) + 32'(u_state.indirect_code_q) <= 1);
      assert ((u_state.cmd_state_q == CmdWait) ==
              (u_state.indirect_port_q || u_state.indirect_data_q || u_state.indirect_code_q));
      if (u_state.indirect_port_q) assert (u_state.port_req_q && !u_state.port_q.we);
      if (u_state.indirect_port_q) assert (!stepped[AgeRead]);
      if (u_state.cmd_state_q == CmdDrain) begin
        assert (u_state.u_rules.fence_hold_q);
        assert ((AddrW + 1)'(u_state.cmd_addr_q) == u_state.u_rules.cmd_start_q ||
                (u_state.u_rules.cmd_start_q == (AddrW + 1)'(StateRows)));
        assert (32'(u_state.u_rules.cmd_start_q) + 32'(u_state.cmd_left_q) ==
                32'(u_state.u_rules.cmd_end_q));
        assert (u_state.cmd_data_q == u_state.u_rules.cmd_data_q);
      end
      if (u_state.cmd_state_q == CmdWalk) begin
        assert (u_state.u_rules.fence_hold_q);
        assert (u_state.cmd_left_q != '0);
        assert (32'(u_state.cmd_addr_q) + 32'(u_state.cmd_left_q) == 32'(u_state.u_rules.cmd_end_q));
        assert (u_state.cmd_data_q == u_state.u_rules.cmd_data_q);
        assert (!(|stepped[AgeWrite:2]));
      end
      if (walk_done) assert (u_state.u_rules.fence_hold_q && !(|stepped[AgeWrite:2]));
      if (u_state.u_rules.fence_hold_q) assert (busy_q && (u_state.u_rules.cmd_op_q != STATE_OP_READ));
      if (busy_q) begin
        assert (u_state.u_rules.cmd_start_q <= u_state.u_rules.cmd_end_q);
        assert (32'(u_state.u_rules.cmd_end_q) <= StateRows);
      end
      if (u_state.u_rules.fence_prev_q && !u_state.u_rules.fence_hold_q) begin
        assert (!busy_q || (u_state.u_rules.cmd_op_q == STATE_OP_READ));
      end

      // Port command of a read, a write and a walk write
      if (stepped[AgeRead]) begin
        assert (u_state.port_req_q && !u_state.port_q.we);
        assert (u_state.port_q.addr == word[AgeRead]);
      end
      if (stepped[AgeWrite]) begin
        if (rate_poisoned) begin
          assert (!(u_state.port_req_q && u_state.port_q.we));
        end else begin
          assert (u_state.port_req_q && u_state.port_q.we && (u_state.port_q.addr == word[AgeWrite]));
          assert (u_state.port_q.wdata == u_state.encoded);
        end
      end
      if (walking && u_state.port_req_q && u_state.port_q.we && !stepped[AgeWrite]) begin
        assert (u_state.port_q.wdata == walk_code);
        assert ((AddrW + 1)'(u_state.port_q.addr) + 1'b1 == walked_end);
        assert ((AddrW + 1)'(u_state.port_q.addr) >= u_state.u_rules.cmd_start_q);
      end
      if (!walking && !stepped[AgeWrite]) assert (!(u_state.port_req_q && u_state.port_q.we));
      if (u_state.port_req_q && !u_state.port_q.we) begin
        assert (stepped[AgeRead] || u_state.indirect_port_q);
      end

      // Forwarding decision and the last word read
      begin
        logic younger;
        younger = 1'b0;
        for (int age = AgeRead; age <= AgeSum; age++) begin
          if (stepped[age] && !younger) assert (u_state.last_addr_q == state_addr_t'(word[age]));
          younger = younger || stepped[age];
        end
      end
      for (int age = AgeRead; age <= AgePick - 1; age++) begin
        if (stepped[age]) begin
          assert (u_state.pick_forward_q ==
                  ((stepped[age+4] && (word[age+4] == word[age])) ||
                   (stepped[age+5] && (word[age+5] == word[age])) ||
                   (stepped[age+6] && (word[age+6] == word[age]))));
        end
      end

      // Words read from the store and picked, against the shadow or, for a
      // word not yet written since reset, against the store itself
      for (int age = AgeRead + 1; age < AgePick; age++) begin
        if (stepped[age]) assert (u_state.u_rules.quiet_q[age] == !u_state.pick_forward_q);
      end
      if (stepped[AgeRead+1] && !u_state.pick_forward_q) begin
        assert (pick_right(word[AgeRead+1], rdata_poison, rdata_data));
      end
      if (stepped[AgeRead+2] && !u_state.pick_forward_q) begin
        assert (pick_right(word[AgeRead+2], u_state.decoded.uncorrectable, u_state.decoded.data));
      end
      for (int age = AgePick; age <= AgeSum; age++) begin
        if (stepped[age] && u_state.u_rules.quiet_q[age]) begin
          assert (pick_right(word[age], u_state.pick_poisoned_q, u_state.pick_m_q));
        end else if (stepped[age]) begin
          assert (known[word[age]] && (u_state.pick_poisoned_q == poison[word[age]]));
          if (!poison[word[age]]) assert (u_state.pick_m_q == value[word[age]]);
        end
      end

      // The new value from its sum to its write
      if (stepped[AgeRate]) begin
        assert (u_state.rate_valid_q && (u_state.rate_side_q.kind == ADA_KIND_STEP));
        assert (u_state.write_addr_q == word[AgeRate]);
      end
      for (int age = AgeWrite; age <= Ages; age++) begin
        if (stepped[age]) begin
          assert (known[word[age]] && (rate_poisoned == poison[word[age]]));
          if (!poison[word[age]]) assert (u_state.rate_m_q == value[word[age]]);
        end
      end
      for (int age = AgeRate; age <= AgeWrite; age++) begin
        if (stepped[age] && rate_poisoned) assert (store_poison[word[age]]);
      end

      // Faults only in written words, and only in the proof with faults
      for (int row = 0; row < StateRows; row++) begin
        if (!written[row] || !Faults) assert (u_state.u_ram.flip_q[row] == '0);
        if (written[row]) assert (code_valid[row]);
      end

      // A written word with no flipped bit or one reads its value, with two
      // uncorrectable
      for (int row = 0; row < StateRows; row++) begin
        if (written[row] && (flip_count[row] < 2)) begin
          assert (!store_poison[row] && (store_data[row] == code_data[row]));
          assert (store_corrected[row] == (flip_count[row] == 1));
        end
        if (written[row] && (flip_count[row] == 2)) assert (store_poison[row]);
      end

      // The store holds the shadow of every known word not being written, a
      // poisoned word reads uncorrectable, and a word not yet known was
      // never written
      for (int row = 0; row < StateRows; row++) begin
        if (walking && ((AddrW + 1)'(row) >= u_state.u_rules.cmd_start_q) &&
            ((AddrW + 1)'(row) < walked_end)) begin
          if (!(u_state.port_req_q && u_state.port_q.we && (32'(u_state.port_q.addr) == row))) begin
            assert (written[row] && (code_data[row] == u_state.u_rules.cmd_data_q));
          end
        end else if (known[row] && poison[row]) begin
          assert (store_poison[row]);
        end else if (known[row]) begin
          if (!(stepped[AgeWrite] && (32'(word[AgeWrite]) == row))) begin
            assert (written[row] && (code_data[row] == value[row]));
          end
        end else begin
          assert (!written[row]);
        end
      end

      // READ: its word, the newest value kept is the shadow's, and the value
      // read at the port cycle is kept until the READ ends
      if (read_busy) begin
        assert (u_state.u_rules.read_word_q == word_t'(u_state.cmd_addr_q));
        assert (u_state.u_rules.read_count_q != '0);
        assert (u_state.u_rules.read_known_q[0] == known[read_word]);
        if (known[read_word]) begin
          assert (u_state.u_rules.read_poison_q[0] == poison[read_word]);
          if (!poison[read_word]) assert (u_state.u_rules.read_value_q[0] == value[read_word]);
        end
      end
      if (u_state.indirect_port_q) assert (u_state.port_q.addr == u_state.cmd_addr_q);
      if (u_state.indirect_data_q || u_state.indirect_code_q || read_done) begin
        assert (read_busy && (32'(read_index_q) < 32'(u_state.u_rules.read_count_q)));
      end
      if (u_state.indirect_data_q) assert (read_right(rdata_poison, rdata_data));
      if (u_state.indirect_code_q) begin
        assert (read_right(u_state.decoded.uncorrectable, u_state.decoded.data));
      end
      if (read_done) assert (read_right(done.uncorrectable, done.rdata));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  logic forward_pick;

  assign forward_pick = stepped[AgeRead+2] && u_state.pick_forward_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      ForwardAt4: cover (forward_pick && stepped[AgeRead+2+4]);
      ForwardAt5: cover (forward_pick && stepped[AgeRead+2+5]);
      ForwardAt6: cover (forward_pick && stepped[AgeRead+2+6]);
      StoreReadKnown: cover (stepped[AgeRead+2] && !u_state.pick_forward_q && known[word[AgeRead+2]] &&
                             !poison[word[AgeRead+2]]);
      PoisonedRead: cover (stepped[AgeRead+2] && !u_state.pick_forward_q && u_state.decoded.uncorrectable);
      PoisonForwarded: cover (forward_pick && rate_poisoned);
      PoisonKnownSeen: cover (stepped[AgePick] && known[word[AgePick]] && poison[word[AgePick]]);
      FenceInit: cover (walk_done && (u_state.u_rules.cmd_op_q == STATE_OP_INIT) &&
                        (u_state.u_rules.cmd_end_q - u_state.u_rules.cmd_start_q >= 2));
      FenceWrite: cover (walk_done && (u_state.u_rules.cmd_op_q == STATE_OP_WRITE));
      FenceDrains: cover ((u_state.cmd_state_q == CmdDrain) && (|stepped[AgeWrite:2]));
      ReadAfterFence: cover (stepped[AgePick] && (u_state.u_rules.value_q[word[AgePick]] ==
                                                  u_state.u_rules.cmd_data_q) && known[word[AgePick]] &&
                             !poison[word[AgePick]] && (cycle_q > 8'd5));
      IndirectRead: cover (done.valid && !walk_done);
      ReadKnown: cover (read_done && read_known &&
                        !read_poison && !done.uncorrectable);
      ReadPoisoned: cover (read_done && read_known &&
                           read_poison);
      ReadNewest: cover (read_done && (u_state.u_rules.read_count_q >= 2) && (read_index_q == '0) &&
                         read_known);
      ReadOlder: cover (read_done && (read_index_q != '0) && read_known);
`ifdef STORE_FAULTS
      FaultCorrected: cover (stepped[AgeRead+2] && !u_state.pick_forward_q &&
                             known[word[AgeRead+2]] && u_state.decoded.corrected);
      FaultPoisons: cover (stepped[AgeRead+2] && !u_state.pick_forward_q && known[word[AgeRead+2]] &&
                           !poison[word[AgeRead+2]] && u_state.decoded.uncorrectable);
      FaultPoisonNoWrite: cover (stepped[AgeWrite] && rate_poisoned && written[word[AgeWrite]]);
      ReadFaultCorrected: cover (read_done && read_known &&
                                 done.corrected && (done.rdata == read_value));
      ReadFaultPoisoned: cover (read_done && read_known &&
                                !read_poison && done.uncorrectable);
`endif
    end
  end

endmodule

bind bzt_ada_state bzt_ada_state_rules #(
    .StateRows  (StateRows),
`ifdef STORE_FAULTS
    .StoreFaults(1'b1),
`else
    .StoreFaults(1'b0),
`endif
    .Ages       (AdmitToStateWrite + 2)
) u_rules (
    `include "bzt_ada_state_ports.svh"
);

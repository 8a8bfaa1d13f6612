// Adagrad state step proof harness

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
    input ada_state_cmd_t cmd_any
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
  logic  [StateRows-1:0] known;
  logic  [StateRows-1:0] poison;
  fp32_t value         [StateRows];
  logic  expect_poison [StateRows];
  fp32_t expect_value  [StateRows];
  logic  rate_poisoned;
  state_code_t walk_code;

  for (genvar row = 0; row < StateRows; row++) begin : g_store
    logic unused_corrected;

    bzt_secded_dec #(
        .DataBits(StateDataW)
    ) u_dec (
        .code_i         (u_state.u_ram.g_flops.mem_q[row]),
        .data_o         (store_data[row]),
        .corrected_o    (unused_corrected),
        .uncorrectable_o(store_poison[row])
    );

    assign value[row] = u_state.u_rules.value_q[row];
    assign expect_poison[row] = known[row] ? poison[row] : store_poison[row];
    assign expect_value[row] = known[row] ? value[row] : store_data[row];
  end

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
      .code_i         (u_state.u_ram.g_flops.rdata_q),
      .data_o         (rdata_data),
      .corrected_o    (unused_rdata_corrected),
      .uncorrectable_o(rdata_poison)
  );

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
      if (stepped[AgeRead+1] && !u_state.pick_forward_q) begin
        assert (rdata_poison == expect_poison[word[AgeRead+1]]);
        if (!expect_poison[word[AgeRead+1]]) assert (rdata_data == expect_value[word[AgeRead+1]]);
      end
      if (stepped[AgeRead+2] && !u_state.pick_forward_q) begin
        assert (u_state.decoded.uncorrectable == expect_poison[word[AgeRead+2]]);
        if (!expect_poison[word[AgeRead+2]]) assert (u_state.decoded.data == expect_value[word[AgeRead+2]]);
      end
      for (int age = AgePick; age <= AgeSum; age++) begin
        if (stepped[age]) begin
          assert (u_state.pick_poisoned_q == expect_poison[word[age]]);
          if (!expect_poison[word[age]]) assert (u_state.pick_m_q == expect_value[word[age]]);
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

      // The store holds the shadow of every known word not being written
      for (int row = 0; row < StateRows; row++) begin
        if (walking && ((AddrW + 1)'(row) >= u_state.u_rules.cmd_start_q) &&
            ((AddrW + 1)'(row) < walked_end)) begin
          if (!(u_state.port_req_q && u_state.port_q.we && (32'(u_state.port_q.addr) == row))) begin
            assert (!store_poison[row] && (store_data[row] == u_state.u_rules.cmd_data_q));
          end
        end else if (known[row] && !(stepped[AgeWrite] && (32'(word[AgeWrite]) == row))) begin
          assert (store_poison[row] == poison[row]);
          if (!poison[row]) assert (store_data[row] == value[row]);
        end
      end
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
    end
  end

endmodule

bind bzt_ada_state bzt_ada_state_rules #(
    .StateRows  (StateRows),
    .StoreFaults(1'b0),
    .Ages       (AdmitToStateWrite + 2)
) u_rules (
    `include "bzt_ada_state_ports.svh"
);

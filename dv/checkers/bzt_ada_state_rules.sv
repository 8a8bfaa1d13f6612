// Adagrad state step rules

module bzt_ada_state_rules
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned StateRows = MaxStateRows,
    parameter bit StoreFaults = 1'b1,
    parameter int unsigned Ages = AdmitToStateWrite,
    localparam int unsigned AddrW = (StateRows > 1) ? $clog2(StateRows) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input ada_admit_t      admit_i,
    input ada_state_cmd_t  cmd_i,
    input ada_state_done_t done_o,
    input ada_rate_in_t    rate_o,
    input fp32_t           pick_m_q,
    input logic            pick_poisoned_q
);

  `include "bzt_rules.svh"

  localparam int unsigned AgeRead = AdmitToStateRead;
  localparam int unsigned AgePick = AdmitToG;
  localparam int unsigned AgeRate = AdmitToRate;
  localparam int unsigned AgeWrite = AdmitToStateWrite;
  localparam int unsigned WriteAfterRead = AgeWrite - AgeRead;

  typedef logic [AddrW-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Updates by age, bit k set in cycle A + k
  // ---------------------------------------------------------------------------

  logic          admit_stepped;
  logic [Ages:1] valid;
  logic [Ages:1] stepped;
  word_t         word      [1:Ages];
  logic [Ages:2] valid_q;
  logic [Ages:2] stepped_q;
  word_t         word_q    [2:Ages];
  logic [AgeWrite:AgeRead+1] quiet_q;
  logic          pending_at_read;

  assign admit_stepped = admit_i.valid && (admit_i.kind == ADA_KIND_STEP);

  always_comb begin
    valid   = {valid_q, admit_i.valid};
    stepped = {stepped_q, admit_stepped};
    word[1] = word_t'(admit_i.addr);
    for (int age = 2; age <= Ages; age++) begin
      word[age] = word_q[age];
    end
  end

  // An earlier update of the word writes at or after this update's read
  always_comb begin
    pending_at_read = 1'b0;
    for (int age = AgeRead + 1; age <= AgeWrite; age++) begin
      if (stepped[age] && (word[age] == word[AgeRead])) pending_at_read = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      stepped_q <= '0;
    end else begin
      valid_q   <= valid[Ages-1:1];
      stepped_q <= stepped[Ages-1:1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int age = 2; age <= Ages; age++) begin
      word_q[age] <= word[age-1];
    end
    quiet_q[AgeRead+1] <= !pending_at_read;
    for (int age = AgeRead + 2; age <= AgeWrite; age++) begin
      quiet_q[age] <= quiet_q[age-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Commands and the fence that csr raises for a write command
  // ---------------------------------------------------------------------------

  logic            write_cmd;
  logic            fence;
  logic            fence_hold_q;
  logic            fence_prev_q;
  logic            busy_q;
  state_op_e       cmd_op_q;
  logic [AddrW:0]  cmd_start_q;
  logic [AddrW:0]  cmd_end_q;
  state_data_t     cmd_data_q;

  assign write_cmd = cmd_i.valid && (cmd_i.op != STATE_OP_READ);
  assign fence     = write_cmd || fence_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_hold_q <= 1'b0;
      fence_prev_q <= 1'b0;
      busy_q       <= 1'b0;
    end else begin
      fence_hold_q <= write_cmd || (fence_hold_q && !done_o.valid);
      fence_prev_q <= fence;
      if (cmd_i.valid) begin
        busy_q <= 1'b1;
      end else if (done_o.valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_i.valid) begin
      cmd_op_q    <= cmd_i.op;
      cmd_start_q <= (AddrW + 1)'(cmd_i.addr);
      cmd_end_q   <= (AddrW + 1)'(cmd_i.addr) +
                     ((cmd_i.op == STATE_OP_INIT) ? (AddrW + 1)'(cmd_i.count) : (AddrW + 1)'(1));
      cmd_data_q  <= cmd_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow store, unknown after reset
  // ---------------------------------------------------------------------------

  logic [StateRows-1:0] known_q;
  logic [StateRows-1:0] poison_q;
  fp32_t                value_q   [StateRows];
  logic                 rate_stepped;
  logic                 fence_end;

  assign rate_stepped = stepped[AgeRate] && rate_o.valid;
  assign fence_end    = done_o.valid && busy_q && (cmd_op_q != STATE_OP_READ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q  <= '0;
      poison_q <= '0;
    end else begin
      if (rate_stepped) begin
        known_q[word[AgeRate]]  <= 1'b1;
        poison_q[word[AgeRate]] <= (rate_o.side.status == ST_POISON);
      end
      if (fence_end) begin
        for (int unsigned row = 0; row < StateRows; row++) begin
          if (((AddrW + 1)'(row) >= cmd_start_q) && ((AddrW + 1)'(row) < cmd_end_q)) begin
            known_q[row]  <= 1'b1;
            poison_q[row] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rate_stepped) begin
      value_q[word[AgeRate]] <= rate_o.m;
    end
    if (fence_end) begin
      for (int unsigned row = 0; row < StateRows; row++) begin
        if (((AddrW + 1)'(row) >= cmd_start_q) && ((AddrW + 1)'(row) < cmd_end_q)) begin
          value_q[row] <= cmd_data_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Values of the word of a READ from its access cycle to its end
  // ---------------------------------------------------------------------------

  // A READ takes the store in one cycle of its own, so it returns one of the
  // values that the shadow gives its word while the READ runs. The last
  // three are kept, newest first, because updates change a word at most once
  // a frame and a READ ends within eight cycles.
  localparam int unsigned ReadValues = 3;

  typedef logic [$clog2(ReadValues+1)-1:0] read_count_t;

  logic        read_cmd;
  logic        read_busy;
  logic        read_end;
  logic        read_step;
  word_t       read_word;
  word_t       read_word_q;
  read_count_t read_count;
  read_count_t read_count_q;
  logic        read_known   [ReadValues];
  logic        read_poison  [ReadValues];
  fp32_t       read_value   [ReadValues];
  logic        read_known_q [ReadValues];
  logic        read_poison_q[ReadValues];
  fp32_t       read_value_q [ReadValues];

  assign read_cmd  = cmd_i.valid && (cmd_i.op == STATE_OP_READ);
  assign read_busy = busy_q && (cmd_op_q == STATE_OP_READ);
  assign read_end  = read_busy && done_o.valid;
  assign read_word = read_cmd ? word_t'(cmd_i.addr) : read_word_q;
  assign read_step = (read_cmd || (read_busy && !read_end)) && rate_stepped &&
                     (word[AgeRate] == read_word);

  // Take the shadow of the word in the access cycle, or the value of a fence
  // that ends in it
  always_comb begin
    read_count = read_count_q;
    for (int index = 0; index < ReadValues; index++) begin
      read_known[index]  = read_known_q[index];
      read_poison[index] = read_poison_q[index];
      read_value[index]  = read_value_q[index];
    end
    if (read_cmd && fence_end && ((AddrW + 1)'(read_word) >= cmd_start_q) &&
        ((AddrW + 1)'(read_word) < cmd_end_q)) begin
      read_count     = read_count_t'(1);
      read_known[0]  = 1'b1;
      read_poison[0] = 1'b0;
      read_value[0]  = cmd_data_q;
    end else if (read_cmd) begin
      read_count     = read_count_t'(1);
      read_known[0]  = known_q[read_word];
      read_poison[0] = poison_q[read_word];
      read_value[0]  = value_q[read_word];
    end
  end

  // Shift in each new value of the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
    end else if (read_cmd || (read_busy && !read_end)) begin
      read_count_q <= read_count + read_count_t'(read_step && (32'(read_count) < ReadValues));
    end else begin
      read_count_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_step) begin
      read_known_q[0]  <= 1'b1;
      read_poison_q[0] <= (rate_o.side.status == ST_POISON);
      read_value_q[0]  <= rate_o.m;
      for (int index = 1; index < ReadValues; index++) begin
        read_known_q[index]  <= read_known[index-1];
        read_poison_q[index] <= read_poison[index-1];
        read_value_q[index]  <= read_value[index-1];
      end
    end else begin
      for (int index = 0; index < ReadValues; index++) begin
        read_known_q[index]  <= read_known[index];
        read_poison_q[index] <= read_poison[index];
        read_value_q[index]  <= read_value[index];
      end
    end
    if (read_cmd) begin
      read_word_q <= read_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  word_t pick_word;
  logic  pick_checked;
  logic  poison_seen;
  logic  value_seen;

  assign pick_word    = word[AgePick];
  assign pick_checked = stepped[AgePick] && known_q[pick_word];

  // A word read from the store that reads uncorrectable while the shadow is
  // clean took a fault at rest, which the testbench makes through the
  // backdoor or the fault proof through its store model. The proof without
  // faults sets StoreFaults to 0.
  always_comb begin
    if (poison_q[pick_word]) begin
      poison_seen = pick_poisoned_q;
    end else begin
      poison_seen = !pick_poisoned_q || (StoreFaults && quiet_q[AgePick]);
    end
    value_seen = pick_poisoned_q || poison_q[pick_word] || (pick_m_q == value_q[pick_word]);
  end

  // A READ of a word never written since reset may return anything, a
  // poisoned value reads uncorrectable, and a clean one its value, or
  // uncorrectable after a fault at rest
  logic read_seen;

  always_comb begin
    read_seen = 1'b0;
    for (int index = 0; index < ReadValues; index++) begin
      if (32'(index) < 32'(read_count_q)) begin
        if (!read_known_q[index]) begin
          read_seen = 1'b1;
        end else if (read_poison_q[index]) begin
          read_seen = read_seen || done_o.uncorrectable;
        end else if (done_o.uncorrectable) begin
          read_seen = read_seen || StoreFaults;
        end else begin
          read_seen = read_seen || (done_o.rdata == read_value_q[index]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // Every update sees the value and the poison bit of the last update of its
  // word or of the last fence that wrote it
  `BZT_RULE(AdaStatePoisonSeen, !pick_checked || poison_seen)
  `BZT_RULE(AdaStateValueSeen, !pick_checked || value_seen)

  // A READ returns the value of its word after the steps of a prefix of the
  // updates admitted before it
  `BZT_RULE(AdaStateReadSeen, !read_end || read_seen)

  // Environment: one update a frame, no stepped update whose read meets the
  // write of an earlier one on the port, and no stepped update admitted
  // behind a fence
  `BZT_RULE(AdaStateAdmitSpacing, !admit_i.valid || !(|valid[FrameCycles:2]))
  `BZT_RULE(AdaStatePortSpacing, !admit_stepped || !stepped[WriteAfterRead+1])
  `BZT_RULE(AdaStateFenceRespected, !admit_stepped || !fence_prev_q)
  `BZT_RULE(AdaStateCmdWhenFree, !cmd_i.valid || !busy_q || done_o.valid)
  `BZT_RULE(AdaStateAddrInStore, !admit_stepped || (32'(admit_i.addr) < StateRows))

endmodule

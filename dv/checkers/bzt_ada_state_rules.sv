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
  // backdoor. The proofs set StoreFaults to 0.
  always_comb begin
    if (poison_q[pick_word]) begin
      poison_seen = pick_poisoned_q;
    end else begin
      poison_seen = !pick_poisoned_q || (StoreFaults && quiet_q[AgePick]);
    end
    value_seen = pick_poisoned_q || poison_q[pick_word] || (pick_m_q == value_q[pick_word]);
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // Every update sees the value and the poison bit of the last update of its
  // word or of the last fence that wrote it
  `BZT_RULE(AdaStatePoisonSeen, !pick_checked || poison_seen)
  `BZT_RULE(AdaStateValueSeen, !pick_checked || value_seen)

  // Environment: one update a frame, no stepped update whose read meets the
  // write of an earlier one on the port, and no stepped update admitted
  // behind a fence
  `BZT_RULE(AdaStateAdmitSpacing, !admit_i.valid || !(|valid[FrameCycles:2]))
  `BZT_RULE(AdaStatePortSpacing, !admit_stepped || !stepped[WriteAfterRead+1])
  `BZT_RULE(AdaStateFenceRespected, !admit_stepped || !fence_prev_q)
  `BZT_RULE(AdaStateCmdWhenFree, !cmd_i.valid || !busy_q || done_o.valid)
  `BZT_RULE(AdaStateAddrInStore, !admit_stepped || (32'(admit_i.addr) < StateRows))

endmodule

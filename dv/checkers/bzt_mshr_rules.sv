// MSHR rules

module bzt_mshr_rules
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter int unsigned HeldLimit = 50000,
    parameter int unsigned EnvLatency = 0,
    parameter int unsigned EnvStall = 0,
    parameter int unsigned RetireBound = 0,
    parameter bit FullCheck = 1'b0,
    parameter int unsigned FifoDepth = 8
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input tenant_cfg_t   [  NumTenants-1:0] tenant_cfg_i,
    input mshr_reserve_t                    reserve_i,
    input slot_t                            slot_i,
    input mshr_match_t                      match_o,
    input mshr_cmd_t                        cmd_i,
    input retire_t                          retire_o,
    input fill_req_t                        fill_req_o,
    input logic                             fill_ready_i,
    input write_done_t                      write_done_i,
    input logic          [    NumMshrs-1:0] valid_q,
    input logic          [    NumMshrs-1:0] open_q,
    input key_t          [    NumMshrs-1:0] key_q,
    input logic          [    NumMshrs-1:0] retired_q,
    input logic                             free_valid_q,
    input mshr_id_t                         free_id_o,

    input tenant_t       [    NumMshrs-1:0] tenant_q,
    input logic [NumTenants-1:0][$clog2(NumMshrs+1)-1:0] quota_count,

    input logic          [    NumMshrs-1:0] fill_wait,
    input logic          [    NumMshrs-1:0] fill_from_wb,
    input trk_id_t       [    NumMshrs-1:0] fill_trk,
    input acc_in_t                          acc_o,
    input logic                             acc_ready_i,
    input acc_out_t                         acc_i,
    input logic          [    NumMshrs-1:0] pending,
    input logic          [    NumMshrs-1:0] hold_q,
    input logic          [    NumMshrs-1:0] busy,
    input logic                             select_valid,
    input logic          [    NumMshrs-1:0] select_onehot,
    input logic                             pop,
    input logic [$clog2(FifoDepth)-1:0]     fifo_read,
    input logic [$clog2(FifoDepth)-1:0]     fifo_write,
    input logic [$clog2(FifoDepth):0]       fifo_count
);

  `include "bzt_rules.svh"

  localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1;
  localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned CountW = $clog2(NumMshrs + 1) + 1;
  localparam int unsigned DoneWindow = 3;

  typedef logic [IdW-1:0] id_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;
  typedef logic [CountW-1:0] count_t;

  logic alloc;
  logic merge;
  logic release_cmd;
  id_t  cmd_id;
  logic taken;
  id_t  taken_id;

  assign alloc       = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_ALLOC);
  assign merge       = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_MERGE);
  assign release_cmd = cmd_i.valid && (cmd_i.cmd == MSHR_CMD_RELEASE);
  assign cmd_id      = id_t'(cmd_i.mshr_id);
  assign taken       = slot_i.valid && retire_o.valid;
  assign taken_id    = id_t'(retire_o.mshr_id);

  // ---------------------------------------------------------------------------
  // Key match as the slot saw the entries
  // ---------------------------------------------------------------------------

  logic match_expect_q;
  id_t  match_id_q;
  logic match_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_expect_q <= 1'b0;
      match_id_q     <= '0;
      match_check_q  <= 1'b0;
    end else begin
      match_check_q  <= slot_i.valid && slot_i.req_valid;
      match_expect_q <= 1'b0;
      if (slot_i.valid && slot_i.req_valid) begin
        for (int entry = 0; entry < NumMshrs; entry++) begin
          if (valid_q[entry] && open_q[entry] && (key_q[entry] == slot_i.issue.key) &&
              !(taken && (taken_id == id_t'(entry)))) begin
            match_expect_q <= 1'b1;
            match_id_q     <= id_t'(entry);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations and entries per tenant
  // ---------------------------------------------------------------------------

  count_t [NumTenants-1:0] reserved_q;
  count_t [NumTenants-1:0] entries;
  count_t [NumTenants-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        reserved_q[tenant] <= reserved_q[tenant] +
            count_t'(reserve_i.valid && (reserve_i.tenant == tenant_t'(tenant))) -
            count_t'(cmd_i.valid && (cmd_i.tenant == tenant_t'(tenant)));
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      entries[tenant] = '0;
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (valid_q[entry] && (tenant_q[entry] == tenant_t'(tenant))) begin
          entries[tenant] = entries[tenant] + 1'b1;
        end
      end
      held[tenant] = entries[tenant] + reserved_q[tenant];
    end
  end

  // ---------------------------------------------------------------------------
  // Writes that a fill waits for
  // ---------------------------------------------------------------------------

  // A write named at the decision was pending when the slot probed it. Its
  // completion may come in any cycle from the probe to the allocation.
  logic [DoneWindow-1:0] done_valid_q;
  trk_id_t [DoneWindow-1:0] done_trk_q;
  logic [DoneWindow-1:0] done_error_q;
  logic early_done;
  logic early_error;
  logic [NumMshrs-1:0] awaiting_q;
  logic [NumMshrs-1:0] failed_q;
  trk_id_t [NumMshrs-1:0] await_trk_q;

  always_comb begin
    early_done  = write_done_i.valid && (write_done_i.trk_id == cmd_i.wait_trk);
    early_error = early_done && write_done_i.error;
    for (int age = 0; age < DoneWindow; age++) begin
      if (done_valid_q[age] && (done_trk_q[age] == cmd_i.wait_trk)) begin
        early_done  = 1'b1;
        early_error = early_error || done_error_q[age];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_trk_q   <= '0;
      done_error_q <= '0;
      awaiting_q   <= '0;
      failed_q     <= '0;
      await_trk_q  <= '0;
    end else begin
      done_valid_q <= {done_valid_q[DoneWindow-2:0], write_done_i.valid};
      done_trk_q   <= {done_trk_q[DoneWindow-2:0], write_done_i.trk_id};
      done_error_q <= {done_error_q[DoneWindow-2:0], write_done_i.error};
      if (write_done_i.valid) begin
        for (int entry = 0; entry < NumMshrs; entry++) begin
          if (awaiting_q[entry] && (await_trk_q[entry] == write_done_i.trk_id)) begin
            awaiting_q[entry] <= 1'b0;
            if (write_done_i.error) failed_q[entry] <= 1'b1;
          end
        end
      end
      if (alloc) begin
        awaiting_q[cmd_id]  <= cmd_i.wait_write && !early_done;
        failed_q[cmd_id]    <= cmd_i.wait_write && early_error;
        await_trk_q[cmd_id] <= cmd_i.wait_trk;
      end
    end
  end

  // Check that the record agrees with the fill's own wait, except for a copy
  // from a write-back entry, which never waits
  logic [NumMshrs-1:0] wait_agrees;

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      wait_agrees[entry] = !valid_q[entry] || fill_from_wb[entry] ||
                           ((awaiting_q[entry] == fill_wait[entry]) &&
                            (!awaiting_q[entry] || (await_trk_q[entry] == fill_trk[entry])));
    end
  end

  // ---------------------------------------------------------------------------
  // Update beats in gradacc
  // ---------------------------------------------------------------------------

  // Follow each update beat sent to gradacc until its result returns
  logic     [AccLatency-1:0] acc_valid_q;
  mshr_id_t [AccLatency-1:0] acc_entry_q;
  beat_t    [AccLatency-1:0] acc_beat_q;
  rid_t     [AccLatency-1:0] acc_rid_q;
  logic                      result_in;
  logic                      result_as_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= '0;
      acc_entry_q <= '0;
      acc_beat_q  <= '0;
      acc_rid_q   <= '0;
    end else begin
      acc_valid_q <= {acc_valid_q[AccLatency-2:0],
                      acc_o.valid && acc_ready_i && (acc_o.src == ACC_SRC_MSHR)};
      acc_entry_q <= {acc_entry_q[AccLatency-2:0], acc_o.mshr_id};
      acc_beat_q  <= {acc_beat_q[AccLatency-2:0], acc_o.beat};
      acc_rid_q   <= {acc_rid_q[AccLatency-2:0], acc_o.rid};
    end
  end

  assign result_in = acc_i.valid && (acc_i.src == ACC_SRC_MSHR);
  assign result_as_sent = (result_in == acc_valid_q[AccLatency-1]) &&
                          (!result_in || ((acc_i.mshr_id == acc_entry_q[AccLatency-1]) &&
                                          (acc_i.beat == acc_beat_q[AccLatency-1]) &&
                                          (acc_i.rid == acc_rid_q[AccLatency-1])));

  // ---------------------------------------------------------------------------
  // Cycles each entry has been held
  // ---------------------------------------------------------------------------

  // Bound the hold by the environment's latency L and stall K when L is
  // given, by RetireBound if it is set and otherwise by the derived terms.
  localparam int unsigned ReplayTime = NumRespRows * (4 * (EnvStall + 1) + 3);
  localparam int unsigned RetireTime = NumMshrs * (4 + EnvStall) + 3;
  localparam int unsigned CopyTime = 4 * (EnvStall + 1) * NumMshrs;
  localparam int unsigned WriteWait = EnvLatency + EnvStall;
  localparam int unsigned ClosedWait = ReplayTime + CopyTime;
  localparam int unsigned PlanBound = ((WriteWait > ClosedWait) ? WriteWait : ClosedWait) +
                                      EnvStall + 1 + EnvLatency +
                                      ((ReplayTime > RetireTime) ? ReplayTime : RetireTime) +
                                      CopyTime + 2;
  localparam int unsigned Limit = (EnvLatency == 0) ? HeldLimit :
                                  (RetireBound != 0) ? RetireBound : PlanBound;

  logic [NumMshrs-1:0] alloc_onehot;
  logic                held_in_limit;

  always_comb begin
    alloc_onehot = '0;
    if (alloc) alloc_onehot[cmd_id] = 1'b1;
  end

  bzt_held_limit #(
      .Entries(NumMshrs),
      .Limit  (Limit)
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (alloc_onehot),
      .held_i    (valid_q),
      .in_limit_o(held_in_limit)
  );

  // ---------------------------------------------------------------------------
  // Allocation order of the entries of one key
  // ---------------------------------------------------------------------------

  // Record at each allocation the entries then valid, which are older
  logic [NumMshrs-1:0][NumMshrs-1:0] older_q;
  logic [NumMshrs-1:0][NumMshrs-1:0] older_of_key;
  logic [NumMshrs-1:0] older_busy;
  logic order_consistent;
  logic newer_held;
  logic pop_in_key_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc) begin
      for (int entry = 0; entry < NumMshrs; entry++) older_q[entry][cmd_id] <= 1'b0;
      older_q[cmd_id] <= valid_q;
    end
  end

  always_comb begin
    order_consistent = 1'b1;
    newer_held       = 1'b1;
    pop_in_key_order = 1'b1;
    for (int newer = 0; newer < NumMshrs; newer++) begin
      older_busy[newer] = 1'b0;
      for (int older = 0; older < NumMshrs; older++) begin
        older_of_key[newer][older] = valid_q[newer] && valid_q[older] && older_q[newer][older] &&
                                     (key_q[newer] == key_q[older]);
        if (older_of_key[newer][older] && busy[older]) older_busy[newer] = 1'b1;
        if (valid_q[newer] && valid_q[older] && older_q[newer][older] && older_q[older][newer]) begin
          order_consistent = 1'b0;
        end
        if (older_of_key[newer][older] && !hold_q[newer]) newer_held = 1'b0;
      end
      if (older_q[newer][newer]) order_consistent = 1'b0;
      if (pop && select_onehot[newer] && older_busy[newer]) pop_in_key_order = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  logic one_open_per_key;
  logic alloc_key_free;
  logic alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= alloc;
    end
  end

  logic read_clear;
  logic reserve_in_cap;
  id_t  read_id;
  quota_cfg_t reserve_quota;

  // Compare keys only where they can have changed: a key is opened only by
  // an allocation, which keeps the simulator fast. The proofs set FullCheck
  // and compare in every cycle, because an induction step starts from any
  // state.
  always_comb begin
    one_open_per_key = 1'b1;
    alloc_key_free   = 1'b1;
    if (alloc) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (valid_q[entry] && open_q[entry] && (key_q[entry] == cmd_i.key)) alloc_key_free = 1'b0;
      end
    end
    if (FullCheck || alloc_q) begin
      for (int first = 0; first < NumMshrs; first++) begin
        for (int second = first + 1; second < NumMshrs; second++) begin
          if (valid_q[first] && open_q[first] && valid_q[second] && open_q[second] &&
              (key_q[first] == key_q[second])) begin
            one_open_per_key = 1'b0;
          end
        end
      end
    end
    read_id    = id_t'(fill_req_o.mshr_id);
    read_clear = !awaiting_q[read_id] && !failed_q[read_id];
    reserve_quota = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (reserve_i.tenant == tenant_t'(tenant)) reserve_quota = tenant_cfg_i[tenant].mshr_quota;
    end
    reserve_in_cap = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if ((reserve_i.tenant == tenant_t'(tenant)) &&
          ((held[tenant] < count_t'(reserve_quota.cap)) ||
           (held[tenant] < count_t'(reserve_quota.min)))) begin
        reserve_in_cap = 1'b1;
      end
    end
  end

  // Check that every entry belongs to a tenant of the block, that the quota
  // counts each tenant's entries and reservations, and that they fit the pool
  logic tenants_in_range;
  logic quota_agrees;
  logic held_in_pool;
  logic [CountW+1:0] held_sum;

  always_comb begin
    tenants_in_range = 1'b1;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (valid_q[entry] && (32'(tenant_q[entry]) >= NumTenants)) tenants_in_range = 1'b0;
    end
    quota_agrees = 1'b1;
    held_in_pool = 1'b1;
    held_sum     = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (count_t'(quota_count[tenant]) != held[tenant]) quota_agrees = 1'b0;
      if (32'(reserved_q[tenant]) > NumMshrs) held_in_pool = 1'b0;
      held_sum = held_sum + (CountW+2)'(held[tenant]);
    end
    if (32'(held_sum) > NumMshrs) held_in_pool = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  `BZT_RULE(MshrOneOpenPerKey, one_open_per_key)
  `BZT_RULE(MshrMatchTruthful, !match_check_q ||
                               ((match_o.hit == match_expect_q) &&
                                (!match_o.hit || (id_t'(match_o.mshr_id) == match_id_q))))
  `BZT_RULE(MshrAllocNoOpenOfKey, !alloc || alloc_key_free)
  `BZT_RULE(MshrMergeIntoOpen, !merge || (valid_q[cmd_id] && open_q[cmd_id] &&
                                          (key_q[cmd_id] == cmd_i.key)))
  `BZT_RULE(MshrReserveWithinCap, !reserve_i.valid || reserve_in_cap)
  `BZT_RULE(MshrHeldInLimit, held_in_limit)
  `BZT_RULE(MshrNoReadBeforeWriteDone, !(fill_req_o.valid && fill_ready_i) || read_clear)
  `BZT_RULE(MshrAnswersInKeyOrder, pop_in_key_order)

  // Invariants that make the rules inductive
  `BZT_RULE(MshrTenantInRange, tenants_in_range)
  `BZT_RULE(MshrQuotaCountsHeld, quota_agrees)
  `BZT_RULE(MshrHeldInPool, held_in_pool)
  `BZT_RULE(MshrOpenNotRetired, (valid_q & open_q & retired_q) == '0)
  `BZT_RULE(MshrOfferUnused, !free_valid_q || !valid_q[id_t'(free_id_o)])
  `BZT_RULE(MshrOfferWhileReserved, free_valid_q || (reserved_q == '0))
  `BZT_RULE(MshrWaitAgrees, wait_agrees == '1)
  `BZT_RULE(MshrResultAsSent, result_as_sent)
  `BZT_RULE(MshrWaitersValid, (pending & ~valid_q) == '0)
  `BZT_RULE(MshrOrderConsistent, order_consistent)
  `BZT_RULE(MshrNewerOfKeyHeld, newer_held)
  `BZT_RULE(MshrSelectedNotHeld, !select_valid || ((select_onehot & hold_q) == '0))
  `BZT_RULE(MshrReplayQueueCount, (32'(fifo_count) <= FifoDepth) &&
                                  (fifo_write == fifo_read + $clog2(FifoDepth)'(fifo_count)))

  // Keep the fields that no rule reads
  logic unused_inputs;
  assign unused_inputs = ^{release_cmd, trk_idx_t'(0)};

endmodule

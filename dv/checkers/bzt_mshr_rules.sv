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
    parameter int unsigned PoolSlots = 8,
    parameter int unsigned FifoDepth = 8,
    localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1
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

    input fill_beat_t                       fill_beat_i,
    input fwd_beat_t                        fwd_beat_i,
    input logic          [    NumMshrs-1:0] fill_wait,
    input logic          [    NumMshrs-1:0] fill_ar,
    input logic          [    NumMshrs-1:0] fill_error,
    input logic          [    NumMshrs-1:0] fill_from_wb,
    input trk_id_t       [    NumMshrs-1:0] fill_trk,
    input logic [NumMshrs-1:0][NumBanks-1:0] fill_settled,

    input acc_in_t                          acc_o,
    input logic                             acc_ready_i,
    input acc_out_t                         acc_i,
    input logic          [   PoolSlots-1:0] pool_valid,
    input mshr_id_t      [   PoolSlots-1:0] pool_id,
    input beat_t         [   PoolSlots-1:0] pool_beat,
    input logic [NumMshrs-1:0][NumBanks-1:0] scoreboard,
    input logic          [    NumBanks-1:0] chain_valid,
    input mshr_id_t      [    NumBanks-1:0] chain_entry,
    input rid_t          [    NumBanks-1:0] chain_rid,
    input logic          [   FifoDepth-1:0] fifo_update,
    input mshr_id_t      [   FifoDepth-1:0] fifo_entry,
    input beat_t         [   FifoDepth-1:0] fifo_beat,
    input rid_t          [   FifoDepth-1:0] fifo_rid,
    input logic [$clog2(FifoDepth)-1:0]     fifo_read,
    input logic [$clog2(FifoDepth)-1:0]     fifo_write,
    input logic [$clog2(FifoDepth):0]       fifo_count,
    input logic                             current_valid,
    input logic          [         IdW-1:0] current_entry,
    input logic                             next_valid,
    input logic          [         IdW-1:0] next_entry,
    input logic          [    NumMshrs-1:0] pending,
    input logic                             select_valid,
    input logic          [         IdW-1:0] select_entry,
    input logic          [    NumMshrs-1:0] hold_q,
    input rid_t                             current_rid,
    input logic          [    NumBanks-1:0] current_left,
    input rid_t                             next_rid,
    input logic          [    NumBanks-1:0] next_left,
    input rid_t          [    NumMshrs-1:0] head,
    input logic          [    NumMshrs-1:0] lead,
    input logic [NumMshrs-1:0][NumBanks-1:0] applied,
    input rid_t          [    NumMshrs-1:0] tail,
    input rid_t          [ NumRespRows-1:0] links,
    input logic          [   FifoDepth-1:0] fifo_last,
    input logic          [  AccLatency-1:0] acc_last,
    input logic          [    NumMshrs-1:0] lead_update,
    input logic          [ NumRespRows-1:0] row_update,
    input logic                             current_update,
    input logic                             next_update,
    input rsp_done_t     [             3:0] done_fifo,
    input logic          [             1:0] done_read,
    input logic          [             1:0] done_write,
    input logic          [             2:0] done_count
);

  `include "bzt_rules.svh"

  localparam int unsigned RowIdxW = (NumRespRows > 1) ? $clog2(NumRespRows) : 1;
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

  // ---------------------------------------------------------------------------
  // AR and beats of each entry's fill
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0]               sent_q;
  logic [NumMshrs-1:0][NumBanks-1:0] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q    <= '0;
      arrived_q <= '0;
    end else begin
      if (fill_req_o.valid && fill_ready_i) sent_q[id_t'(fill_req_o.mshr_id)] <= 1'b1;
      if (fill_beat_i.valid) arrived_q[id_t'(fill_beat_i.mshr_id)][fill_beat_i.beat] <= 1'b1;
      if (fwd_beat_i.valid) arrived_q[id_t'(fwd_beat_i.mshr_id)][fwd_beat_i.beat] <= 1'b1;
      if (alloc) begin
        sent_q[cmd_id]    <= 1'b0;
        arrived_q[cmd_id] <= '0;
      end
    end
  end

  // Place each valid entry in one stage of its fill: waiting for a write,
  // AR to pick, AR offered, AR sent, copy from a write-back entry, or failed
  // by its write before any AR
  logic [NumMshrs-1:0] requested;
  logic [NumMshrs-1:0] fill_stage_ok;
  logic [NumMshrs-1:0] wait_agrees;
  logic [NumMshrs-1:0] settled_arrived;
  logic [NumMshrs-1:0] closed_filled;
  logic [NumMshrs-1:0] freed_filled;

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      requested[entry] = fill_req_o.valid && (id_t'(fill_req_o.mshr_id) == id_t'(entry));
      fill_stage_ok[entry] = 1'b1;
      if (fill_from_wb[entry] &&
          (fill_ar[entry] || fill_wait[entry] || sent_q[entry] || requested[entry])) begin
        fill_stage_ok[entry] = 1'b0;
      end
      if (fill_wait[entry] && !fill_ar[entry]) fill_stage_ok[entry] = 1'b0;
      if ((fill_ar[entry] || requested[entry]) &&
          (sent_q[entry] || fill_error[entry] || failed_q[entry] ||
           (fill_settled[entry] != '0) || (arrived_q[entry] != '0))) begin
        fill_stage_ok[entry] = 1'b0;
      end
      if (requested[entry] && (fill_ar[entry] || fill_wait[entry])) fill_stage_ok[entry] = 1'b0;
      if (sent_q[entry] && (fill_ar[entry] || fill_wait[entry] || failed_q[entry])) begin
        fill_stage_ok[entry] = 1'b0;
      end
      if (!fill_from_wb[entry] && !fill_ar[entry] && !requested[entry] && !sent_q[entry] &&
          (!fill_error[entry] || (fill_settled[entry] != '1) || fill_wait[entry] ||
           (arrived_q[entry] != '0) || !failed_q[entry])) begin
        fill_stage_ok[entry] = 1'b0;
      end
      if (!valid_q[entry]) fill_stage_ok[entry] = 1'b1;

      wait_agrees[entry] = !valid_q[entry] || fill_from_wb[entry] ||
                           ((awaiting_q[entry] == fill_wait[entry]) &&
                            (!awaiting_q[entry] || (await_trk_q[entry] == fill_trk[entry])));
      settled_arrived[entry] = !valid_q[entry] || !(sent_q[entry] || fill_from_wb[entry]) ||
                               ((fill_settled[entry] & ~arrived_q[entry]) == '0);
      closed_filled[entry] = !valid_q[entry] || open_q[entry] || (fill_settled[entry] == '1);
      freed_filled[entry] = valid_q[entry] || !(sent_q[entry] || fill_from_wb[entry]) ||
                            (arrived_q[entry] == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Update beats on their way to the fill buffer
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

  // List the update beats in the replay queue and in gradacc
  localparam int unsigned NumItems = FifoDepth + AccLatency;

  // Order the beats by age: gradacc's oldest stage first, the queue's head
  // after its newest stage
  function automatic int item_rank(int item);
    return (item < FifoDepth) ? AccLatency + item : AccLatency - 1 - (item - FifoDepth);
  endfunction

  logic     [NumItems-1:0] item_valid;
  logic     [NumItems-1:0] any_valid;
  logic     [NumItems-1:0] any_last;
  id_t      [NumItems-1:0] item_entry;
  beat_t    [NumItems-1:0] item_beat;
  rid_t     [NumItems-1:0] item_rid;

  always_comb begin
    for (int age = 0; age < FifoDepth; age++) begin
      logic [$clog2(FifoDepth)-1:0] slot;
      slot = fifo_read + $clog2(FifoDepth)'(age);
      any_valid[age]  = ($clog2(FifoDepth) + 1)'(age) < fifo_count;
      any_last[age]   = fifo_last[slot];
      item_valid[age] = any_valid[age] && fifo_update[slot];
      item_entry[age] = id_t'(fifo_entry[slot]);
      item_beat[age]  = fifo_beat[slot];
      item_rid[age]   = fifo_rid[slot];
    end
    for (int stage = 0; stage < AccLatency; stage++) begin
      item_valid[FifoDepth+stage] = acc_valid_q[stage];
      any_valid[FifoDepth+stage]  = acc_valid_q[stage];
      any_last[FifoDepth+stage]   = acc_last[stage];
      item_entry[FifoDepth+stage] = id_t'(acc_entry_q[stage]);
      item_beat[FifoDepth+stage]  = acc_beat_q[stage];
      item_rid[FifoDepth+stage]   = acc_rid_q[stage];
    end
  end

  // Every update beat and every pooled write names a valid entry and a beat
  // that has arrived, and holds the entry by its scoreboard or, for a raw
  // beat, by its unsettled bank. Two update beats of one entry and bank
  // belong to different waiters and the chain names the newer, so that the
  // older is not written. A pooled write has no other write of its entry
  // and bank.
  logic [NumItems-1:0]  item_held;
  logic [NumItems-1:0]  item_alone;
  logic [NumBanks-1:0]  chain_held;
  logic [PoolSlots-1:0] pool_held;
  logic                 stages_ready;
  logic [NumMshrs-1:0]  fill_ready;
  logic                 select_ready;
  logic                 ids_in_range;
  logic [NumItems-1:0]  item_of_waiter;
  logic [NumMshrs-1:0][NumRespRows-1:0] member;
  logic [NumRespRows-1:0] listed;
  logic                 lists_ok;
  logic                 rows_apart;
  logic                 lead_lookup_ok;

  always_comb begin
    for (int item = 0; item < NumItems; item++) begin
      item_held[item] = !item_valid[item] ||
                        (valid_q[item_entry[item]] &&
                         arrived_q[item_entry[item]][item_beat[item]] &&
                         scoreboard[item_entry[item]][item_beat[item]]);
      item_alone[item] = 1'b1;
      for (int other = 0; other < NumItems; other++) begin
        if (item_valid[item] && item_valid[other] && (item_rank(item) < item_rank(other)) &&
            (item_entry[item] == item_entry[other]) && (item_beat[item] == item_beat[other]) &&
            (!chain_valid[item_beat[item]] ||
             (id_t'(chain_entry[item_beat[item]]) != item_entry[item]) ||
             (chain_rid[item_beat[item]] == item_rid[item]) ||
             (item_rid[item] == item_rid[other]))) begin
          item_alone[item] = 1'b0;
        end
      end
    end
    for (int beat = 0; beat < NumBanks; beat++) begin
      chain_held[beat] = !chain_valid[beat];
      for (int item = 0; item < NumItems; item++) begin
        if (item_valid[item] && (item_entry[item] == id_t'(chain_entry[beat])) &&
            (item_beat[item] == beat_t'(beat)) && (item_rid[item] == chain_rid[beat])) begin
          chain_held[beat] = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < PoolSlots; slot++) begin
      pool_held[slot] = !pool_valid[slot] ||
                        (valid_q[id_t'(pool_id[slot])] &&
                         arrived_q[id_t'(pool_id[slot])][pool_beat[slot]] &&
                         (scoreboard[id_t'(pool_id[slot])][pool_beat[slot]] ||
                          !fill_settled[id_t'(pool_id[slot])][pool_beat[slot]]));
      for (int other = 0; other < PoolSlots; other++) begin
        if (pool_valid[slot] && pool_valid[other] && (other != slot) &&
            (pool_id[slot] == pool_id[other]) && (pool_beat[slot] == pool_beat[other])) begin
          pool_held[slot] = 1'b0;
        end
      end
      for (int item = 0; item < NumItems; item++) begin
        if (pool_valid[slot] && item_valid[item] && (id_t'(pool_id[slot]) == item_entry[item]) &&
            (pool_beat[slot] == item_beat[item])) begin
          pool_held[slot] = 1'b0;
        end
      end
    end
    // Keep the upper bits of entry and row ids clear, because the replay
    // compares them whole
    ids_in_range = 1'b1;
    for (int age = 0; age < FifoDepth; age++) begin
      logic [$clog2(FifoDepth)-1:0] slot;
      slot = fifo_read + $clog2(FifoDepth)'(age);
      if ((($clog2(FifoDepth) + 1)'(age) < fifo_count) &&
          ((32'(fifo_entry[slot]) >= NumMshrs) || (32'(fifo_rid[slot]) >= NumRespRows))) begin
        ids_in_range = 1'b0;
      end
    end
    for (int stage = 0; stage < AccLatency; stage++) begin
      if (acc_valid_q[stage] &&
          ((32'(acc_entry_q[stage]) >= NumMshrs) || (32'(acc_rid_q[stage]) >= NumRespRows))) begin
        ids_in_range = 1'b0;
      end
    end
    for (int beat = 0; beat < NumBanks; beat++) begin
      if (chain_valid[beat] &&
          ((32'(chain_entry[beat]) >= NumMshrs) || (32'(chain_rid[beat]) >= NumRespRows))) begin
        ids_in_range = 1'b0;
      end
    end
    for (int slot = 0; slot < PoolSlots; slot++) begin
      if (pool_valid[slot] && (32'(pool_id[slot]) >= NumMshrs)) ids_in_range = 1'b0;
    end
    if (current_valid && (32'(current_rid) >= NumRespRows)) ids_in_range = 1'b0;
    if (next_valid && (32'(next_rid) >= NumRespRows)) ids_in_range = 1'b0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (pending[entry] &&
          ((32'(head[entry]) >= NumRespRows) || (32'(tail[entry]) >= NumRespRows))) begin
        ids_in_range = 1'b0;
      end
    end
    for (int row = 0; row < NumRespRows; row++) begin
      if (32'(links[row]) >= NumRespRows) ids_in_range = 1'b0;
    end

    for (int entry = 0; entry < NumMshrs; entry++) begin
      fill_ready[entry] = valid_q[entry] && !fill_error[entry] && (fill_settled[entry] == '1) &&
                          (arrived_q[entry] == '1);
    end
    select_ready = !select_valid ||
                   (valid_q[select_entry] && pending[select_entry] &&
                    (fill_ready[select_entry] ||
                     (fill_error[select_entry] && !hold_q[select_entry] &&
                      (scoreboard[select_entry] == '0))));
    // Walk each waiter list from its head to its tail
    member = '0;
    lists_ok = 1'b1;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      logic reached;
      rid_t row;
      reached = !pending[entry];
      row = head[entry];
      for (int hop = 0; hop < NumRespRows; hop++) begin
        if (!reached) begin
          for (int other = 0; other < NumMshrs; other++) begin
            if (member[other][RowIdxW'(row)]) lists_ok = 1'b0;
          end
          member[entry][RowIdxW'(row)] = 1'b1;
          if (row == tail[entry]) reached = 1'b1;
          else row = links[RowIdxW'(row)];
        end
      end
      if (!reached) lists_ok = 1'b0;
    end
    listed = '0;
    for (int entry = 0; entry < NumMshrs; entry++) listed = listed | member[entry];

    // Give every row one waiter: in a list, in the issue stages, with beats
    // in flight, or completed
    for (int item = 0; item < NumItems; item++) begin
      logic [RowIdxW-1:0] row;
      row = RowIdxW'(item_rid[item]);
      item_of_waiter[item] = 1'b1;
      if (any_valid[item]) begin
        if (listed[row] &&
            !(member[item_entry[item]][row] && (head[item_entry[item]] == item_rid[item]) &&
              lead[item_entry[item]] && applied[item_entry[item]][item_beat[item]] &&
              (item_valid[item] == lead_update[item_entry[item]]) && !any_last[item])) begin
          item_of_waiter[item] = 1'b0;
        end
        if (item_valid[item] && listed[row] && fill_settled[item_entry[item]][item_beat[item]]) begin
          item_of_waiter[item] = 1'b0;
        end
        if (current_valid && (item_rid[item] == current_rid) &&
            ((item_entry[item] != current_entry) || current_left[item_beat[item]] ||
             any_last[item] || (item_valid[item] != current_update))) begin
          item_of_waiter[item] = 1'b0;
        end
        if (next_valid && (item_rid[item] == next_rid) &&
            ((item_entry[item] != next_entry) || next_left[item_beat[item]] || any_last[item] ||
             (item_valid[item] != next_update))) begin
          item_of_waiter[item] = 1'b0;
        end
        for (int age = 0; age < 4; age++) begin
          if ((3'(age) < done_count) && (done_fifo[done_read + 2'(age)].rid == item_rid[item])) begin
            item_of_waiter[item] = 1'b0;
          end
        end
        // Beats of one row come from one waiter, each beat once, the last
        // beat newest. Gradacc holds older beats than the queue.
        for (int other = 0; other < NumItems; other++) begin
          if ((other != item) && any_valid[other] && (item_rid[other] == item_rid[item])) begin
            if ((item_entry[other] != item_entry[item]) || (item_valid[other] != item_valid[item]) ||
                (item_beat[other] == item_beat[item])) begin
              item_of_waiter[item] = 1'b0;
            end
            if (any_last[item] && (item_rank(other) > item_rank(item))) begin
              item_of_waiter[item] = 1'b0;
            end
          end
        end
      end
    end
    // A lookup's lead takes its beats in order and leaves the list with its
    // last one
    lead_lookup_ok = 1'b1;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (lead[entry] && (lead_update[entry] != row_update[RowIdxW'(head[entry])])) begin
        lead_lookup_ok = 1'b0;
      end
      if (lead[entry] && !lead_update[entry] && (applied[entry] != 4'b0000) &&
          (applied[entry] != 4'b0001) && (applied[entry] != 4'b0011) &&
          (applied[entry] != 4'b0111)) begin
        lead_lookup_ok = 1'b0;
      end
    end

    rows_apart = 1'b1;
    if (current_valid && listed[RowIdxW'(current_rid)]) rows_apart = 1'b0;
    if (next_valid && listed[RowIdxW'(next_rid)]) rows_apart = 1'b0;
    if (current_valid && next_valid && (current_rid == next_rid)) rows_apart = 1'b0;
    for (int age = 0; age < 4; age++) begin
      rid_t done_rid;
      done_rid = done_fifo[done_read + 2'(age)].rid;
      if (3'(age) < done_count) begin
        if (listed[RowIdxW'(done_rid)]) rows_apart = 1'b0;
        if (current_valid && (current_rid == done_rid)) rows_apart = 1'b0;
        if (next_valid && (next_rid == done_rid)) rows_apart = 1'b0;
        for (int other = age + 1; other < 4; other++) begin
          if ((3'(other) < done_count) && (done_fifo[done_read + 2'(other)].rid == done_rid)) begin
            rows_apart = 1'b0;
          end
        end
      end
    end

    stages_ready = (!current_valid || (valid_q[current_entry] && !fill_error[current_entry] &&
                                       (fill_settled[current_entry] == '1) &&
                                       (arrived_q[current_entry] == '1))) &&
                   (!next_valid || (valid_q[next_entry] && !fill_error[next_entry] &&
                                    (fill_settled[next_entry] == '1) &&
                                    (arrived_q[next_entry] == '1)));
  end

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

  // Invariants that make the rules inductive
  `BZT_RULE(MshrTenantInRange, tenants_in_range)
  `BZT_RULE(MshrQuotaCountsHeld, quota_agrees)
  `BZT_RULE(MshrHeldInPool, held_in_pool)
  `BZT_RULE(MshrOpenNotRetired, (valid_q & open_q & retired_q) == '0)
  `BZT_RULE(MshrOfferUnused, !free_valid_q || !valid_q[id_t'(free_id_o)])
  `BZT_RULE(MshrOfferWhileReserved, free_valid_q || (reserved_q == '0))
  `BZT_RULE(MshrFillReqValid, !fill_req_o.valid || (valid_q[id_t'(fill_req_o.mshr_id)] &&
                                                   !fill_from_wb[id_t'(fill_req_o.mshr_id)]))
  `BZT_RULE(MshrFillStage, fill_stage_ok == '1)
  `BZT_RULE(MshrWaitAgrees, wait_agrees == '1)
  `BZT_RULE(MshrSettledArrived, settled_arrived == '1)
  `BZT_RULE(MshrClosedFilled, closed_filled == '1)
  `BZT_RULE(MshrFreedFilled, freed_filled == '1)
  `BZT_RULE(MshrResultAsSent, result_as_sent)
  `BZT_RULE(MshrUpdateBeatHeld, item_held == '1)
  `BZT_RULE(MshrUpdateBeatAlone, item_alone == '1)
  `BZT_RULE(MshrChainHeld, chain_held == '1)
  `BZT_RULE(MshrPoolHeld, pool_held == '1)
  `BZT_RULE(MshrReplayStagesReady, stages_ready)
  `BZT_RULE(MshrSelectReady, select_ready)
  `BZT_RULE(MshrIdsInRange, ids_in_range)
  `BZT_RULE(MshrUpdateBeatOfWaiter, item_of_waiter == '1)
  `BZT_RULE(MshrWaiterListsWhole, lists_ok)
  `BZT_RULE(MshrLeadPending, (lead & ~pending) == '0)
  `BZT_RULE(MshrLeadLookupInOrder, lead_lookup_ok)
  `BZT_RULE(MshrDoneQueueCount, (done_count <= 3'd4) && (done_write == done_read + 2'(done_count)))
  `BZT_RULE(MshrWaiterRowsApart, rows_apart)
  `BZT_RULE(MshrReplayQueueCount, (32'(fifo_count) <= FifoDepth) &&
                                  (fifo_write == fifo_read + $clog2(FifoDepth)'(fifo_count)))
  `BZT_RULE(MshrWaitersValid, (pending & ~valid_q) == '0)

  // Keep the fields that no rule reads
  logic unused_inputs;
  assign unused_inputs = ^{release_cmd, trk_idx_t'(0)};

endmodule

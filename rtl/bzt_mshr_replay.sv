// MSHR waiter lists and replay

module bzt_mshr_replay
  import bzt_pkg::*;
#(
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter bit Training = 1'b1,
    parameter int unsigned PoolSlots = 8,
    localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1,
    localparam int unsigned RowIdxW = (NumRespRows > 1) ? $clog2(NumRespRows) : 1,
    localparam int unsigned PoolCountW = $clog2(PoolSlots + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Waiters from the command
    input  logic                        append_i,
    input  logic                        append_new_i,
    input  mshr_id_t                    append_id_i,
    input  rid_t                        append_rid_i,
    input  opcode_e                     append_opcode_i,
    // Entry state
    input  logic       [  NumMshrs-1:0] ready_i,
    input  logic       [  NumMshrs-1:0] failed_i,
    input  format_e    [  NumMshrs-1:0] format_i,
    input  tenant_t    [  NumMshrs-1:0] tenant_i,
    output logic       [  NumMshrs-1:0] busy_o,
    // R beats, taken into the queue for an allocating update
    input  fill_beat_t                  fill_beat_i,
    output logic                        fill_take_o,
    // Fill buffer
    output fill_rd_t                    rd_o,
    input  logic                        rd_grant_i,
    input  logic       [  NumBanks-1:0] rd_free_i,
    input  data_t                       rd_data_i,
    output fill_beat_t                  result_o,
    input  logic       [  NumBanks-1:0] wrote_i,
    input  mshr_id_t   [  NumBanks-1:0] wrote_id_i,
    input  logic       [PoolCountW-1:0] pool_free_i,
    // Egress and gradacc
    output rsp_beat_t                   rsp_beat_o,
    input  logic                        rsp_beat_ready_i,
    output pay_rd_t                     pay_rd_o,
    input  logic                        pay_rd_ready_i,
    input  data_t                       pay_data_i,
    output acc_in_t                     acc_o,
    input  logic                        acc_ready_i,
    input  acc_out_t                    acc_i,
    output rsp_done_t                   done_o
);

  `include "bzt_assert.svh"

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoIdxW = $clog2(FifoDepth);
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned DoneIdxW = $clog2(DoneDepth);
  localparam int unsigned InflightW = $clog2(FifoDepth + AccLatency + 2);
  localparam int unsigned StayPops = 8;
  localparam int unsigned StayW = $clog2(StayPops);

  // ---------------------------------------------------------------------------
  // Waiter lists
  // ---------------------------------------------------------------------------

  rid_t [NumRespRows-1:0] next_q;
  logic [NumRespRows-1:0] update_q;
  rid_t [NumMshrs-1:0] head_q, head_d;
  rid_t [NumMshrs-1:0] tail_q, tail_d;
  logic [NumMshrs-1:0] pending_q, pending_d;
  logic [NumMshrs-1:0] lead_q, lead_d;
  logic [NumMshrs-1:0] lead_update_q, lead_update_d;
  logic [NumMshrs-1:0][NumBanks-1:0] applied_q, applied_d;

  logic               append_update;
  logic [    IdW-1:0] append_entry;
  logic [RowIdxW-1:0] append_row;

  assign append_update = Training && (append_opcode_i == OP_UPDATE);
  assign append_entry  = IdW'(append_id_i);
  assign append_row    = RowIdxW'(append_rid_i);

  // Select an entry with waiters, then pop its head
  logic                select_valid_q;
  logic [     IdW-1:0] select_q;
  logic [     IdW-1:0] select_start_q;
  logic [   StayW-1:0] stay_q;
  logic                other_ready;
  logic [NumMshrs-1:0] eligible;
  logic [NumMshrs-1:0][NumBanks-1:0] scoreboard_q, scoreboard_d;
  logic                pick_valid;
  logic [     IdW-1:0] pick;
  logic                pop;
  logic                pop_failed;
  logic                pop_last;
  logic                pop_skip;
  rid_t                pop_rid;
  logic                done_room;
  logic                take;
  logic [     IdW-1:0] take_entry;
  logic [NumBanks-1:0] take_below;
  logic                take_update;
  logic                take_last;
  logic                unlink;
  logic                unlink_last;
  logic                select_queued;
  logic [NumMshrs-1:0] queued;

  // Waiter handed to the issue stage
  logic                next_valid_q;
  logic [     IdW-1:0] next_entry_q;
  rid_t                next_rid_q;
  logic                next_update_q;
  logic [NumBanks-1:0] next_left_q;
  logic                next_take;

  assign pop_failed = failed_i[select_q];
  assign pop_rid    = head_q[select_q];
  assign pop_last   = pop_rid == tail_q[select_q];
  // An allocating update that took every R beat on the way in needs no
  // replay and completes when it is popped, because fill_done has seen all
  // its results land
  assign pop_skip   = lead_q[select_q] && lead_update_q[select_q] && (applied_q[select_q] == '1);
  // Pop only into an empty hand-off register, which keeps the issue
  // handshake off the select path. A failed entry waits until none of its
  // beats is left in the queue, so egress sees its completion last.
  assign pop        = select_valid_q &&
                      ((pop_failed || pop_skip) ? (done_room && !(pop_failed && select_queued)) :
                                                  !next_valid_q);

  // A failed entry answers its waiters only once the beats its allocating
  // update took from R have left, so no payload read outlives its row
  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      eligible[entry] = pending_q[entry] &&
                        (ready_i[entry] || (failed_i[entry] && (scoreboard_q[entry] == '0)));
    end
    if (pop) eligible[select_q] = 1'b0;
  end

  // Find waiters of another tenant ready behind the selected entry
  always_comb begin
    other_ready = 1'b0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (eligible[entry] && (tenant_i[entry] != tenant_i[select_q])) other_ready = 1'b1;
    end
  end

  bzt_mshr_rr #(
      .Width(NumMshrs)
  ) u_select_rr (
      .req_i  (eligible),
      .start_i(select_start_q),
      .valid_o(pick_valid),
      .index_o(pick)
  );

  // Update heads, tails and links
  always_comb begin
    head_d    = head_q;
    tail_d    = tail_q;
    pending_d = pending_q;
    lead_d    = lead_q;
    lead_update_d = lead_update_q;
    applied_d = applied_q;

    if (pop) begin
      head_d[select_q] = next_q[RowIdxW'(pop_rid)];
      lead_d[select_q] = 1'b0;
      if (pop_last) pending_d[select_q] = 1'b0;
    end

    if (take) applied_d[take_entry][fill_beat_i.beat] = 1'b1;

    // Unlink an allocating lookup as its last beat is taken, because it
    // then completes from the queue and its response row may be reused
    if (unlink) begin
      head_d[take_entry] = next_q[RowIdxW'(head_q[take_entry])];
      lead_d[take_entry] = 1'b0;
      if (unlink_last) pending_d[take_entry] = 1'b0;
    end

    if (append_i) begin
      tail_d[append_entry] = append_rid_i;
      if (append_new_i || !pending_d[append_entry]) begin
        head_d[append_entry] = append_rid_i;
      end
      pending_d[append_entry] = 1'b1;
      if (append_new_i) begin
        lead_d[append_entry]        = 1'b1;
        lead_update_d[append_entry] = append_update;
        applied_d[append_entry] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      pending_q      <= '0;
      lead_q         <= '0;
      applied_q      <= '0;
      next_q         <= '0;
      select_valid_q <= 1'b0;
      select_q       <= '0;
      select_start_q <= '0;
      stay_q         <= '0;
    end else begin
      head_q    <= head_d;
      tail_q    <= tail_d;
      pending_q <= pending_d;
      lead_q    <= lead_d;
      applied_q <= applied_d;

      // Link a merge behind the current tail
      if (append_i) begin
        if (!append_new_i && pending_q[append_entry] &&
            !(pop && pop_last && (select_q == append_entry)) &&
            !(unlink && unlink_last && (take_entry == append_entry))) begin
          next_q[RowIdxW'(tail_q[append_entry])] <= append_rid_i;
        end
      end

      // Stay on an entry for up to StayPops waiters, so that its waiters
      // follow each other through the chain, then move round robin. Leave
      // after one waiter while another tenant has waiters ready, so that a
      // long merge list delays another tenant by one waiter per entry.
      if (pop && !pop_last && !other_ready && (stay_q != StayW'(StayPops - 1))) begin
        stay_q <= stay_q + 1'b1;
      end else if (!select_valid_q || pop) begin
        select_valid_q <= pick_valid;
        select_q       <= pick;
        stay_q         <= '0;
        if (pick_valid) select_start_q <= pick + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: one beat a cycle into the queue
  // ---------------------------------------------------------------------------

  logic                 current_valid_q;
  logic  [     IdW-1:0] current_entry_q;
  rid_t                 current_rid_q;
  logic                 current_update_q;
  logic  [NumBanks-1:0] current_left_q;
  logic  [NumBanks-1:0] current_left_d;
  logic  [NumBanks-1:0] current_order;
  logic  [NumBanks-1:0] current_forward;
  logic  [NumBanks-1:0] current_can;
  logic                 current_any;
  beat_t                current_beat;
  logic                 current_last;
  logic                 current_go;

  logic [InflightW-1:0] results_q, results_d;
  logic                     room;
  logic                     issue;
  logic                     issue_read;
  logic                     issue_forward;
  logic                     result_in;
  logic                     result_superseded;

  // Chain of the newest update of each beat index whose result has not left
  // gradacc, owned by one MSHR at a time
  logic     [ NumBanks-1:0] chain_valid_q;
  mshr_id_t [ NumBanks-1:0] chain_entry_q;
  rid_t     [ NumBanks-1:0] chain_rid_q;
  logic     [ NumBanks-1:0] chain_leaving;
  logic                     chain_claim;

  // Beat queue
  logic     [FifoDepth-1:0] fifo_update_q;
  mshr_id_t [FifoDepth-1:0] fifo_entry_q;
  rid_t     [FifoDepth-1:0] fifo_rid_q;
  beat_t    [FifoDepth-1:0] fifo_beat_q;
  logic     [FifoDepth-1:0] fifo_row_ok_q;
  logic     [FifoDepth-1:0] fifo_grad_ok_q;
  logic     [FifoDepth-1:0] fifo_need_pay_q;
  logic     [FifoDepth-1:0] fifo_last_q;
  logic     [FifoDepth-1:0] fifo_forward_q;
  rid_t     [FifoDepth-1:0] fifo_source_q;
  data_t                    fifo_row_q      [FifoDepth];
  data_t                    fifo_grad_q     [FifoDepth];
  logic     [ FifoIdxW-1:0] fifo_read_q;
  logic     [ FifoIdxW-1:0] fifo_write_q;
  logic     [   FifoIdxW:0] fifo_count_q;
  logic                     fifo_pop;
  logic     [FifoDepth-1:0] fifo_catch;

  // Row data of the read issued last cycle
  logic                     capture_q;
  logic     [ FifoIdxW-1:0] capture_slot_q;

  // Beat pushed this cycle, from R or from the issue stage
  logic                     push;
  mshr_id_t                 push_entry;
  rid_t                     push_rid;
  beat_t                    push_beat;
  logic                     push_update;
  logic                     push_last;

  // Hold reads while the queue is full
  assign room = fifo_count_q < (FifoIdxW + 1)'(FifoDepth);

  // Take an R beat of the allocating request into the queue. An update is
  // applied before the beat is first written, so the raw write is dropped. A
  // lookup takes its beats in order only and stops at the first beat it
  // misses, and the raw write still goes to the buffer for later waiters.
  always_comb begin
    for (int beat = 0; beat < NumBanks; beat++) take_below[beat] = beat < int'(fill_beat_i.beat);
  end

  assign take_entry  = IdW'(fill_beat_i.mshr_id);
  assign take_update = Training && lead_update_q[take_entry];
  assign take = fill_beat_i.valid && !fill_beat_i.error && room && lead_q[take_entry] &&
                !failed_i[take_entry] && (take_update || (applied_q[take_entry] == take_below));
  assign take_last = !take_update && (fill_beat_i.beat == beat_t'(NumBanks - 1));
  assign fill_take_o = take && take_update;

  // A lookup's taken beats go on to egress as they reach the queue head, so
  // a paused burst never stops the head. After a missed beat the lookup
  // replays the beats it did not take, or fails with zero data from egress.
  assign unlink = take && take_last;
  assign unlink_last = head_q[take_entry] == tail_q[take_entry];

  // Results leaving gradacc this cycle free their chain
  assign result_in = Training && acc_i.valid && (acc_i.src == ACC_SRC_MSHR);

  always_comb begin
    for (int beat = 0; beat < NumBanks; beat++) begin
      chain_leaving[beat] = result_in && chain_valid_q[beat] && (acc_i.beat == beat_t'(beat)) &&
                            (acc_i.mshr_id == chain_entry_q[beat]) &&
                            (acc_i.rid == chain_rid_q[beat]);
      current_forward[beat] = chain_valid_q[beat] && !chain_leaving[beat] &&
                              (chain_entry_q[beat] == mshr_id_t'(current_entry_q));
    end
  end

  // Read an update's beats in any order, taking a bank the buffer leaves free,
  // because a strict order wastes the cycle whenever that one bank is busy.
  // Lookups keep beat order for egress. A beat whose chain names this MSHR
  // takes the chain's result instead of reading.
  always_comb begin
    current_order = current_left_q & (~current_left_q + 1'b1);
    current_can   = (current_update_q ? current_left_q : current_order) &
                    (current_forward | (~scoreboard_q[current_entry_q] & rd_free_i));
    current_any = current_can != '0;
    current_beat = '0;
    for (int beat = NumBanks - 1; beat >= 0; beat--) begin
      if (current_can[beat]) current_beat = beat_t'(beat);
    end
    current_left_d = current_left_q;
    current_left_d[current_beat] = 1'b0;
    current_last = current_left_d == '0;
  end

  assign current_go = current_valid_q && room && !take && current_any;

  assign rd_o = '{
          valid: current_go && !current_forward[current_beat],
          mshr_id: mshr_id_t'(current_entry_q),
          beat: current_beat
      };
  assign issue_read = rd_o.valid && rd_grant_i;
  assign issue_forward = current_go && current_forward[current_beat];
  assign issue = issue_read || issue_forward;
  assign next_take = next_valid_q && (!current_valid_q || (issue && current_last));

  always_comb begin
    push        = issue || take;
    push_entry  = take ? fill_beat_i.mshr_id : mshr_id_t'(current_entry_q);
    push_rid    = take ? head_q[IdW'(fill_beat_i.mshr_id)] : current_rid_q;
    push_beat   = take ? fill_beat_i.beat : current_beat;
    push_update = take ? take_update : current_update_q;
    push_last   = take ? take_last : current_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q     <= 1'b0;
      next_entry_q     <= '0;
      next_rid_q       <= '0;
      next_left_q      <= '0;
      current_valid_q  <= 1'b0;
      current_entry_q  <= '0;
      current_rid_q    <= '0;
      current_left_q   <= '0;
    end else begin
      if (pop && !pop_failed && !pop_skip) begin
        next_valid_q  <= 1'b1;
        next_entry_q  <= select_q;
        next_rid_q    <= pop_rid;
        next_left_q   <= lead_q[select_q] ? ~applied_q[select_q] : '1;
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end

      if (next_take) begin
        current_valid_q  <= 1'b1;
        current_entry_q  <= next_entry_q;
        current_rid_q    <= next_rid_q;
        current_left_q   <= next_left_q;
      end else if (issue) begin
        current_valid_q <= !current_last;
        current_left_q  <= current_left_d;
      end
    end
  end

  // Track update results until they are written back. A result whose chain
  // has passed to a newer update of its MSHR is not written, so at most one
  // result of an MSHR and beat waits to be written.
  assign result_superseded = chain_valid_q[acc_i.beat] &&
                             (chain_entry_q[acc_i.beat] == acc_i.mshr_id) &&
                             (chain_rid_q[acc_i.beat] != acc_i.rid);
  assign chain_claim = issue && current_update_q &&
                       (!chain_valid_q[current_beat] || chain_leaving[current_beat] ||
                        (chain_entry_q[current_beat] == mshr_id_t'(current_entry_q)));

  always_comb begin
    scoreboard_d = scoreboard_q;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wrote_i[bank]) scoreboard_d[IdW'(wrote_id_i[bank])][bank] = 1'b0;
    end
    if (push && push_update) scoreboard_d[IdW'(push_entry)][push_beat] = 1'b1;

    results_d = results_q + InflightW'(push && push_update) - InflightW'(result_in);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q <= '0;
    end else begin
      results_q <= results_d;
    end
  end

  // Keep opcodes, the scoreboard and the chains only where updates exist
  if (Training) begin : g_update_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_q         <= '0;
        lead_update_q    <= '0;
        next_update_q    <= 1'b0;
        current_update_q <= 1'b0;
        fifo_update_q    <= '0;
        scoreboard_q     <= '0;
        chain_valid_q    <= '0;
        chain_entry_q    <= '0;
        chain_rid_q      <= '0;
      end else begin
        lead_update_q <= lead_update_d;
        scoreboard_q  <= scoreboard_d;
        if (append_i) begin
          update_q[append_row] <= append_update;
        end
        if (pop && !pop_failed && !pop_skip) begin
          next_update_q <= update_q[RowIdxW'(pop_rid)];
        end
        if (next_take) begin
          current_update_q <= next_update_q;
        end
        if (push) begin
          fifo_update_q[fifo_write_q] <= push_update;
        end
        for (int beat = 0; beat < NumBanks; beat++) begin
          if (chain_claim && (current_beat == beat_t'(beat))) begin
            chain_valid_q[beat] <= 1'b1;
            chain_entry_q[beat] <= mshr_id_t'(current_entry_q);
            chain_rid_q[beat]   <= current_rid_q;
          end else if (chain_leaving[beat]) begin
            chain_valid_q[beat] <= 1'b0;
          end
        end
      end
    end
  end else begin : g_no_update_state
    logic unused_update_state;

    assign update_q            = '0;
    assign lead_update_q       = '0;
    assign next_update_q       = 1'b0;
    assign current_update_q    = 1'b0;
    assign fifo_update_q       = '0;
    assign scoreboard_q        = '0;
    assign chain_valid_q       = '0;
    assign chain_entry_q       = '0;
    assign chain_rid_q         = '0;
    assign unused_update_state = ^{lead_update_d, scoreboard_d, append_update, append_row,
                                   next_update_q, push_update, chain_claim};
  end

  assign result_o = '{
          valid: result_in && !result_superseded,
          mshr_id: acc_i.mshr_id,
          beat: acc_i.beat,
          data: acc_i.data,
          error: 1'b0
      };

  // ---------------------------------------------------------------------------
  // Payload reads, oldest first
  // ---------------------------------------------------------------------------

  pay_rd_t                pay_q;
  logic    [FifoIdxW-1:0] pay_slot_q;
  logic                   pay_capture_q;
  logic    [FifoIdxW-1:0] pay_capture_slot_q;
  logic                   pay_free;
  logic                   backlog_valid;
  logic    [FifoIdxW-1:0] backlog_slot;
  logic                   push_pay;

  assign pay_free = !pay_q.valid || pay_rd_ready_i;
  assign push_pay = push && push_update;

  always_comb begin
    backlog_valid = 1'b0;
    backlog_slot  = '0;
    for (int age = FifoDepth - 1; age >= 0; age--) begin
      logic [FifoIdxW-1:0] slot;
      slot = fifo_read_q + FifoIdxW'(age);
      if ((FifoIdxW + 1)'(age) < fifo_count_q && fifo_need_pay_q[slot]) begin
        backlog_valid = 1'b1;
        backlog_slot  = slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill the queue and present its head
  // ---------------------------------------------------------------------------

  logic [  FifoIdxW-1:0] head;
  logic                  head_lookup;
  logic                  head_update;
  logic                  head_last;
  logic [AccLatency-1:0] acc_sent_q;
  logic [AccLatency-1:0] acc_last_q;
  logic                  acc_pool_ok;
  logic [ InflightW-1:0] acc_inflight;

  assign head = fifo_read_q;
  assign head_lookup = (fifo_count_q != '0) && !fifo_update_q[head] && fifo_row_ok_q[head];
  assign head_update = acc_pool_ok && Training && (fifo_count_q != '0) && fifo_update_q[head] &&
                       fifo_row_ok_q[head] && fifo_grad_ok_q[head];
  assign head_last = fifo_last_q[head];

  // Send an update beat only while the pool can take every result in
  // gradacc, this one and the two beats that cannot wait (R and forwarded).
  // The offer is checked again in every cycle, because R and forwarded beats
  // may fill the pool while gradacc serves dataarr.
  always_comb begin
    acc_inflight = '0;
    for (int stage = 0; stage < AccLatency; stage++) begin
      acc_inflight = acc_inflight + InflightW'(acc_sent_q[stage]);
    end
  end

  assign acc_pool_ok = (InflightW + 1)'(pool_free_i) > (InflightW + 1)'(acc_inflight) + 2;

  assign fifo_pop = (head_lookup && rsp_beat_ready_i) || (head_update && acc_ready_i);

  // Mark the entries with beats in the queue. An entry stays busy until its
  // beats have left, so its row is not copied into a way, and hit by a later
  // lookup, before an earlier waiter's last beat has reached egress.
  always_comb begin
    queued = '0;
    for (int age = 0; age < FifoDepth; age++) begin
      logic [FifoIdxW-1:0] slot;
      slot = fifo_read_q + FifoIdxW'(age);
      if ((FifoIdxW + 1)'(age) < fifo_count_q) queued[IdW'(fifo_entry_q[slot])] = 1'b1;
    end
  end

  assign select_queued = queued[select_q];

  // Catch the result named by a queued beat as it leaves gradacc
  always_comb begin
    for (int slot = 0; slot < FifoDepth; slot++) begin
      fifo_catch[slot] = result_in && fifo_forward_q[slot] && !fifo_row_ok_q[slot] &&
                         (fifo_entry_q[slot] == acc_i.mshr_id) &&
                         (fifo_source_q[slot] == acc_i.rid) && (fifo_beat_q[slot] == acc_i.beat);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_entry_q       <= '0;
      fifo_rid_q         <= '0;
      fifo_beat_q        <= '0;
      fifo_row_ok_q      <= '0;
      fifo_last_q        <= '0;
      fifo_read_q        <= '0;
      fifo_write_q       <= '0;
      fifo_count_q       <= '0;
      capture_q          <= 1'b0;
      capture_slot_q     <= '0;
    end else begin
      for (int slot = 0; slot < FifoDepth; slot++) begin
        if (fifo_catch[slot]) fifo_row_ok_q[slot] <= 1'b1;
      end

      if (push) begin
        fifo_entry_q[fifo_write_q]    <= push_entry;
        fifo_rid_q[fifo_write_q]      <= push_rid;
        fifo_beat_q[fifo_write_q]     <= push_beat;
        fifo_last_q[fifo_write_q]     <= push_last;
        fifo_row_ok_q[fifo_write_q]   <= take;
        fifo_write_q                  <= fifo_write_q + 1'b1;
      end
      fifo_read_q    <= fifo_read_q + FifoIdxW'(fifo_pop);
      fifo_count_q   <= fifo_count_q + (FifoIdxW + 1)'(push) - (FifoIdxW + 1)'(fifo_pop);

      // Row arrives one cycle after the read
      capture_q      <= issue_read;
      capture_slot_q <= fifo_write_q;
      if (capture_q) fifo_row_ok_q[capture_slot_q] <= 1'b1;
    end
  end

  // Data fields are qualified by the flags above
  always_ff @(posedge clk_i) begin
    if (take) fifo_row_q[fifo_write_q] <= fill_beat_i.data;
    for (int slot = 0; slot < FifoDepth; slot++) begin
      if (fifo_catch[slot]) fifo_row_q[slot] <= acc_i.data;
    end
    if (capture_q) fifo_row_q[capture_slot_q] <= rd_data_i;
  end

  // Read payloads, follow results and send beats to gradacc only where
  // updates exist
  if (Training) begin : g_update_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fifo_grad_ok_q     <= '0;
        fifo_need_pay_q    <= '0;
        fifo_forward_q     <= '0;
        fifo_source_q      <= '0;
        pay_q              <= '0;
        pay_slot_q         <= '0;
        pay_capture_q      <= 1'b0;
        pay_capture_slot_q <= '0;
      end else begin
        if (push) begin
          fifo_grad_ok_q[fifo_write_q]  <= !push_update;
          fifo_need_pay_q[fifo_write_q] <= push_pay && !(pay_free && !backlog_valid);
          fifo_forward_q[fifo_write_q]  <= issue_forward;
          fifo_source_q[fifo_write_q]   <= chain_rid_q[current_beat];
        end

        // Payload request: backlog first, else the beat pushed now
        if (pay_free) begin
          if (backlog_valid) begin
            pay_q <= '{
                valid: 1'b1,
                rid: fifo_rid_q[backlog_slot],
                beat: fifo_beat_q[backlog_slot]
            };
            pay_slot_q <= backlog_slot;
            fifo_need_pay_q[backlog_slot] <= 1'b0;
          end else if (push_pay) begin
            pay_q <= '{valid: 1'b1, rid: push_rid, beat: push_beat};
            pay_slot_q <= fifo_write_q;
          end else begin
            pay_q.valid <= 1'b0;
          end
        end
        pay_capture_q      <= pay_q.valid && pay_rd_ready_i;
        pay_capture_slot_q <= pay_slot_q;
        if (pay_capture_q) fifo_grad_ok_q[pay_capture_slot_q] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pay_capture_q) fifo_grad_q[pay_capture_slot_q] <= pay_data_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_sent_q <= '0;
        acc_last_q <= '0;
      end else begin
        acc_sent_q <= {acc_sent_q[AccLatency-2:0], head_update && acc_ready_i};
        acc_last_q <= {acc_last_q[AccLatency-2:0], head_last};
      end
    end
  end else begin : g_no_update_queue
    logic unused_update_queue;

    assign fifo_grad_ok_q      = '0;
    assign fifo_need_pay_q     = '0;
    assign fifo_forward_q      = '0;
    assign fifo_source_q       = '0;
    assign fifo_grad_q         = '{default: '0};
    assign pay_q               = '0;
    assign pay_slot_q          = '0;
    assign pay_capture_q       = 1'b0;
    assign pay_capture_slot_q  = '0;
    assign acc_sent_q          = '0;
    assign acc_last_q          = '0;
    assign unused_update_queue = ^{push_pay, pay_free, backlog_valid, backlog_slot, issue_forward,
                                   pay_slot_q, pay_capture_q, pay_capture_slot_q, pay_rd_ready_i,
                                   pay_data_i, acc_ready_i};
  end

  assign rsp_beat_o = '{
          valid: head_lookup,
          rid: fifo_rid_q[head],
          beat: fifo_beat_q[head],
          data: fifo_row_q[head],
          poison: 1'b0
      };

  assign pay_rd_o = Training ? pay_q : '0;

  always_comb begin
    acc_o         = '0;
    acc_o.valid   = head_update;
    acc_o.src     = ACC_SRC_MSHR;
    acc_o.format  = format_i[IdW'(fifo_entry_q[head])];
    acc_o.forward = 1'b0;
    acc_o.beat    = fifo_beat_q[head];
    acc_o.row     = fifo_row_q[head];
    acc_o.grad    = fifo_grad_q[head];
    acc_o.poison  = 1'b0;
    acc_o.mshr_id = fifo_entry_q[head];
    acc_o.rid     = fifo_rid_q[head];
  end

  // ---------------------------------------------------------------------------
  // Completions: update results, lookup last beats, poisoned waiters
  // ---------------------------------------------------------------------------


  rsp_done_t [DoneDepth-1:0]               done_fifo_q;
  logic      [ DoneIdxW-1:0]               done_read_q;
  logic      [ DoneIdxW-1:0]               done_write_q;
  logic      [   DoneIdxW:0]               done_count_q;
  rsp_done_t [          2:0]               done_push;
  logic      [   DoneIdxW:0]               done_pushes;
  logic      [          2:0][DoneIdxW-1:0] done_slot;

  assign done_room = done_count_q <= (DoneIdxW + 1)'(DoneDepth - 3);

  always_comb begin
    done_push[0] = '{
        valid: result_in && acc_last_q[AccLatency-1],
        rid: acc_i.rid,
        status: ST_OKAY
    };
    done_push[1] = '{
        valid: head_lookup && rsp_beat_ready_i && head_last,
        rid: fifo_rid_q[head],
        status: ST_OKAY
    };
    done_push[2] = '{
        valid: pop && (pop_failed || (pop_skip && lead_update_q[select_q])),
        rid: pop_rid,
        status: pop_failed ? ST_POISON : ST_OKAY
    };
    done_pushes = '0;
    for (int source = 0; source < 3; source++) begin
      done_slot[source] = done_write_q + DoneIdxW'(done_pushes);
      done_pushes = done_pushes + (DoneIdxW + 1)'(done_push[source].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_fifo_q  <= '0;
      done_read_q  <= '0;
      done_write_q <= '0;
      done_count_q <= '0;
    end else begin
      for (int source = 0; source < 3; source++) begin
        if (done_push[source].valid) done_fifo_q[done_slot[source]] <= done_push[source];
      end
      done_write_q <= done_write_q + DoneIdxW'(done_pushes);
      done_read_q  <= done_read_q + DoneIdxW'(done_count_q != '0);
      done_count_q <= done_count_q + done_pushes - (DoneIdxW + 1)'(done_count_q != '0);
    end
  end

  assign done_o = '{
          valid: done_count_q != '0,
          rid: done_fifo_q[done_read_q].rid,
          status: done_fifo_q[done_read_q].status
      };

  // ---------------------------------------------------------------------------
  // Entries with replay work left
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      busy_o[entry] = pending_q[entry] || (scoreboard_q[entry] != '0) || queued[entry] ||
                      (next_valid_q && (next_entry_q == IdW'(entry))) ||
                      (current_valid_q && (current_entry_q == IdW'(entry)));
    end
  end

  // Unused fields
  logic unused_fields;
  assign unused_fields = ^{acc_i.poison, done_fifo_q[0].valid, append_id_i};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `BZT_ASSERT(FifoNoOverflow, push |-> (fifo_count_q < (FifoIdxW + 1)'(FifoDepth)))
  `BZT_ASSERT(TakeAloneInCycle, take |-> !issue)
  `BZT_ASSERT(UnlinkNotSelected, unlink |-> !(select_valid_q && (select_q == take_entry)))
  `BZT_ASSERT(WaiterHasBeats, next_take |-> next_left_q != '0)
  `BZT_ASSERT(TakeBeforeReplay, take |-> pending_q[IdW'(fill_beat_i.mshr_id)] &&
                                         !applied_q[IdW'(fill_beat_i.mshr_id)][fill_beat_i.beat])
  `BZT_ASSERT(ForwardFromOwnChain, issue_forward |-> scoreboard_q[current_entry_q][current_beat])
  `BZT_ASSERT(LeadOpKept, lead_q[select_q] && select_valid_q |->
                          (lead_update_q[select_q] == update_q[RowIdxW'(pop_rid)]))
  `BZT_ASSERT(
      DoneNoOverflow,
      (DoneIdxW + 2)'(done_count_q) + (DoneIdxW + 2)'(done_pushes) <= (DoneIdxW + 2)'(DoneDepth) + (DoneIdxW + 2)'(done_count_q != '0))
  `BZT_ASSERT(ResultExpected, result_in |-> (results_q != '0))
  `BZT_ASSERT(ResultOnTime, result_in == (Training && acc_sent_q[AccLatency-1]))
  `BZT_ASSERT(ResultScoreboarded, result_in |-> scoreboard_q[IdW'(acc_i.mshr_id)][acc_i.beat])
  for (genvar beat = 0; beat < NumBanks; beat++) begin : g_chain_checks
    `BZT_ASSERT(ChainScoreboarded,
                chain_valid_q[beat] |-> scoreboard_q[IdW'(chain_entry_q[beat])][beat])
  end
  `BZT_ASSERT(RspBeatStable, rsp_beat_o.valid && !rsp_beat_ready_i |=> $stable(rsp_beat_o))
  `BZT_ASSERT(PayStable, pay_rd_o.valid && !pay_rd_ready_i |=> $stable(pay_rd_o))
  `BZT_ASSERT(AccStable, acc_o.valid && !acc_ready_i |=> !acc_o.valid || $stable(acc_o))
  `BZT_ASSERT(PopHasWaiter, pop |-> pending_q[select_q])
  `BZT_ASSERT(PopReadyOrFailed, pop |-> pop_skip || ready_i[select_q] || failed_i[select_q])
  `BZT_ASSERT(MergeKeptInList,
              append_i |=> pending_q[$past(append_entry)] &&
                           (tail_q[$past(append_entry)] == $past(append_rid_i)))
  `BZT_ASSERT(MergeHeadsEmptiedList,
              append_i && !append_new_i &&
              ((unlink && unlink_last && (take_entry == append_entry)) ||
               (pop && pop_last && (select_q == append_entry))) |=>
              head_q[$past(append_entry)] == $past(append_rid_i))
  `BZT_ASSERT(StayOnlyWithinTenant,
              pop && !pop_last && other_ready |=> (stay_q == '0))

endmodule

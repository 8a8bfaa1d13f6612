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
    output logic       [  NumMshrs-1:0] busy_o,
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

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoIdxW = $clog2(FifoDepth);
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned DoneIdxW = $clog2(DoneDepth);
  localparam int unsigned InflightW = $clog2(FifoDepth + AccLatency + 2);

  // ---------------------------------------------------------------------------
  // Waiter lists
  // ---------------------------------------------------------------------------

  rid_t [NumRespRows-1:0] next_q;
  logic [NumRespRows-1:0] update_q;
  rid_t [NumMshrs-1:0] head_q, head_d;
  rid_t [NumMshrs-1:0] tail_q, tail_d;
  logic [NumMshrs-1:0] pending_q, pending_d;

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
  logic [NumMshrs-1:0] eligible;
  logic                pick_valid;
  logic [     IdW-1:0] pick;
  logic                pop;
  logic                pop_failed;
  logic                pop_last;
  rid_t                pop_rid;
  logic                done_room;

  // Waiter handed to the issue stage
  logic                next_valid_q;
  logic [     IdW-1:0] next_entry_q;
  rid_t                next_rid_q;
  logic                next_update_q;
  logic                next_take;

  assign pop_failed = failed_i[select_q];
  assign pop_rid    = head_q[select_q];
  assign pop_last   = pop_rid == tail_q[select_q];
  // Pop only into an empty hand-off register, which keeps the issue
  // handshake off the select path
  assign pop        = select_valid_q && (pop_failed ? done_room : !next_valid_q);

  always_comb begin
    eligible = pending_q & (ready_i | failed_i);
    if (pop) eligible[select_q] = 1'b0;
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

    if (pop) begin
      head_d[select_q] = next_q[RowIdxW'(pop_rid)];
      if (pop_last) pending_d[select_q] = 1'b0;
    end

    if (append_i) begin
      tail_d[append_entry] = append_rid_i;
      if (append_new_i || !pending_d[append_entry]) begin
        head_d[append_entry] = append_rid_i;
      end
      pending_d[append_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      pending_q      <= '0;
      next_q         <= '0;
      update_q       <= '0;
      select_valid_q <= 1'b0;
      select_q       <= '0;
      select_start_q <= '0;
    end else begin
      head_q    <= head_d;
      tail_q    <= tail_d;
      pending_q <= pending_d;

      // Link a merge behind the current tail
      if (append_i) begin
        update_q[append_row] <= append_update;
        if (!append_new_i && pending_q[append_entry] &&
            !(pop && pop_last && (select_q == append_entry))) begin
          next_q[RowIdxW'(tail_q[append_entry])] <= append_rid_i;
        end
      end

      if (!select_valid_q || pop) begin
        select_valid_q <= pick_valid;
        select_q       <= pick;
        if (pick_valid) select_start_q <= pick + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: one beat read a cycle
  // ---------------------------------------------------------------------------

  logic                 current_valid_q;
  logic  [     IdW-1:0] current_entry_q;
  rid_t                 current_rid_q;
  logic                 current_update_q;
  logic  [NumBanks-1:0] current_left_q;
  logic  [NumBanks-1:0] current_left_d;
  logic  [NumBanks-1:0] current_order;
  logic  [NumBanks-1:0] current_can;
  logic                 current_any;
  beat_t                current_beat;
  logic                 current_last;

  logic [NumMshrs-1:0][NumBanks-1:0] scoreboard_q, scoreboard_d;
  logic [InflightW-1:0] results_q, results_d;
  logic                     room;
  logic                     issue;
  logic                     result_in;

  // Beat FIFO
  logic     [FifoDepth-1:0] fifo_update_q;
  mshr_id_t [FifoDepth-1:0] fifo_entry_q;
  rid_t     [FifoDepth-1:0] fifo_rid_q;
  beat_t    [FifoDepth-1:0] fifo_beat_q;
  logic     [FifoDepth-1:0] fifo_row_ok_q;
  logic     [FifoDepth-1:0] fifo_grad_ok_q;
  logic     [FifoDepth-1:0] fifo_need_pay_q;
  logic     [FifoDepth-1:0] fifo_last_q;
  data_t                    fifo_row_q      [FifoDepth];
  data_t                    fifo_grad_q     [FifoDepth];
  logic     [ FifoIdxW-1:0] fifo_read_q;
  logic     [ FifoIdxW-1:0] fifo_write_q;
  logic     [   FifoIdxW:0] fifo_count_q;
  logic                     fifo_pop;

  // Row data of the read issued last cycle
  logic                     capture_q;
  logic     [ FifoIdxW-1:0] capture_slot_q;

  // Hold reads while the FIFO is full
  assign room = fifo_count_q < (FifoIdxW + 1)'(FifoDepth);

  // Read an update's beats in any order, taking a bank the buffer leaves free,
  // because a strict order wastes the cycle whenever that one bank is busy.
  // Lookups keep beat order for egress.
  always_comb begin
    current_order = current_left_q & (~current_left_q + 1'b1);
    current_can   = (current_update_q ? current_left_q : current_order) &
                    ~scoreboard_q[current_entry_q] & rd_free_i;
    current_any = current_can != '0;
    current_beat = '0;
    for (int beat = NumBanks - 1; beat >= 0; beat--) begin
      if (current_can[beat]) current_beat = beat_t'(beat);
    end
    current_left_d = current_left_q;
    current_left_d[current_beat] = 1'b0;
    current_last = current_left_d == '0;
  end

  assign rd_o = '{
          valid: current_valid_q && room && current_any,
          mshr_id: mshr_id_t'(current_entry_q),
          beat: current_beat
      };
  assign issue = rd_o.valid && rd_grant_i;
  assign next_take = next_valid_q && (!current_valid_q || (issue && current_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q     <= 1'b0;
      next_entry_q     <= '0;
      next_rid_q       <= '0;
      next_update_q    <= 1'b0;
      current_valid_q  <= 1'b0;
      current_entry_q  <= '0;
      current_rid_q    <= '0;
      current_update_q <= 1'b0;
      current_left_q   <= '0;
    end else begin
      if (pop && !pop_failed) begin
        next_valid_q  <= 1'b1;
        next_entry_q  <= select_q;
        next_rid_q    <= pop_rid;
        next_update_q <= update_q[RowIdxW'(pop_rid)];
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end

      if (next_take) begin
        current_valid_q  <= 1'b1;
        current_entry_q  <= next_entry_q;
        current_rid_q    <= next_rid_q;
        current_update_q <= next_update_q;
        current_left_q   <= '1;
      end else if (issue) begin
        current_valid_q <= !current_last;
        current_left_q  <= current_left_d;
      end
    end
  end

  // Track update results until they are written back
  assign result_in = Training && acc_i.valid && (acc_i.src == ACC_SRC_MSHR);

  always_comb begin
    scoreboard_d = scoreboard_q;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wrote_i[bank]) scoreboard_d[IdW'(wrote_id_i[bank])][bank] = 1'b0;
    end
    if (issue && current_update_q) scoreboard_d[current_entry_q][current_beat] = 1'b1;

    results_d = results_q + InflightW'(issue && current_update_q) - InflightW'(result_in);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scoreboard_q <= '0;
      results_q    <= '0;
    end else begin
      scoreboard_q <= scoreboard_d;
      results_q    <= results_d;
    end
  end

  assign result_o = '{
          valid: result_in,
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
  logic                   issue_pay;

  assign pay_free  = !pay_q.valid || pay_rd_ready_i;
  assign issue_pay = issue && current_update_q;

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
  // Fill the FIFO and present its head
  // ---------------------------------------------------------------------------

  logic [  FifoIdxW-1:0] head;
  logic                  head_lookup;
  logic                  head_update;
  logic                  head_last;
  logic [AccLatency-1:0] acc_sent_q;
  logic [AccLatency-1:0] acc_last_q;
  logic                  acc_open_q;
  logic                  acc_pool_ok;
  logic [ InflightW-1:0] acc_inflight;

  assign head = fifo_read_q;
  assign head_lookup = (fifo_count_q != '0) && !fifo_update_q[head] && fifo_row_ok_q[head];
  assign head_update = acc_pool_ok && Training && (fifo_count_q != '0) && fifo_update_q[head] &&
                       fifo_row_ok_q[head] && fifo_grad_ok_q[head];
  assign head_last = fifo_last_q[head];

  // Send an update beat only while the pool can take every result in
  // gradacc, this one and two more beats. A beat once offered stays offered.
  always_comb begin
    acc_inflight = '0;
    for (int stage = 0; stage < AccLatency; stage++) begin
      acc_inflight = acc_inflight + InflightW'(acc_sent_q[stage]);
    end
  end

  assign acc_pool_ok = acc_open_q ||
                       ((InflightW + 1)'(pool_free_i) > (InflightW + 1)'(acc_inflight) + 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q <= 1'b0;
    end else begin
      acc_open_q <= acc_o.valid && !acc_ready_i;
    end
  end

  assign fifo_pop = (head_lookup && rsp_beat_ready_i) || (head_update && acc_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_update_q      <= '0;
      fifo_entry_q       <= '0;
      fifo_rid_q         <= '0;
      fifo_beat_q        <= '0;
      fifo_row_ok_q      <= '0;
      fifo_grad_ok_q     <= '0;
      fifo_need_pay_q    <= '0;
      fifo_last_q        <= '0;
      fifo_read_q        <= '0;
      fifo_write_q       <= '0;
      fifo_count_q       <= '0;
      capture_q          <= 1'b0;
      capture_slot_q     <= '0;
      pay_q              <= '0;
      pay_slot_q         <= '0;
      pay_capture_q      <= 1'b0;
      pay_capture_slot_q <= '0;
    end else begin
      if (issue) begin
        fifo_update_q[fifo_write_q]   <= current_update_q;
        fifo_entry_q[fifo_write_q]    <= mshr_id_t'(current_entry_q);
        fifo_rid_q[fifo_write_q]      <= current_rid_q;
        fifo_beat_q[fifo_write_q]     <= current_beat;
        fifo_last_q[fifo_write_q]     <= current_last;
        fifo_row_ok_q[fifo_write_q]   <= 1'b0;
        fifo_grad_ok_q[fifo_write_q]  <= !current_update_q;
        fifo_need_pay_q[fifo_write_q] <= issue_pay && !(pay_free && !backlog_valid);
        fifo_write_q                  <= fifo_write_q + 1'b1;
      end
      fifo_read_q    <= fifo_read_q + FifoIdxW'(fifo_pop);
      fifo_count_q   <= fifo_count_q + (FifoIdxW + 1)'(issue) - (FifoIdxW + 1)'(fifo_pop);

      // Row arrives one cycle after the read
      capture_q      <= issue;
      capture_slot_q <= fifo_write_q;
      if (capture_q) fifo_row_ok_q[capture_slot_q] <= 1'b1;

      // Payload request: backlog first, else the beat issued now
      if (pay_free) begin
        if (backlog_valid) begin
          pay_q <= '{
              valid: 1'b1,
              rid: fifo_rid_q[backlog_slot],
              beat: fifo_beat_q[backlog_slot]
          };
          pay_slot_q <= backlog_slot;
          fifo_need_pay_q[backlog_slot] <= 1'b0;
        end else if (issue_pay) begin
          pay_q <= '{valid: 1'b1, rid: current_rid_q, beat: current_beat};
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

  // Data fields are qualified by the flags above
  always_ff @(posedge clk_i) begin
    if (capture_q) fifo_row_q[capture_slot_q] <= rd_data_i;
    if (pay_capture_q) fifo_grad_q[pay_capture_slot_q] <= pay_data_i;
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

  // Follow each gradacc beat to its result to mark the waiter's last one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sent_q <= '0;
      acc_last_q <= '0;
    end else begin
      acc_sent_q <= {acc_sent_q[AccLatency-2:0], head_update && acc_ready_i};
      acc_last_q <= {acc_last_q[AccLatency-2:0], head_last};
    end
  end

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
    done_push[2] = '{valid: pop && pop_failed, rid: pop_rid, status: ST_POISON};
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
      busy_o[entry] = pending_q[entry] || (scoreboard_q[entry] != '0) ||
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

  `BZT_ASSERT(FifoNoOverflow, issue |-> (fifo_count_q < (FifoIdxW + 1)'(FifoDepth)))
  `BZT_ASSERT(
      DoneNoOverflow,
      (DoneIdxW + 2)'(done_count_q) + (DoneIdxW + 2)'(done_pushes) <= (DoneIdxW + 2)'(DoneDepth) + (DoneIdxW + 2)'(done_count_q != '0))
  `BZT_ASSERT(ResultExpected, result_in |-> (results_q != '0))
  `BZT_ASSERT(ResultOnTime, result_in == (Training && acc_sent_q[AccLatency-1]))
  `BZT_ASSERT(ResultScoreboarded, result_in |-> scoreboard_q[IdW'(acc_i.mshr_id)][acc_i.beat])
  `BZT_ASSERT(RspBeatStable, rsp_beat_o.valid && !rsp_beat_ready_i |=> $stable(rsp_beat_o))
  `BZT_ASSERT(PayStable, pay_rd_o.valid && !pay_rd_ready_i |=> $stable(pay_rd_o))
  `BZT_ASSERT(AccStable, acc_o.valid && !acc_ready_i |=> $stable(acc_o))
  `BZT_ASSERT(PopHasWaiter, pop |-> pending_q[select_q])

endmodule

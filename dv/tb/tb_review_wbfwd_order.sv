// Order of requests to a row copied twice from its write-back entry

module tb_review_wbfwd_order;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  // A request to the held row waits for no memory channel, but may queue behind every replayed
  // waiter of the other tenants. 3,000 cycles is far above that backlog and far below the
  // time for which m_axi_wready_i stays low.
  localparam int AnswerBound = 3000;

  bit active;
  row_t x_row, y_row, a_row, b_row;
  bit reserved_set[int];
  longint unsigned a_index;
  bit a_held;

`include "bzt_aw_count.svh"

  // Requests of tenant 0 in the current trial, in acceptance order, their decisions and answers
  bit probing;
  tag_t trial_tags[$];
  bit answered[tag_t];
  int decisions;
  int trial_allocations;
  int trial_reached;
  int trial_faults;
  bit first_overtaken;
  string trial_trace;
  mshr_id_t trial_mshrs[$];

  // Totals
  int reached;
  int reached_allocations;
  int from_entry;
  int waiting_for_write;
  int order_faults;
  int faulty_trials;
  int first_overtaken_trials;
  int unanswered_trials;
  int held_ar;
  int trials;
  int allocations;
  int rejected;
  int reached_by_gap[int];

  // Count AR of the held row, which the entry answers without memory
  always @(posedge tb.clk) begin
    if (active && tb.rst_n && a_held && tb.arvalid && tb.arready && (tb.araddr >> 8) == a_index) begin
      held_ar++;
      fail($sformatf("tb_review_wbfwd_order: AR of row address %h while its last W beat is in the write-back buffer",
                     tb.araddr));
    end
  end

  // Follow requests and answers of tenant 0, which sends only the trial's requests of A
  always @(posedge tb.clk) begin
    if (active && probing && tb.rst_n) begin
      if (tb.req_valid && tb.req_tenant == 0) begin
        trial_trace = {trial_trace, $sformatf(", %0d: lookup %0d presented", cycle, trial_tags.size())};
        trial_tags.push_back(tb.req_tag);
      end
      if (tb.rsp_tvalid && tb.rsp_tready && tb.rsp_tlast && tb.rsp_tid == 0) begin
        tag_t tag;
        tag = tb.rsp_tuser.tag;
        trial_trace = {trial_trace, $sformatf(", %0d: lookup %0d answered", cycle, trial_index(tag))};
        foreach (trial_tags[index]) begin
          if (trial_tags[index] == tag) break;
          if (!answered.exists(trial_tags[index])) begin
            order_faults++;
            trial_faults++;
            if (index == 0) first_overtaken = 1'b1;
            fail($sformatf("tb_review_wbfwd_order: lookup %0d of A (tag %0d) answered at %0d before lookup %0d (tag %0d)",
                           trial_index(tag), tag, cycle, index, trial_tags[index]));
          end
        end
        answered[tag] = 1'b1;
      end
    end
  end

  function automatic int trial_index(input tag_t tag);
    foreach (trial_tags[index]) if (trial_tags[index] == tag) return index;
    return -1;
  endfunction

  // Watch the decisions of A and the retirements of its MSHRs. These are the tag pipeline's
  // MSHR command and retirement ports, which the cover points also sample. They only count how
  // often the case is reached and describe a failing trial, and no check depends on them.
  always @(posedge tb.clk) begin
    if (active && probing && tb.rst_n) begin
      mshr_cmd_t command;
      retire_ack_t retirement;
      command = tb.u_dut.u_core.u_tagpipe.mshr_cmd_o;
      retirement = tb.u_dut.u_core.u_tagpipe.retire_ack_o;
      if (retirement.valid) begin
        foreach (trial_mshrs[index]) begin
          if (trial_mshrs[index] == retirement.mshr_id) begin
            trial_trace = {trial_trace, $sformatf(", %0d: MSHR %0d retired %s", cycle, retirement.mshr_id,
                                                  retirement.outcome.name())};
            if (retirement.outcome == RET_ALLOCATE) fail("tb_review_wbfwd_order: the row of A was placed");
            else rejected++;
            trial_mshrs.delete(index);
            break;
          end
        end
      end
      if (command.valid && command.tenant == 0 && command.key == tb.key_of(0, a_row) &&
          command.cmd != MSHR_CMD_RELEASE) begin
        trial_trace = {trial_trace, $sformatf(", %0d: lookup %0d %s MSHR %0d%s%s", cycle, decisions,
                                              command.cmd == MSHR_CMD_ALLOC ? "allocates" : "merges into",
                                              command.mshr_id, command.from_wb ? " from the entry" : "",
                                              command.wait_write && !command.from_wb ? " waiting for the write" : "")};
        if (command.cmd == MSHR_CMD_ALLOC) begin
          allocations++;
          if (command.from_wb) from_entry++;
          if (command.wait_write && !command.from_wb) waiting_for_write++;

          // A later allocation while an earlier lookup of the trial is unanswered
          if (trial_allocations > 0) begin
            for (int index = 0; index < decisions && index < trial_tags.size(); index++) begin
              if (!answered.exists(trial_tags[index])) begin
                trial_reached++;
                reached_allocations++;
                break;
              end
            end
          end
          trial_mshrs.push_back(command.mshr_id);
          trial_allocations++;
        end
        decisions++;
      end
    end
  end

  // Hold or release W
  task automatic hold_w();
    tb.u_mem.w_ready_percent = 0;
    repeat (2) @(posedge tb.clk);
  endtask

  task automatic release_w();
    tb.u_mem.w_ready_percent = 100;
  endtask

  // Put A in the write-back buffer behind X's beats with W held, with B in A's way at the
  // highest estimate, so that no lookup of A is admitted
  task automatic hold_a();
    int writes_before;
    tb.update(0, 0, x_row, random_payload(1'b0));
    tb.update(0, 0, a_row, random_payload(1'b0));
    tb.wait_idle(20000, "dirty rows");

    hold_w();
    writes_before = writes_to(0, x_row);
    tb.lookup(0, 0, y_row);
    tb.wait_idle(20000, "lookup of Y");
    for (int wait_cycles = 0; wait_cycles < 2000 && writes_to(0, x_row) == writes_before; wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (writes_to(0, x_row) == writes_before) fail("tb_review_wbfwd_order: X not written back");
    repeat (20) @(posedge tb.clk);

    tb.lookup(0, 0, b_row);
    tb.wait_idle(20000, "lookup of B");
    repeat (15) tb.lookup(0, 0, b_row);
    tb.wait_idle(20000, "lookups of B");
    repeat (10) @(posedge tb.clk);
    a_held = 1'b1;
  endtask

  // Fresh rows of a background tenant, outside the sets kept for X, Y, A and B
  row_t next_row[MaxTenants];
  row_t resident[MaxTenants][$];

  function automatic row_t fresh_row(input int tenant);
    row_t row;
    row = next_row[tenant];
    while (reserved_set.exists(tb.set_of(tenant, row))) row++;
    next_row[tenant] = row + 1;
    return row;
  endfunction

  // Other tenants: lookups of fresh rows, each merged a few times, and hits of rows from
  // earlier trials, so that many waiters are replayed when their fills complete
  task automatic background(output int requests);
    requests = 0;
    for (int tenant = 1; tenant < tb.NumTenants; tenant++) begin
      row_t rows[$];
      int merges[$];
      int most;
      most = 0;
      repeat ($urandom_range(1, 4)) begin
        rows.push_back(fresh_row(tenant));
        merges.push_back($urandom_range(1, 4));
        if (merges[$] > most) most = merges[$];
      end

      // Allocating lookups first, then the merges, with hits in between
      for (int round = 0; round < most; round++) begin
        foreach (rows[index]) begin
          if (merges[index] > round) begin
            tb.lookup(tenant, tenant, rows[index], $urandom_range(0, 3));
            requests++;
          end
        end
        if (resident[tenant].size() > 0 && $urandom_range(0, 1) == 1) begin
          tb.lookup(tenant, tenant, resident[tenant][$urandom_range(0, resident[tenant].size() - 1)],
                    $urandom_range(0, 3));
          requests++;
        end
      end
      foreach (rows[index]) resident[tenant].push_back(rows[index]);
      while (resident[tenant].size() > 24) void'(resident[tenant].pop_front());
    end
  endtask

  // One trial: background traffic, then lookups of A, the later ones spaced by gap
  task automatic trial(input int gap, output bit stop);
    int requests, first_delay, latency, extra;
    string what;
    stop = 1'b0;
    trial_tags.delete();
    answered.delete();
    decisions = 0;
    trial_allocations = 0;
    trial_reached = 0;
    trial_faults = 0;
    first_overtaken = 1'b0;
    trial_trace = "";
    trial_mshrs.delete();
    probing = 1'b1;
    trial_trace = $sformatf(": %0d: start", cycle);

    latency = $urandom_range(40, 240);
    tb.u_mem.read_latency_min = latency;
    tb.u_mem.read_latency_max = latency;
    background(requests);
    first_delay = latency + $urandom_range(0, 100);
    extra = $urandom_range(0, 2);
    what = $sformatf("trial %0d, gap %0d, latency %0d, %0d background requests, A after %0d cycles, %0d merged",
                     trials, gap, latency, requests, first_delay, extra);

    tb.lookup(0, 0, a_row, first_delay);
    repeat (extra) tb.lookup(0, 0, a_row, $urandom_range(0, 2));
    tb.lookup(0, 0, a_row, gap);
    if ($urandom_range(0, 3) == 0) tb.lookup(0, 0, a_row, $urandom_range(0, 12));

    for (int wait_cycles = 0; wait_cycles < AnswerBound && (tb.hosts_busy() || ref_model.outstanding_all() > 0);
         wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (ref_model.outstanding(0) > 0) begin
      unanswered_trials++;
      fail($sformatf("tb_review_wbfwd_order: %s: %0d lookups of A unanswered after %0d cycles with W held", what,
                     ref_model.outstanding(0), AnswerBound));
      stop = 1'b1;
    end else if (ref_model.outstanding_all() > 0) begin
      fail($sformatf("tb_review_wbfwd_order: %s: %0d background requests unanswered", what,
                     ref_model.outstanding_all()));
      stop = 1'b1;
    end
    repeat (20) @(posedge tb.clk);
    probing = 1'b0;

    // Describe the first trials out of order, and the first in which the first lookup was overtaken
    if (trial_faults > 0) begin
      faulty_trials++;
      if (first_overtaken) first_overtaken_trials++;
      if (faulty_trials <= 3 || (first_overtaken && first_overtaken_trials <= 3)) begin
        $display("tb_review_wbfwd_order: %s: out of order%s", what, trial_trace);
      end
    end
    if (trial_reached > 0) begin
      reached++;
      reached_by_gap[gap] = reached_by_gap.exists(gap) ? reached_by_gap[gap] + 1 : 1;
    end
    trials++;
  endtask

  // Check the counters of tenant 0 against the decisions seen
  task automatic check_counters(input int misses_before, input int rejects_before, input int allocations_before);
    logic [31:0] misses, rejects;
    tb.u_apb.read_counter(0, CTR_MISS, misses);
    tb.u_apb.read_counter(0, CTR_REJECT, rejects);
    $display("tb_review_wbfwd_order: MISSES of tenant 0 moved by %0d, REJECTS by %0d, %0d allocations seen",
             int'(misses) - misses_before, int'(rejects) - rejects_before, allocations - allocations_before);
    if (int'(misses) - misses_before != allocations - allocations_before ||
        int'(rejects) - rejects_before != allocations - allocations_before) begin
      fail("tb_review_wbfwd_order: counters of tenant 0 differ from the allocations of A");
    end
  endtask

  initial begin
    int passes, max_gap, allocations_before;
    int sets[$];
    logic [31:0] misses_before, rejects_before;
    string by_gap;
    bit stop;
    tb.setup("tb_review_wbfwd_order", 400_000, 1 << 20);
    active = 1'b1;
    if (!$value$plusargs("passes=%d", passes)) passes = 3;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 40;

    // Tenant 0 allocates into way 0 only, memory writes answer in 20 cycles
    tb.u_apb.set_way_mask(0, 16'h0001);
    tb.u_mem.read_latency_min = 20;
    tb.u_mem.read_latency_max = 20;
    tb.u_mem.write_latency_min = 20;
    tb.u_mem.write_latency_max = 20;
    tb.u_mem.ar_ready_percent = 100;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;

    // Keep two sets of each pass free of other tenants' rows
    while (sets.size() < 2 * passes) begin
      int set;
      set = $urandom_range(0, tb.NumSets - 1);
      if (!reserved_set.exists(set)) begin
        reserved_set[set] = 1'b1;
        sets.push_back(set);
      end
    end
    for (int tenant = 1; tenant < MaxTenants; tenant++) next_row[tenant] = row_t'($urandom_range(0, 100000));

    // Sweep the gap between the first lookups of A and the later ones, once a pass. Each pass
    // holds W for fewer cycles than the write-back rules allow an entry to be held.
    stop = 1'b0;
    for (int pass = 0; pass < passes && !stop; pass++) begin
      x_row = tb.row_in_set(0, sets[2 * pass], row_t'(1000 + 20000 * pass + $urandom_range(0, 9000)));
      y_row = tb.row_in_set(0, sets[2 * pass], x_row + 1);
      a_row = tb.row_in_set(0, sets[2 * pass + 1], row_t'(10000 + 20000 * pass + $urandom_range(0, 9000)));
      b_row = tb.row_in_set(0, sets[2 * pass + 1], a_row + 1);
      a_index = ref_model.row_addr(0, a_row) >> 8;
      $display("tb_review_wbfwd_order: pass %0d, X %0d Y %0d A %0d B %0d, gaps 0 to %0d", pass, x_row, y_row, a_row,
               b_row, max_gap);
      hold_a();
      tb.u_apb.read_counter(0, CTR_MISS, misses_before);
      tb.u_apb.read_counter(0, CTR_REJECT, rejects_before);
      allocations_before = allocations;

      for (int gap = 0; gap <= max_gap && !stop; gap++) trial(gap, stop);
      $display("tb_review_wbfwd_order: pass %0d, %0d trials, %0d reached, %0d out of order, cycle %0d", pass,
               trials, reached, faulty_trials, cycle);
      check_counters(int'(misses_before), int'(rejects_before), allocations_before);

      // Let W go and drain everything
      a_held = 1'b0;
      release_w();
      tb.wait_idle(20000, "requests after the release");
      repeat (300) @(posedge tb.clk);
    end

    $display("%s", $sformatf({"tb_review_wbfwd_order: %0d trials, %0d reached (%0d MSHRs of A allocated while an ",
                              "earlier lookup of A was unanswered), %0d out of order with %0d lookups answered ",
                              "early (%0d trials with the first lookup overtaken), %0d unanswered"},
                             trials, reached, reached_allocations, faulty_trials, order_faults, first_overtaken_trials,
                             unanswered_trials));
    $display("%s", $sformatf({"tb_review_wbfwd_order: %0d allocations of A, %0d copied from the entry, %0d ",
                              "waiting for the write, %0d not placed, %0d ARs of A"},
                             allocations, from_entry, waiting_for_write, rejected, held_ar));
    by_gap = "";
    for (int gap = 0; gap <= max_gap; gap++) begin
      by_gap = {by_gap, $sformatf(" %0d", reached_by_gap.exists(gap) ? reached_by_gap[gap] : 0)};
    end
    $display("tb_review_wbfwd_order: reached by gap 0 to %0d:%s", max_gap, by_gap);
    if (reached == 0) fail("tb_review_wbfwd_order: no trial reached the case");
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

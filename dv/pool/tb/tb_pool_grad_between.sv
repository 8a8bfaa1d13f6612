// Backward bags longer than the intake queue, each gradient row sent between the bag's entries

module tb_pool_grad_between;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam logic [63:0] Formats = 64'h0000_0000_0000_00F0;

  // A bag of the stream. A backward bag's row leaves the gradient source a set number of cycles after
  // the bag's first entry is first offered on the index port, whatever the index port has taken.
  typedef struct {
    direction_e direction;
    int         size;
    int         row_delay;
    bit         between;
  } bag_plan_t;

  localparam int SingleSizes[6] = '{IntakeDepth + 1, 12, 16, 40, 64, 200};
  localparam int SingleDelays[6] = '{3, 10, 40, 150, 600, 2000};

  bag_plan_t plans[$];
  int        backward_of[$];

  // Index stream as taken, and when each bag's first entry was first offered
  int              bags_closed;
  int              bag_entries;
  longint unsigned first_offer[int];

  // Entries of each backward bag taken before the first and after the last beat of its row
  int              grad_beats_taken;
  int              entries_before_row[int];
  int              entries_after_row[int];
  int              backward_bags_closed;
  int              backward_open;
  bit              watching;

  always @(posedge tb.clk) begin
    if (watching && tb.rst_n) begin
      int current;
      current = bags_closed;
      if (tb.idx_tvalid && !first_offer.exists(current) && bag_entries == 0)
        first_offer[current] = cycle;

      // Gradient beats. Row n belongs to the n-th backward bag.
      if (tb.grad_tvalid && tb.grad_tready) begin
        int row;
        row = grad_beats_taken / BeatsPerRow;
        if (grad_beats_taken % BeatsPerRow == 0) entries_before_row[row] = entries_of_backward(row);
        grad_beats_taken++;
        if (grad_beats_taken % BeatsPerRow == 0) entries_after_row[row] = -entries_of_backward(row);
      end

      // Entries
      if (tb.idx_tvalid && tb.idx_tready) begin
        bag_entries++;
        if (plans[current].direction == DIR_BACKWARD) backward_open = bag_entries;
        if (tb.idx_tlast) begin
          if (plans[current].direction == DIR_BACKWARD) backward_bags_closed++;
          bags_closed++;
          bag_entries = 0;
          backward_open = 0;
        end
      end
    end
  end

  // Entries of the row-th backward bag taken so far
  function automatic int entries_of_backward(input int row);
    if (row < backward_bags_closed) return plans[backward_of[row]].size;
    if (row == backward_bags_closed && bags_closed < plans.size() &&
        plans[bags_closed].direction == DIR_BACKWARD)
      return backward_open;
    return 0;
  endfunction

  // Queue a bag's entries on the index source
  task automatic push_entries(input int bag, input int gap_max);
    int table_base;
    table_base = $urandom_range(0, 1) * 4;
    for (int index = 0; index < plans[bag].size; index++) begin
      tb.send_entry(tb.make_entry(table_base + $urandom_range(0, 3), row_t'($urandom_range(0, 200)),
                                  tb.random_weight(1'b1), plans[bag].direction, 1'b0, 16'h4000 + bag),
                    index == plans[bag].size - 1, $urandom_range(0, gap_max));
    end
  endtask

  // Send each row its delay after its bag's first entry was offered, in the order of the bags
  task automatic gradient_source(input int first);
    foreach (backward_of[row]) begin
      int bag;
      bag = backward_of[row];
      if (bag < first) continue;
      wait (first_offer.exists(bag));
      while (cycle < first_offer[bag] + longint'(plans[bag].row_delay)) @(posedge tb.clk);
      tb.send_grad(tb.random_row(1'b1));
    end
  endtask

  function automatic void plan(input direction_e direction, input int size, input int row_delay,
                               input bit between);
    bag_plan_t item;
    item.direction = direction;
    item.size = size;
    item.row_delay = row_delay;
    item.between = between;
    if (direction == DIR_BACKWARD) backward_of.push_back(plans.size());
    plans.push_back(item);
  endfunction

  // Run the planned bags from plans[first] on, then check where each row fell
  task automatic run(input string what, input int first, input int gap_max);
    int between_count;
    $display("tb_pool_grad_between: %s", what);
    for (int bag = first; bag < plans.size(); bag++) push_entries(bag, gap_max);
    fork
      gradient_source(first);
    join_none
    tb.wait_quiet(1_000_000, what);
    between_count = 0;
    foreach (backward_of[row]) begin
      int bag, ahead, behind;
      bag = backward_of[row];
      if (bag < first) continue;
      ahead = entries_before_row[row];
      behind = plans[bag].size + entries_after_row[row];
      $display("tb_pool_grad_between: bag %0d, %0d entries, row %0d cycles after the first offer: %0d entries taken before the row, %0d after it",
               bag, plans[bag].size, plans[bag].row_delay, ahead, behind);
      if (plans[bag].between && (ahead == 0 || behind == 0))
        fail($sformatf("tb_pool_grad_between: the row of bag %0d did not fall between its entries", bag));
      if (ahead > 0 && behind > 0) between_count++;
    end
    $display("tb_pool_grad_between: %s: %0d rows between their entries", what, between_count);
    wait fork;
  endtask

  initial begin
    int first;
    tb.start("tb_pool_grad_between", 8_000_000);
    tb.set_formats(Formats);
    tb.enable(1'b1);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 200;
    watching = 1'b1;

    // Single bags on an idle engine, rows from just after the first entry to long after the queue filled
    foreach (SingleSizes[index]) begin
      first = plans.size();
      plan(DIR_BACKWARD, SingleSizes[index], SingleDelays[index], 1'b1);
      run($sformatf("single bag of %0d entries", SingleSizes[index]), first, 0);
    end

    // Long backward bags back to back and around forward bags, each row between its own entries
    first = plans.size();
    plan(DIR_BACKWARD, 30, 60, 1'b1);
    plan(DIR_BACKWARD, 48, 300, 1'b1);
    plan(DIR_FORWARD, 20, 0, 1'b0);
    plan(DIR_BACKWARD, 64, 100, 1'b1);
    plan(DIR_FORWARD, 5, 0, 1'b0);
    plan(DIR_BACKWARD, 25, 80, 1'b1);
    run("bags back to back", first, 0);

    // Entries with gaps, so that the row arrives while the intake queue still has room
    first = plans.size();
    plan(DIR_BACKWARD, 40, 30, 1'b1);
    plan(DIR_BACKWARD, 33, 50, 1'b1);
    run("entries with gaps", first, 6);

    // The same under backpressure and a slow row server
    tb.out_ready_percent = 50;
    tb.u_server.req_ready_percent = 70;
    tb.u_server.pay_ready_percent = 70;
    tb.u_server.latency_max = 400;
    first = plans.size();
    for (int bag = 0; bag < 12; bag++)
      plan(DIR_BACKWARD, $urandom_range(IntakeDepth + 4, 64), $urandom_range(40, 400), 1'b1);
    run("backpressure", first, 2);

    tb.check_counters("end");
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule

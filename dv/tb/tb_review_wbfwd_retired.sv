// Requests to a row still in the write-back buffer after an earlier copy

module tb_review_wbfwd_retired;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  // A request answered from the write-back buffer waits for neither memory channel. Its path is a
  // hit's 12 cycles to the first beat (section Hit latency), the entry's four beats into its MSHR
  // and their replay, and one issue slot of four cycles for each request queued ahead of it, of
  // which there are at most four here. 120 cycles covers that with room to spare. A request that
  // waits for the write instead stays unanswered for as long as m_axi_wready_i is held low, which
  // is 600 cycles or more in every case below.
  localparam int ForwardBound = 120;

  // In the random part a request may also miss and read HBM at the latency of 20 cycles set below,
  // and may queue behind up to four others and one retirement, so its bound adds 80 cycles.
  localparam int RandomBound = ForwardBound + 80;

  bit active;

  // Rows whose last W beat is in the write-back buffer, by row address index, with the cycle from
  // which a request to them must be answered within ForwardBound
  longint unsigned held_since[longint unsigned];
  bit reported[longint unsigned];
  int unsigned late_answers;
  int unsigned held_ar;
  longint unsigned held_wait_max;
  longint unsigned stretch_wait_max;

  // Writes seen on the port, by row address index and by write ID
  int outstanding_writes[longint unsigned];
  int b_done[longint unsigned];
  int b_errors[longint unsigned];
  longint unsigned write_of_id[int];
  longint unsigned w_seen;
  longint unsigned b_error_cycle;

  // Low stretch of the random part, and the first and the latest row written in it
  bit stretch_open;
  longint unsigned stretch_start;
  longint signed stretch_first_write;
  longint signed stretch_last_write;

`include "bzt_aw_count.svh"

  function automatic longint unsigned index_of(input row_t row);
    return ref_model.row_addr(0, row) >> 8;
  endfunction

  // Follow AW, W, B and AR on the memory port
  always @(posedge tb.clk) begin
    if (active && tb.rst_n) begin
      if (tb.awvalid && tb.awready) begin
        longint unsigned index;
        index = tb.awaddr >> 8;
        write_of_id[int'(tb.awid)] = index;
        outstanding_writes[index] = outstanding_writes.exists(index) ? outstanding_writes[index] + 1 : 1;
        if (stretch_open && stretch_first_write < 0) stretch_first_write = longint'(index);
        else if (stretch_open) stretch_last_write = longint'(index);
      end
      if (tb.wvalid && tb.wready) w_seen++;
      if (tb.bvalid && tb.bready) begin
        longint unsigned index;
        index = write_of_id[int'(tb.bid)];
        outstanding_writes[index]--;
        b_done[index] = b_done.exists(index) ? b_done[index] + 1 : 1;
        if (tb.bresp != AXI_OKAY) begin
          b_errors[index] = b_errors.exists(index) ? b_errors[index] + 1 : 1;
          b_error_cycle = cycle;
        end
      end
      if (tb.arvalid && tb.arready) begin
        longint unsigned index;
        index = tb.araddr >> 8;
        if (held_since.exists(index)) begin
          held_ar++;
          fail($sformatf("tb_review_wbfwd_retired: AR of row address %h while its last W beat is in the write-back buffer",
                         tb.araddr));
        end
        if (outstanding_writes.exists(index) && outstanding_writes[index] > 0) begin
          fail($sformatf("tb_review_wbfwd_retired: AR of row address %h while its write awaits B", tb.araddr));
        end
      end
    end
  end

  // Check the time to answer of every request to a held row, and in a low stretch of the random
  // part of every request but those to the row written first, whose beats fill the W path
  always @(posedge tb.clk) begin
    if (active && tb.rst_n) begin
      foreach (ref_model.pending[0][position]) begin
        expect_t item;
        longint unsigned index;
        item = ref_model.pending[0][position];
        index = item.addr >> 8;
        if (held_since.exists(index) && item.accept_cycle >= held_since[index] &&
            cycle - item.accept_cycle > held_wait_max) begin
          held_wait_max = cycle - item.accept_cycle;
        end
        if (stretch_open && item.accept_cycle >= stretch_start && longint'(index) != stretch_first_write &&
            cycle - item.accept_cycle > stretch_wait_max) begin
          stretch_wait_max = cycle - item.accept_cycle;
        end
        if (!reported.exists(item.serial)) begin
          if (held_since.exists(index) && item.accept_cycle >= held_since[index] &&
              cycle - item.accept_cycle > ForwardBound) begin
            reported[item.serial] = 1'b1;
            late_answers++;
            fail($sformatf({"tb_review_wbfwd_retired: %s of row %0d accepted at %0d, while its last W beat is in ",
                            "the write-back buffer, not answered within %0d cycles"},
                           item.opcode == OP_UPDATE ? "update" : "lookup", item.key.row, item.accept_cycle,
                           ForwardBound));
          end else if (stretch_open && item.accept_cycle >= stretch_start && longint'(index) != stretch_first_write &&
                       cycle - item.accept_cycle > RandomBound) begin
            reported[item.serial] = 1'b1;
            late_answers++;
            fail($sformatf({"tb_review_wbfwd_retired: %s of row %0d accepted at %0d with W held not answered ",
                            "within %0d cycles (first write of the stretch at row address %h)"},
                           item.opcode == OP_UPDATE ? "update" : "lookup", item.key.row, item.accept_cycle,
                           RandomBound, stretch_first_write << 8));
          end
        end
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

  // Mark a row as held in the write-back buffer from now on
  function automatic void hold_row(input row_t row);
    held_since[index_of(row)] = cycle;
  endfunction

  function automatic void free_row(input row_t row);
    if (held_since.exists(index_of(row))) held_since.delete(index_of(row));
  endfunction

  // Wait for the answers while W is held
  task automatic wait_answers(input string what, input int cycles = 600);
    for (int wait_cycles = 0; wait_cycles < cycles && (tb.hosts_busy() || ref_model.outstanding_all() > 0);
         wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (tb.hosts_busy() || ref_model.outstanding_all() > 0) begin
      fail($sformatf("tb_review_wbfwd_retired: %s: %0d requests unanswered after %0d cycles with W held", what,
                     ref_model.outstanding_all(), cycles));
    end
  endtask

  // Wait for the AW of a row's next write, which shows that it left its way
  task automatic wait_write(input row_t row, input int writes_before, input string what);
    for (int wait_cycles = 0; wait_cycles < 2000 && writes_to(0, row) == writes_before; wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (writes_to(0, row) == writes_before) fail($sformatf("tb_review_wbfwd_retired: %s: row %0d not written back", what, row));
  endtask

  // Wait until every write has had its B
  task automatic drain_writes(input string what);
    int busy;
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      busy = 0;
      foreach (outstanding_writes[index]) busy += outstanding_writes[index];
      if (busy == 0) break;
      @(posedge tb.clk);
    end
    if (busy != 0) fail($sformatf("tb_review_wbfwd_retired: %s: %0d writes without B", what, busy));
  endtask

  // Rows of one round: X and Y in one set, A, B and C in another
  typedef struct {
    row_t x, y, a, b, c;
  } rows_t;

  function automatic rows_t pick_rows(input int round);
    rows_t rows;
    int set_xy, set_ab;
    set_xy = (round * 7 + 1) % tb.NumSets;
    set_ab = (round * 7 + 4) % tb.NumSets;
    rows.x = tb.row_in_set(0, set_xy, row_t'(10000 + 3000 * round));
    rows.y = tb.row_in_set(0, set_xy, rows.x + 1);
    rows.a = tb.row_in_set(0, set_ab, row_t'(11000 + 3000 * round));
    rows.b = tb.row_in_set(0, set_ab, rows.a + 1);
    rows.c = tb.row_in_set(0, set_ab, rows.b + 1);
    return rows;
  endfunction

  // Steps 3 to 6: X and A dirty, W held, X's beats in the W path and A's entry in the buffer. The
  // memory decides a write's response at its AW, so a failing write of A is set up before then.
  task automatic fill_buffer(input rows_t rows, input string what, input bit fail_a = 1'b0);
    int writes_before;
    tb.update(0, 0, rows.x, random_payload(1'b0));
    tb.update(0, 0, rows.a, random_payload(1'b0));
    tb.wait_idle(20000, {what, ": dirty rows"});

    hold_w();
    writes_before = writes_to(0, rows.x);
    tb.lookup(0, 0, rows.y);
    tb.wait_idle(20000, {what, ": lookup of Y"});
    wait_write(rows.x, writes_before, what);
    repeat (20) @(posedge tb.clk);

    if (fail_a) tb.u_mem.inject_write_error_once(ref_model.row_addr(0, rows.a), AXI_SLVERR);
    tb.lookup(0, 0, rows.b);
    tb.wait_idle(20000, {what, ": lookup of B"});
    repeat (10) @(posedge tb.clk);
    hold_row(rows.a);
  endtask

  // Let W go, check that A's writes complete without error, and leave the table empty
  task automatic finish_round(input rows_t rows, input int b_before, input int a_writes, input string what,
                              input bit b_error = 1'b0);
    free_row(rows.a);
    release_w();
    tb.wait_idle(20000, {what, ": requests after the release"});

    // Wait for A's writes, since a later write of a row is sent only after the B of the one before
    for (int wait_cycles = 0; wait_cycles < 5000 && !b_error && b_of(rows.a) - b_before < a_writes; wait_cycles++) begin
      @(posedge tb.clk);
    end
    drain_writes(what);
    if (!b_error && (b_of(rows.a) - b_before < a_writes ||
                     (b_errors.exists(index_of(rows.a)) && b_errors[index_of(rows.a)] > 0))) begin
      fail($sformatf("tb_review_wbfwd_retired: %s: %0d writes of A completed, expected %0d without error", what,
                     b_of(rows.a) - b_before, a_writes));
    end
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 0, 0, 100000);
    if (ref_model.check_image({what, ": image after the invalidate"}) != 0) begin
      fail($sformatf("tb_review_wbfwd_retired: %s: memory image differs from the model", what));
    end
  endtask

  function automatic int b_of(input row_t row);
    return b_done.exists(index_of(row)) ? b_done[index_of(row)] : 0;
  endfunction

  // Issue sequence: A copied from its entry while its estimate stays below B's
  task automatic case_refused(input int round);
    rows_t rows;
    int b_before;
    string what;
    rows = pick_rows(round);
    what = $sformatf("refused admission, round %0d", round);
    $display("tb_review_wbfwd_retired: %s, X %0d Y %0d A %0d B %0d", what, rows.x, rows.y, rows.a, rows.b);
    b_before = b_of(rows.a);
    fill_buffer(rows, what);

    // Raise B's estimate to 7, then look up A twice
    repeat (6) tb.lookup(0, 0, rows.b);
    tb.wait_idle(20000, {what, ": lookups of B"});
    tb.lookup(0, 0, rows.a);
    wait_answers({what, ": first lookup of A"});
    tb.lookup(0, 0, rows.a);
    wait_answers({what, ": second lookup of A"});
    repeat (600) @(posedge tb.clk);
    finish_round(rows, b_before, 1, what);
  endtask

  // A lookup of A, an update of A some cycles later with its payload late, and two more requests
  task automatic case_spaced(input int round, input int gap);
    rows_t rows;
    int b_before;
    string what;
    rows = pick_rows(round);
    what = $sformatf("spaced requests, gap %0d, round %0d", gap, round);
    $display("tb_review_wbfwd_retired: %s", what);
    b_before = b_of(rows.a);
    fill_buffer(rows, what);

    host_payload_delay[0] = 12;
    tb.lookup(0, 0, rows.a);
    tb.update(0, 0, rows.a, random_payload(1'b0), gap);
    tb.lookup(0, 0, rows.a, $urandom_range(0, 8));
    if (round % 2 == 0) tb.update(0, 0, rows.a, random_payload(1'b0), $urandom_range(0, 8));
    else tb.lookup(0, 0, rows.a, $urandom_range(0, 8));
    wait_answers({what, ": requests of A"});
    repeat (600) @(posedge tb.clk);
    host_payload_delay[0] = 0;
    finish_round(rows, b_before, 1, what);
  endtask

  // A copied from its entry, placed, changed and evicted again while its first write is unsent
  task automatic case_placed(input int round, input bit by_free_way);
    rows_t rows;
    int b_before, estimate_a;
    string what;
    rows = pick_rows(round);
    what = $sformatf("placed and evicted again, %s, round %0d", by_free_way ? "free way" : "estimate", round);
    $display("tb_review_wbfwd_retired: %s", what);
    b_before = b_of(rows.a);
    fill_buffer(rows, what);

    // Place A, from its entry, in a free way of a wider mask or over B by a higher estimate
    if (by_free_way) begin
      tb.u_apb.set_way_mask(0, 16'h0003);
      tb.lookup(0, 0, rows.a);
      wait_answers({what, ": lookup of A into a free way"});
      tb.u_apb.set_way_mask(0, 16'h0002);
      estimate_a = 1;
    end else begin
      tb.lookup(0, 0, rows.a);
      wait_answers({what, ": lookup of A below B"});
      tb.lookup(0, 0, rows.a);
      wait_answers({what, ": lookup of A above B"});
      estimate_a = 2;
    end

    // Read and change A where it was placed
    tb.lookup(0, 0, rows.a);
    tb.update(0, 0, rows.a, random_payload(1'b0));
    tb.lookup(0, 0, rows.a);
    wait_answers({what, ": requests of placed A"});
    estimate_a += 2;

    // Evict A again by C, whose estimate passes A's at its last lookup. Each lookup waits for the
    // one before, because a lookup that merges into a miss takes that miss's admission decision.
    repeat (estimate_a + 1) begin
      tb.lookup(0, 0, rows.c);
      wait_answers({what, ": lookup of C"});
    end
    repeat (10) @(posedge tb.clk);

    // Requests to A come from its newest entry
    tb.lookup(0, 0, rows.a);
    tb.update(0, 0, rows.a, random_payload(1'b0), 6);
    tb.lookup(0, 0, rows.a, 6);
    tb.lookup(0, 0, rows.a, 20);
    wait_answers({what, ": requests of evicted A"});
    repeat (600) @(posedge tb.clk);
    tb.u_apb.set_way_mask(0, 16'h0001);
    finish_round(rows, b_before, 2, what);
  endtask

  // Check that the log holds A's write error, then clear it
  task automatic expect_write_logged(input row_t row, input string what);
    logic [31:0] status, logged_row, count;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    tb.u_apb.read(RegErrCount, count);
    if (!status[0] || status[7:4] != ERR_WRITE || logged_row[27:0] != row || count < 1) begin
      fail($sformatf("tb_review_wbfwd_retired: %s: log %h row %0d count %0d, expected a WRITE error of row %0d",
                     what, status, logged_row[27:0], count, row));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // A copied from its entry, then its write fails on B
  task automatic case_b_error(input int round);
    rows_t rows;
    int b_before;
    string what;
    rows = pick_rows(round);
    what = $sformatf("B error after the copy, round %0d", round);
    $display("tb_review_wbfwd_retired: %s", what);
    b_before = b_of(rows.a);
    fill_buffer(rows, what, 1'b1);

    // Requests while the last W beat is in the buffer are answered with the row
    tb.lookup(0, 0, rows.a);
    wait_answers({what, ": lookup of A"});
    tb.update(0, 0, rows.a, random_payload(1'b0), 10);
    tb.lookup(0, 0, rows.a, 4);
    wait_answers({what, ": update and lookup of A"});
    repeat (600) @(posedge tb.clk);

    // Release W and wait for the failing B, and A's key then answers POISON
    free_row(rows.a);
    release_w();
    for (int wait_cycles = 0; wait_cycles < 5000 && !(b_errors.exists(index_of(rows.a)) && b_errors[index_of(rows.a)] > 0);
         wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (!b_errors.exists(index_of(rows.a))) fail($sformatf("tb_review_wbfwd_retired: %s: no B error for A", what));
    repeat (20) @(posedge tb.clk);
    ref_model.poison_key(tb.key_of(0, rows.a), 1'b1);
    tb.lookup(0, 0, rows.a);
    tb.update(0, 0, rows.a, random_payload(1'b0));
    tb.lookup(0, 0, rows.a);
    tb.wait_idle(20000, {what, ": requests to the poisoned key"});
    drain_writes(what);
    expect_write_logged(rows.a, what);

    // Clear the poison, and take A's value from memory again, because the spec leaves the data
    // of a failed write open
    tb.u_apb.poison_clear(0, 1'b0, 200000);
    ref_model.poison_key(tb.key_of(0, rows.a), 1'b0);
    ref_model.forget_row(ref_model.row_addr(0, rows.a));
    tb.u_apb.write(RegIrqStatus, 32'h3);
    tb.lookup(0, 0, rows.a);
    tb.update(0, 0, rows.a, random_payload(1'b0));
    tb.lookup(0, 0, rows.a);
    tb.wait_idle(20000, {what, ": requests after the clear"});
    finish_round(rows, b_before, 1, what, 1'b1);
  endtask

  // Random requests over rows of two sets, with W held in long stretches
  task automatic random_part(input int stretches, input int round);
    row_t rows[$];
    int requests;
    for (int set_index = 0; set_index < 2; set_index++) begin
      int set;
      row_t row;
      set = (round * 7 + 2 + 3 * set_index) % tb.NumSets;
      row = row_t'(20000 + 3000 * round + 1000 * set_index);
      for (int count = 0; count < 2; count++) begin
        row = tb.row_in_set(0, set, row + 1);
        rows.push_back(row);
      end
    end
    $display("tb_review_wbfwd_retired: random part, %0d stretches over rows %p", stretches, rows);

    // Halve the estimates every 8 lookups, so that rows keep being admitted and evicted, and let
    // tenant 0 take every write-back entry, since the other tenants send no updates
    tb.u_apb.write(tb.u_apb.tenant_reg(0, RegTenantAging), 32'd8);
    for (int tenant = 1; tenant < tb.NumTenants; tenant++) begin
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantWbQuota), 32'h0000_1000);
    end
    host_payload_delay[0] = 16;
    requests = 0;

    for (int stretch = 0; stretch < stretches; stretch++) begin
      int count, low_cycles;
      row_t hot;

      // W held: a few requests, mostly lookups, that may evict dirty rows
      drain_writes("random part");
      hold_w();
      stretch_first_write = -1;
      stretch_last_write = -1;
      stretch_start = cycle;
      stretch_open = 1'b1;
      count = $urandom_range(2, 4);
      for (int index = 0; index < count; index++) begin
        row_t row;
        row = rows[$urandom_range(0, rows.size() - 1)];
        if ($urandom_range(0, 9) < 3) tb.update(0, 0, row, random_payload(1'b0), $urandom_range(0, 30));
        else tb.lookup(0, 0, row, $urandom_range(0, 30));
      end
      requests += count;

      // Wait for their answers, but not for those to the row written first, which wait for W
      for (int wait_cycles = 0; wait_cycles < RandomBound && (tb.hosts_busy() || ref_model.outstanding_all() > 0);
           wait_cycles++) begin
        @(posedge tb.clk);
      end

      // Then requests to the row written last, which is in the write-back buffer unless it was
      // written first, and enough cycles for each to pass its bound
      hot = stretch_last_write >= 0 ? row_t'(stretch_last_write - (ref_model.row_addr(0, 0) >> 8)) :
                                      rows[$urandom_range(0, rows.size() - 1)];
      count = $urandom_range(2, 5);
      for (int index = 0; index < count; index++) begin
        if ($urandom_range(0, 9) < 4) tb.update(0, 0, hot, random_payload(1'b0), $urandom_range(0, 30));
        else tb.lookup(0, 0, hot, $urandom_range(0, 30));
      end
      requests += count;
      while (tb.hosts_busy()) @(posedge tb.clk);
      low_cycles = RandomBound + 20 + $urandom_range(0, 600);
      repeat (low_cycles) @(posedge tb.clk);
      stretch_open = 1'b0;

      // W free: a few more requests, mostly updates, all answered
      release_w();
      count = $urandom_range(1, 4);
      for (int index = 0; index < count; index++) begin
        row_t row;
        row = rows[$urandom_range(0, rows.size() - 1)];
        if ($urandom_range(0, 9) < 7) tb.update(0, 0, row, random_payload(1'b0), $urandom_range(0, 10));
        else tb.lookup(0, 0, row, $urandom_range(0, 10));
      end
      requests += count;
      tb.wait_idle(20000, "random part");
      tb.settle();
    end
    host_payload_delay[0] = 0;
    tb.u_apb.write(tb.u_apb.tenant_reg(0, RegTenantAging), 32'd0);
    $display("tb_review_wbfwd_retired: random part, %0d requests", requests);
  endtask

  initial begin
    int round;
    tb.setup("tb_review_wbfwd_retired", 400_000, 1 << 20);
    active = 1'b1;
    stretch_first_write = -1;

    // Tenant 0 allocates into way 0 only, and memory answers in 20 cycles
    tb.u_apb.set_way_mask(0, 16'h0001);
    tb.u_mem.read_latency_min = 20;
    tb.u_mem.read_latency_max = 20;
    tb.u_mem.write_latency_min = 20;
    tb.u_mem.write_latency_max = 20;
    tb.u_mem.ar_ready_percent = 100;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;
    round = 0;

    // Run the directed cases
    case_refused(round++);
    for (int gap = 0; gap <= 30; gap += 3) case_spaced(round++, gap);
    case_placed(round++, 1'b0);
    case_placed(round++, 1'b1);
    case_b_error(round++);
    $display("tb_review_wbfwd_retired: directed cases done, %0d late answers, %0d ARs of held rows", late_answers,
             held_ar);

    // Run the random part
    random_part(60, round++);

    $display("tb_review_wbfwd_retired: %0d rounds, %0d W beats, %0d late answers, %0d ARs of held rows", round,
             w_seen, late_answers, held_ar);
    $display("%s", $sformatf({"tb_review_wbfwd_retired: longest wait %0d cycles of a request to a held row, %0d of ",
                              "a request with W held in the random part, %0d cycles in all"},
                             held_wait_max, stretch_wait_max, cycle));
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

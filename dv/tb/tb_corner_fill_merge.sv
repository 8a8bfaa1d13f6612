// Fill errors with merged lookups and updates

module tb_corner_fill_merge;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

`include "bzt_data_backdoor.svh"

`include "bzt_aw_count.svh"

  task automatic expect_fill_log(input string what, input int tenant, input int table_id, input row_t row);
    logic [31:0] status, logged_row, count, irq_status;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    tb.u_apb.read(RegErrCount, count);
    tb.u_apb.read(RegIrqStatus, irq_status);
    if (status[0] !== 1'b1 || status[1] !== 1'b0 || status[7:4] != ERR_FILL || status[10:8] != tenant ||
        status[21:16] != table_id || logged_row[27:0] != row || count != 1 || !irq_status[0] || tb.irq !== 1'b1) begin
      fail($sformatf("tb_corner_fill_merge: %s: log %h row %0d count %0d IRQ_STATUS %h irq %b, expected FILL of tenant %0d table %0d row %0d once",
                     what, status, logged_row[27:0], count, irq_status, tb.irq, tenant, table_id, row));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // Send one merged group of requests, opcodes as a string of L and U
  task automatic send_group(input int tenant, input row_t row, input string pattern);
    for (int index = 0; index < pattern.len(); index++) begin
      if (pattern[index] == "U") tb.update(tenant, tenant, row, random_payload(1'b0));
      else tb.lookup(tenant, tenant, row);
    end
  endtask

  string patterns[$] = '{"L", "U", "LU", "UL", "LUUL", "ULUL", "UUUU", "LLLL", "ULLLU", "UUULLLUU"};

  initial begin
    int misses, hits, poisoned;
    tb.setup("tb_corner_fill_merge", 2_000_000, 1 << 20);
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqEnable, 32'h1);
    tb.u_mem.read_latency_min = 120;
    tb.u_mem.read_latency_max = 160;

    // Every request merged into the failed fill gets POISON, and nothing is placed
    foreach (patterns[index]) begin
      row_t row;
      row = row_t'(500 + index);
      $display("tb_corner_fill_merge: %s merged into a fill with %s", patterns[index],
               index % 2 ? "DECERR" : "SLVERR");
      tb.u_mem.inject_read_error_once(ref_model.row_addr(2, row), index % 2 ? AXI_DECERR : AXI_SLVERR);
      ref_model.poison_key(tb.key_of(2, row), 1'b1);
      tb.read_counter(2, CTR_MISS, misses);
      tb.read_counter(2, CTR_HIT, hits);
      send_group(2, row, patterns[index]);
      tb.drain("merged group");
      expect_fill_log(patterns[index], 2, 2, row);
      tb.expect_delta(patterns[index], 2, CTR_MISS, misses, 1);
      tb.expect_delta(patterns[index], 2, CTR_HIT, hits, 0);
      if (data_ram_way(2, row) >= 0) fail($sformatf("tb_corner_fill_merge: row %0d placed after its failed fill", row));
      if (writes_to(2, row) != 0) fail($sformatf("tb_corner_fill_merge: row %0d written after its failed fill", row));

      // The next request misses again and sees memory without the dropped updates
      ref_model.poison_key(tb.key_of(2, row), 1'b0);
      tb.read_counter(2, CTR_MISS, misses);
      send_group(2, row, patterns[patterns.size() - 1 - index]);
      tb.drain("group after the failed fill");
      tb.expect_delta("group after the failed fill", 2, CTR_MISS, misses, 1);
    end

    // A failed fill over a dirty victim leaves the victim resident and dirty
    $display("tb_corner_fill_merge: failed fill whose victim is dirty");
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);
    for (int round = 0; round < 4; round++) begin
      row_t victim, row;
      victim = row_t'(700 + round);
      row = tb.row_in_set(3, tb.set_of(3, victim), row_t'(400000 + 1000 * round));
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 3, 3, 100000);
      tb.u_apb.set_way_mask(3, 16'h0000);
      repeat (3) begin
        tb.lookup(3, 3, row);
        tb.drain("estimate of the missing row");
      end
      tb.u_apb.set_way_mask(3, 16'h0001);
      tb.update(3, 3, victim, random_payload(1'b0));
      tb.drain("dirty victim");
      tb.u_mem.inject_read_error_once(ref_model.row_addr(3, row), AXI_SLVERR);
      ref_model.poison_key(tb.key_of(3, row), 1'b1);
      send_group(3, row, round % 2 ? "LUL" : "ULU");
      tb.drain("failed fill over a dirty victim");
      expect_fill_log("failed fill over a dirty victim", 3, 3, row);
      if (data_ram_way(3, victim) != 0) fail($sformatf("tb_corner_fill_merge: victim %0d left way 0", victim));
      if (writes_to(3, victim) != 0) fail($sformatf("tb_corner_fill_merge: victim %0d written back", victim));
      ref_model.poison_key(tb.key_of(3, row), 1'b0);
      tb.read_counter(3, CTR_HIT, hits);
      tb.lookup(3, 3, victim);
      tb.update(3, 3, victim, random_payload(1'b0));
      tb.drain("victim after the failed fill");
      tb.expect_delta("victim after the failed fill", 3, CTR_HIT, hits, 2);
    end
    tb.u_apb.set_way_mask(3, 16'hFFFF);

    // A second lookup swept across the end of the failed fill merges or misses anew
    $display("tb_corner_fill_merge: second lookup swept across the failed fill");
    tb.u_mem.read_latency_min = 120;
    tb.u_mem.read_latency_max = 120;
    poisoned = ref_model.answered[OP_LOOKUP][ST_POISON];
    for (int delay = 0; delay <= 160; delay += 4) begin
      row_t row;
      row = row_t'(1200 + delay);
      tb.u_mem.inject_read_error_once(ref_model.row_addr(0, row), AXI_SLVERR);
      ref_model.poison_key(tb.key_of(0, row), 1'b1);
      tb.lookup(0, 0, row);
      repeat (2) @(posedge tb.clk);
      ref_model.poison_key(tb.key_of(0, row), 1'b0);
      ref_model.maybe_poison_key(tb.key_of(0, row), 1'b1);
      tb.lookup(0, 0, row, delay);
      tb.drain("swept lookup");
      if (ref_model.answered[OP_LOOKUP][ST_POISON] > poisoned + 1) $display("tb_corner_fill_merge: lookup %0d cycles later merged", delay);
      poisoned = ref_model.answered[OP_LOOKUP][ST_POISON];
      ref_model.maybe_poison_key(tb.key_of(0, row), 1'b0);
      tb.u_apb.write(RegErrClear, 32'h1);
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

// Data errors in the data array, the error log and the poison store

`ifdef BZT_LAYOUT
  `define BZT_POISON_SHARE 4
`else
  `define BZT_POISON_SHARE 2
`endif

module tb_data_errors;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

`include "bzt_data_backdoor.svh"

  localparam int PoisonShare = `BZT_POISON_SHARE;

`include "bzt_aw_count.svh"

  // Check the error log, its count and the interrupt, then clear them. An overflow of -1 is not
  // checked.
  task automatic expect_log(input string what, input err_code_e code, input int tenant,
                            input int table_id, input row_t row, input int count_min,
                            input int count_max, input int overflow);
    logic [31:0] status, logged_row, count, irq_status;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    tb.u_apb.read(RegErrCount, count);
    tb.u_apb.read(RegIrqStatus, irq_status);
    if (!status[0] || status[7:4] != code || status[10:8] != tenant || status[21:16] != table_id ||
        logged_row[27:0] != row) begin
      fail($sformatf("tb_data_errors: %s: log %h row %0d, expected code %0d tenant %0d table %0d row %0d",
                     what, status, logged_row[27:0], code, tenant, table_id, row));
    end
    if (overflow >= 0 && status[1] != overflow[0]) begin
      fail($sformatf("tb_data_errors: %s: overflow %0d, expected %0d", what, status[1], overflow));
    end
    if (int'(count) < count_min || int'(count) > count_max) begin
      fail($sformatf("tb_data_errors: %s: ERR_COUNT %0d, expected %0d to %0d", what, count, count_min,
                     count_max));
    end
    if (!irq_status[0] || tb.irq !== 1'b1) begin
      fail($sformatf("tb_data_errors: %s: error interrupt not raised (IRQ_STATUS %h, irq %b)", what,
                     irq_status, tb.irq));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h1);
    @(posedge tb.clk);
    if (tb.irq !== 1'b0) fail($sformatf("tb_data_errors: %s: interrupt still high after its clear", what));
  endtask

  task automatic expect_no_error(input string what);
    logic [31:0] status, count, irq_status;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrCount, count);
    tb.u_apb.read(RegIrqStatus, irq_status);
    if (status != 0 || count != 0 || irq_status[0] || tb.irq !== 1'b0) begin
      fail($sformatf("tb_data_errors: %s: unexpected error, ERR_STATUS %h ERR_COUNT %0d IRQ_STATUS %h",
                     what, status, count, irq_status));
    end
  endtask

  task automatic expect_corrected(input string what, input int expected_min, input int expected_max);
    logic [31:0] corrected;
    tb.u_apb.read(RegEccCorrected, corrected);
    if (int'(corrected) < expected_min || int'(corrected) > expected_max) begin
      fail($sformatf("tb_data_errors: %s: ECC_CORRECTED %0d, expected %0d to %0d", what, corrected,
                     expected_min, expected_max));
    end
    tb.u_apb.write(RegEccCorrected, 32'h0);
  endtask

  function automatic void expect_no_write(input string what, input int table_id, input row_t row);
    if (writes_to(table_id, row) != 0) begin
      fail($sformatf("tb_data_errors: %s: %0d writes of table %0d row %0d reached memory", what,
                     writes_to(table_id, row), table_id, row));
    end
    if (tb.u_mem.row_written(ref_model.row_addr(table_id, row))) begin
      fail($sformatf("tb_data_errors: %s: memory row of table %0d row %0d was written", what, table_id,
                     row));
    end
  endfunction

  // Flip one or two bits of a word and report the ways changed
  task automatic flip(input int table_id, input row_t row, input int beat, input int word,
                      input int bits[$], output int ways[$]);
    if (data_ram_flip(table_id, row, beat, word, bits, ways) != 1) begin
      fail($sformatf("tb_data_errors: table %0d row %0d held in %0d ways", table_id, row, ways.size()));
    end
  endtask

  // Clear a table's poison and take its row from memory again
  task automatic clear_poison(input int table_id, input row_t rows[$]);
    tb.u_apb.poison_clear(table_id, 1'b0, 200000);
    foreach (rows[index]) begin
      ref_model.poison_key(tb.key_of(table_id, rows[index]), 1'b0);
      ref_model.forget_row(ref_model.row_addr(table_id, rows[index]));
    end
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // Single-bit errors are corrected and counted, and raise no error
  task automatic single_bit();
    int ways[$];
    int hits;
    $display("tb_data_errors: single-bit errors");
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_t row;
      row = row_t'(10 + beat);
      tb.lookup(0, 0, row);
      tb.drain("single-bit placement");
      expect_corrected("before the flip", 0, 0);
      flip(0, row, beat, (2 * beat + 1) % 8, '{(13 * beat + 3) % 64}, ways);
      tb.read_counter(0, CTR_HIT, hits);
      tb.lookup(0, 0, row);
      tb.drain("single-bit lookup");
      expect_corrected($sformatf("lookup, beat %0d", beat), 1, 1);
      tb.expect_delta("single-bit lookup", 0, CTR_HIT, hits, 1);
      expect_no_error("single-bit lookup");
    end

    // A flipped check bit
    tb.lookup(0, 0, 20);
    tb.drain("check bit placement");
    flip(0, 20, 1, 7, '{66}, ways);
    tb.lookup(0, 0, 20);
    tb.drain("check bit lookup");
    expect_corrected("check bit", 1, 1);
    expect_no_error("check bit");
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // Single-bit errors under a flush and an update
  task automatic single_bit_writes();
    int ways[$];
    $display("tb_data_errors: single-bit errors under a flush and an update");

    // A dirty row flushed with a single-bit error reaches memory corrected
    tb.update(0, 0, 21, random_payload(1'b0));
    tb.drain("dirty row");
    expect_corrected("before the flush", 0, 0);
    flip(0, 21, 2, 0, '{5}, ways);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    expect_corrected("flush read", 1, 1);
    if (tb.u_mem.peek_row(ref_model.row_addr(0, 21)) !== model_row(0, 21)) begin
      fail("tb_data_errors: flushed row with a corrected word differs in memory");
    end
    expect_no_error("flush read");

    // An update hit on a corrected word accumulates on the corrected value
    tb.lookup(0, 0, 22);
    tb.drain("update placement");
    flip(0, 22, 3, 4, '{40}, ways);
    tb.update(0, 0, 22, random_payload(1'b0));
    tb.lookup(0, 0, 22);
    tb.drain("single-bit update");
    expect_corrected("update hit", 1, 2);
    expect_no_error("single-bit update");
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // A lookup hit on an uncorrectable word returns POISON on its last beat
  task automatic lookup_hit();
    int ways[$];
    int hits, misses;
    $display("tb_data_errors: uncorrectable word on a lookup hit, each beat");
    for (int pass = 0; pass < 2; pass++) begin
      tb.u_port.ready_percent = pass == 0 ? 100 : 40;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        row_t row;
        row = row_t'(100 + 4 * pass + beat);
        tb.lookup(1, 1, row);
        tb.drain("lookup placement");
        flip(1, row, beat, (beat + 3) % 8, '{beat, beat + 20}, ways);
        ref_model.poison_key(tb.key_of(1, row), 1'b1);
        tb.read_counter(1, CTR_HIT, hits);
        tb.lookup(1, 1, row);
        tb.drain("lookup of the bad word");
        expect_log($sformatf("lookup hit, beat %0d", beat), ERR_ECC_UNCORR, 1, 1, row, 1, 1, 0);
        tb.expect_delta("lookup hit", 1, CTR_HIT, hits, 1);

        // The row stays and keeps answering POISON until it leaves the cache
        tb.lookup(1, 1, row);
        tb.drain("second lookup of the bad word");
        expect_log("second lookup", ERR_ECC_UNCORR, 1, 1, row, 1, 1, 0);
        tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 1, 1, 100000);
        ref_model.poison_key(tb.key_of(1, row), 1'b0);
        tb.read_counter(1, CTR_MISS, misses);
        tb.lookup(1, 1, row);
        tb.drain("lookup after the invalidate");
        tb.expect_delta("lookup after the invalidate", 1, CTR_MISS, misses, 1);
        expect_no_error("lookup after the invalidate");
        expect_no_write("clean row with a bad word", 1, row);
      end
    end
    tb.u_port.ready_percent = 100;
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // An update hit on an uncorrectable word is dropped with POISON, alone or in a chain
  task automatic update_hit();
    int ways[$];
    $display("tb_data_errors: uncorrectable word on an update hit, each beat");
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_t row;
      row = row_t'(200 + beat);
      if (beat % 2 == 0) tb.lookup(2, 2, row);
      else tb.update(2, 2, row, random_payload(1'b0));
      tb.drain("update placement");
      flip(2, row, beat, (beat + 5) % 8, '{beat + 1, 60}, ways);
      ref_model.poison_key(tb.key_of(2, row), 1'b1);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.drain("update of the bad word");
      expect_log($sformatf("update hit, beat %0d", beat), ERR_ECC_UNCORR, 2, 2, row, 1, 1, 0);

      // Repair the word: the row must be as before the dropped update
      data_ram_unflip(2, row, ways, beat, (beat + 5) % 8, '{beat + 1, 60});
      ref_model.poison_key(tb.key_of(2, row), 1'b0);
      tb.lookup(2, 2, row);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.lookup(2, 2, row);
      tb.drain("repaired row");
      expect_no_error("repaired row");
    end

    $display("tb_data_errors: uncorrectable word under a chain of updates in consecutive slots");
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_t row;
      row = row_t'(210 + beat);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.drain("chain placement");
      flip(2, row, beat, 7 - beat, '{0, 63}, ways);
      ref_model.poison_key(tb.key_of(2, row), 1'b1);
      for (int link = 0; link < 3; link++) tb.update(2, 2, row, random_payload(1'b0));
      tb.lookup(2, 2, row);
      tb.drain("chain of updates");
      expect_log($sformatf("update chain, beat %0d", beat), ERR_ECC_UNCORR, 2, 2, row, 1, 4, -1);
      data_ram_unflip(2, row, ways, beat, 7 - beat, '{0, 63});
      ref_model.poison_key(tb.key_of(2, row), 1'b0);
      tb.lookup(2, 2, row);
      tb.update(2, 2, row, random_payload(1'b0));
      tb.lookup(2, 2, row);
      tb.drain("row after the chain");
      expect_no_error("row after the chain");
    end
    tb.u_apb.write(RegIrqStatus, 32'h3);
  endtask

  // Dirty victim read for write-back: the write is suppressed and the key poisoned
  task automatic dirty_victim();
    int ways[$];
    $display("tb_data_errors: uncorrectable word in a dirty victim, each beat");
    tb.u_apb.set_way_mask(3, 16'h0001);
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);

    // Keep AWREADY high, so that a write the block offered would be taken at once
    tb.u_mem.aw_ready_percent = 100;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_t row, other;
      int set, admits;
      row = row_t'(300 + 16 * beat);
      set = tb.set_of(3, row);
      other = tb.row_in_set(3, set, row_t'(100000 + 1000 * beat));
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 3, 3, 100000);
      tb.update(3, 3, row, random_payload(1'b0));
      tb.drain("dirty victim placement");
      flip(3, row, beat, beat, '{10, 11}, ways);
      ref_model.poison_key(tb.key_of(3, row), 1'b1);

      // Look the other row up until it is admitted over the dirty one
      tb.read_counter(3, CTR_ADMIT, admits);
      for (int attempt = 0; attempt < 4; attempt++) begin
        int now;
        tb.lookup(3, 3, other);
        tb.drain("evicting lookup");
        tb.read_counter(3, CTR_ADMIT, now);
        if (now != admits) break;
      end
      expect_log($sformatf("dirty victim, beat %0d", beat), ERR_ECC_UNCORR, 3, 3, row, 2, 2, 1);
      expect_no_write("dirty victim", 3, row);

      // The key answers POISON until cleared, then memory's older copy returns
      tb.lookup(3, 3, row);
      tb.update(3, 3, row, random_payload(1'b0));
      tb.lookup(3, 3, row);
      tb.drain("poisoned key");
      expect_no_error("poisoned key");
      clear_poison(3, '{row});
      tb.lookup(3, 3, row);
      tb.drain("cleared key");
      expect_no_write("cleared key", 3, row);
      expect_no_error("cleared key");
    end
    tb.u_apb.set_way_mask(3, 16'hFFFF);
    tb.u_mem.aw_ready_percent = 80;
  endtask

  // Flush read of a dirty row: the write is suppressed and the key poisoned
  task automatic flush_read();
    int ways[$];
    $display("tb_data_errors: uncorrectable word in a flushed dirty row, each beat");
    tb.u_mem.aw_ready_percent = 100;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      row_t row;
      row = row_t'(400 + beat);
      tb.update(0, 0, row, random_payload(1'b0));
      tb.update(0, 0, row_t'(410 + beat), random_payload(1'b0));
      tb.drain("flush placement");
      flip(0, row, beat, 3, '{30, 31}, ways);
      ref_model.poison_key(tb.key_of(0, row), 1'b1);
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
      expect_log($sformatf("flush read, beat %0d", beat), ERR_ECC_UNCORR, 0, 0, row, 2, 2, 1);
      expect_no_write("flush read", 0, row);
      if (tb.u_mem.peek_row(ref_model.row_addr(0, row_t'(410 + beat))) !== model_row(0, row_t'(410 + beat))) begin
        fail("tb_data_errors: the good row of the same flush is not in memory");
      end
      tb.lookup(0, 0, row);
      tb.update(0, 0, row, random_payload(1'b0));
      tb.drain("poisoned key after flush");
      expect_no_error("poisoned key after flush");
      clear_poison(0, '{row});
      tb.lookup(0, 0, row);
      tb.update(0, 0, row, random_payload(1'b0));
      tb.lookup(0, 0, row);
      tb.drain("cleared key after flush");
      expect_no_error("cleared key after flush");
    end
    tb.u_mem.aw_ready_percent = 80;
  endtask

  // A request of the victim swept across the eviction, so that it hits the row, copies it from the
  // write-back entry or finds the key poisoned. Every outcome is POISON and nothing reaches memory.
  task automatic writeback_copy();
    int ways[$];
    int iteration;
    $display("tb_data_errors: request of a dirty victim with a bad word swept across its eviction");
    tb.u_apb.set_way_mask(1, 16'h0001);
    tb.u_mem.read_latency_min = 100;
    tb.u_mem.read_latency_max = 100;
    tb.u_mem.ar_ready_percent = 100;
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);
    iteration = 0;
    for (int delay = 84; delay <= 150; delay += 2) begin
      row_t row, other;
      int set, admits;
      row = row_t'(1000 + 40 * iteration);
      set = tb.set_of(1, row);
      other = tb.row_in_set(1, set, row_t'(100000 + 1000 * iteration));
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 1, 1, 100000);
      tb.update(1, 1, row, random_payload(1'b0));
      tb.drain("copy placement");
      flip(1, row, iteration % BeatsPerRow, iteration % 8, '{iteration % 64, 64 + iteration % 8}, ways);
      ref_model.poison_key(tb.key_of(1, row), 1'b1);
      tb.read_counter(1, CTR_ADMIT, admits);
      tb.lookup(1, 1, other);
      if (iteration % 2 == 0) tb.lookup(1, 1, row, delay);
      else tb.update(1, 1, row, random_payload(1'b0), delay);
      tb.drain("request across the eviction");
      tb.expect_delta($sformatf("admission over the dirty victim, delay %0d", delay), 1, CTR_ADMIT, admits, 1);
      expect_log($sformatf("copy sweep, delay %0d", delay), ERR_ECC_UNCORR, 1, 1, row, 2, 3, 1);
      expect_no_write("copy sweep", 1, row);
      clear_poison(1, '{row});
      tb.lookup(1, 1, row);
      tb.drain("cleared key after the sweep");
      expect_no_error("cleared key after the sweep");
      iteration++;
    end
    tb.u_apb.set_way_mask(1, 16'hFFFF);
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.u_mem.ar_ready_percent = 80;
  endtask

  // The write error and the table poisoning of one B are two events of one cycle. The log keeps
  // WRITE, and POISON_FULL sets the overflow, so the count is exactly two.
  task automatic expect_share_full(input row_t row);
    expect_log("share full", ERR_WRITE, 2, 2, row, 2, 2, 1);
  endtask

  // One tenant's failing writes fill its poison share and poison its table, while another
  // tenant's writes keep completing
  task automatic poison_share();
    row_t failing[$];
    row_t poisoned_rows[$];
    $display("tb_data_errors: poison store share of tenant 2 filled by write errors, %0d keys",
             PoisonShare);
    for (int index = 0; index <= PoisonShare; index++) failing.push_back(row_t'(600 + index));
    tb.u_mem.add_error_range(ref_model.row_addr(2, 600), ref_model.row_addr(2, row_t'(600 + PoisonShare)) + 255,
                             AXI_SLVERR, 1'b1);
    for (int index = 0; index < PoisonShare; index++) begin
      tb.update(2, 2, failing[index], random_payload(1'b0));
      for (int other = 0; other < 40; other++) tb.update(3, 3, row_t'(700 + other % 16), random_payload(1'b0));
      tb.drain("failing write");
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 2, 2, 100000);
      ref_model.poison_key(tb.key_of(2, failing[index]), 1'b1);
      expect_log($sformatf("write error %0d", index), ERR_WRITE, 2, 2, failing[index], 1, 1, 0);
    end

    // The next failing write finds the share full and poisons the table
    tb.update(2, 2, failing[PoisonShare], random_payload(1'b0));
    tb.drain("write past the share");
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 2, 2, 100000);
    expect_share_full(failing[PoisonShare]);
    poisoned_rows = failing;
    for (int row = 620; row < 628; row++) poisoned_rows.push_back(row_t'(row));
    foreach (poisoned_rows[index]) ref_model.poison_key(tb.key_of(2, poisoned_rows[index]), 1'b1);
    foreach (poisoned_rows[index]) begin
      tb.lookup(2, 2, poisoned_rows[index]);
      tb.update(2, 2, poisoned_rows[index], random_payload(1'b0));
    end

    // Tenant 3 keeps writing, flushing and failing with its own share
    for (int other = 0; other < 200; other++) begin
      if (other % 3 == 0) tb.lookup(3, 3, row_t'(700 + other % 24));
      else tb.update(3, 3, row_t'(700 + other % 24), random_payload(1'b0));
    end
    tb.drain("traffic beside the poisoned table");
    expect_no_error("traffic beside the poisoned table");
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 3, 3, 100000);
    for (int row = 700; row < 724; row++) begin
      if (tb.u_mem.peek_row(ref_model.row_addr(3, row_t'(row))) !== model_row(3, row_t'(row))) begin
        fail($sformatf("tb_data_errors: table 3 row %0d not in memory after its flush", row));
      end
    end
    tb.u_mem.inject_write_error_once(ref_model.row_addr(3, 740), AXI_SLVERR);
    tb.update(3, 3, 740, random_payload(1'b0));
    tb.drain("tenant 3 failing write");
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 3, 3, 100000);
    expect_log("tenant 3 write error", ERR_WRITE, 3, 3, 740, 1, 1, 0);
    ref_model.poison_key(tb.key_of(3, 740), 1'b1);
    tb.lookup(3, 3, 740);
    tb.lookup(3, 3, 741);
    tb.update(3, 3, 741, random_payload(1'b0));
    tb.lookup(3, 3, 741);
    tb.drain("tenant 3 after its write error");
    expect_no_error("tenant 3 after its write error");

    // Clear both tables
    tb.u_mem.clear_errors();
    clear_poison(2, poisoned_rows);
    clear_poison(3, '{740});
    foreach (poisoned_rows[index]) tb.lookup(2, 2, poisoned_rows[index]);
    tb.lookup(3, 3, 740);
    tb.drain("after the clears");
    expect_no_error("after the clears");
  endtask

  initial begin
    tb.setup("tb_data_errors", 4_000_000, 1 << 20);
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqEnable, 32'h1);

    single_bit();
    lookup_hit();
`ifndef BZT_INFER
    single_bit_writes();
    update_hit();
    dirty_victim();
    flush_read();
    writeback_copy();
    poison_share();
`endif

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

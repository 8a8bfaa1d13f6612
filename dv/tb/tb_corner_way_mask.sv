// Way mask shrunk while dirty rows live in the removed ways

module tb_corner_way_mask;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

`include "bzt_data_backdoor.svh"

  localparam logic [15:0] NarrowMask = 16'h000F;
  localparam logic [15:0] OtherMask = 16'hFFF0;

`include "bzt_aw_count.svh"

  // Way of a row that must be resident, found by its value in the data array
  function automatic int way_of(input int table_id, input row_t row, input string what);
    int way;
    way = data_ram_way(table_id, row);
    if (way < 0) fail($sformatf("tb_corner_way_mask: %s: table %0d row %0d is not in its set", what, table_id, row));
    return way;
  endfunction

  initial begin
    row_t dirty[16];
    row_t fresh[$];
    row_t other_rows[$];
    int set, hits, misses, wb_bytes, count;
    tb.setup("tb_corner_way_mask", 2_000_000, 1 << 20);
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);

    // Fill one set of tenant 0 with sixteen dirty rows, one a way
    set = tb.set_of(0, 100);
    dirty[0] = 100;
    for (int way = 1; way < 16; way++) dirty[way] = tb.row_in_set(0, set, dirty[way-1] + 1);
    $display("tb_corner_way_mask: sixteen dirty rows in set %0d", set);
    foreach (dirty[way]) tb.update(0, 0, dirty[way], random_payload(1'b0));
    tb.drain("dirty rows");
    foreach (dirty[way]) begin
      if (way_of(0, dirty[way], "fill") != way) begin
        fail($sformatf("tb_corner_way_mask: row %0d in way %0d, expected the lowest free way %0d", dirty[way],
                       data_ram_way(0, dirty[way]), way));
      end
    end

    // Shrink the mask to ways 3:0. Rows in the removed ways still hit with their updates
    $display("tb_corner_way_mask: mask shrunk to %h", NarrowMask);
    tb.u_apb.set_way_mask(0, NarrowMask);
    tb.read_counter(0, CTR_HIT, hits);
    tb.read_counter(0, CTR_MISS, misses);
    for (int way = 4; way < 16; way++) begin
      tb.lookup(0, 0, dirty[way]);
      tb.update(0, 0, dirty[way], random_payload(1'b0));
    end
    tb.drain("hits in removed ways");
    tb.expect_delta("hits in removed ways", 0, CTR_HIT, hits, 24);
    tb.expect_delta("hits in removed ways", 0, CTR_MISS, misses, 0);

    // New rows allocate only in ways 3:0 and evict only the rows there
    $display("tb_corner_way_mask: new rows of tenant 0 in the set");
    fresh.push_back(tb.row_in_set(0, set, 50000));
    for (int index = 1; index < 12; index++) fresh.push_back(tb.row_in_set(0, set, fresh[index-1] + 1));
    foreach (fresh[index]) begin
      tb.lookup(0, 0, fresh[index]);
      tb.lookup(0, 0, fresh[index]);
      tb.update(0, 0, fresh[index], random_payload(1'b0));
      tb.drain("new row");
      count = data_ram_way(0, fresh[index]);
      if (count >= 4) fail($sformatf("tb_corner_way_mask: new row %0d allocated in way %0d outside mask %h",
                                     fresh[index], count, NarrowMask));
    end
    for (int way = 0; way < 4; way++) begin
      if (writes_to(0, dirty[way]) == 0) fail($sformatf("tb_corner_way_mask: dirty row %0d in way %0d was not written back on eviction",
                                                          dirty[way], way));
    end
    tb.read_counter(0, CTR_HIT, hits);
    tb.read_counter(0, CTR_MISS, misses);
    for (int way = 4; way < 16; way++) begin
      if (way_of(0, dirty[way], "after new rows") != way) fail("tb_corner_way_mask: a row in a removed way moved");
      if (writes_to(0, dirty[way]) != 0) fail($sformatf("tb_corner_way_mask: row %0d in removed way %0d written before any flush",
                                                          dirty[way], way));
      tb.lookup(0, 0, dirty[way]);
    end
    tb.drain("rows in removed ways after new rows");
    tb.expect_delta("rows in removed ways after new rows", 0, CTR_HIT, hits, 12);
    tb.expect_delta("rows in removed ways after new rows", 0, CTR_MISS, misses, 0);

    // A flush writes the rows of the removed ways back and leaves them resident
    $display("tb_corner_way_mask: flush of table 0");
    tb.read_counter(0, CTR_WB_ROW, wb_bytes);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, 0, 0, 100000);
    for (int way = 4; way < 16; way++) begin
      if (writes_to(0, dirty[way]) != 1) fail($sformatf("tb_corner_way_mask: row %0d written %0d times by the flush",
                                                          dirty[way], writes_to(0, dirty[way])));
      if (tb.u_mem.peek_row(ref_model.row_addr(0, dirty[way])) !== model_row(0, dirty[way])) begin
        fail($sformatf("tb_corner_way_mask: row %0d differs in memory after the flush", dirty[way]));
      end
    end
    tb.read_counter(0, CTR_HIT, hits);
    for (int way = 4; way < 16; way++) tb.update(0, 0, dirty[way], random_payload(1'b0));
    tb.drain("updates after the flush");
    tb.expect_delta("updates after the flush", 0, CTR_HIT, hits, 12);

    // Tenant 1, allowed ways 15:4, evicts the dirty rows of the removed ways
    $display("tb_corner_way_mask: tenant 1 on ways %h evicts the rows of the removed ways", OtherMask);
    tb.u_apb.set_way_mask(1, OtherMask);
    other_rows.push_back(tb.row_in_set(1, set, 1000));
    for (int index = 1; index < 24; index++) other_rows.push_back(tb.row_in_set(1, set, other_rows[index-1] + 1));
    foreach (other_rows[index]) begin
      // Each lookup that is not admitted still raises the row's estimate
      for (int attempt = 0; attempt < 6; attempt++) begin
        tb.lookup(1, 1, other_rows[index]);
        tb.drain("row of tenant 1");
        if (data_ram_way(1, other_rows[index]) >= 0) break;
      end
      count = data_ram_way(1, other_rows[index]);
      if (count >= 0 && count < 4) fail($sformatf("tb_corner_way_mask: tenant 1 row %0d allocated in way %0d outside mask %h",
                                                  other_rows[index], count, OtherMask));
    end
    count = 0;
    for (int way = 4; way < 16; way++) if (writes_to(0, dirty[way]) == 2) count++;
    $display("tb_corner_way_mask: %0d of 12 rows in removed ways written back on eviction", count);
    if (count == 0) fail("tb_corner_way_mask: no row of a removed way was evicted by tenant 1");
    for (int way = 4; way < 16; way++) begin
      if (writes_to(0, dirty[way]) == 2 && data_ram_way(0, dirty[way]) >= 0) begin
        fail($sformatf("tb_corner_way_mask: evicted row %0d still found in the set", dirty[way]));
      end
    end

    // Every row reads back with its updates
    foreach (dirty[way]) tb.lookup(0, 0, dirty[way]);
    foreach (fresh[index]) tb.lookup(0, 0, fresh[index]);
    tb.drain("read back");

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule

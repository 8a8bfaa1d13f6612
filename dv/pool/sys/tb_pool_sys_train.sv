// Zipf bags through the training engine into the training cache

module tb_pool_sys_train;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;

  tb_pool_sys tb ();

  initial begin
    tb.start("tb_pool_sys_train", 6_000_000);
    tb.load_case("dv/tests/cases/pool_sys_train.txt");
    tb.configure();

    // Under traffic, flush one table at a third of the bags and invalidate another at two thirds,
    // so that later lookups refetch rows that earlier updates wrote back
    fork
      begin
        wait (tb.bags_out >= tb.bags_total / 3);
        $display("tb_pool_sys_train: table flush under traffic at cycle %0d", cycle);
        tb.maintain(MAINT_FLUSH, SCOPE_TABLE, tb.tables[0].table_id);
        wait (tb.bags_out >= 2 * tb.bags_total / 3);
        $display("tb_pool_sys_train: table invalidate under traffic at cycle %0d", cycle);
        tb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, tb.tables[tb.tables.size()-1].table_id);
      end
      tb.wait_bags(5_000_000);
    join

    // Write every dirty row back, then compare the memory with the generator
    tb.maintain(MAINT_FLUSH, SCOPE_ALL, 0);
    tb.check_image();
    tb.check_counters();
    tb.finish();
  end

endmodule

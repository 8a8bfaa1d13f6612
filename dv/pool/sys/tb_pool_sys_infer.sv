// Zipf forward bags through the inference engine into the inference cache

module tb_pool_sys_infer;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;

  tb_pool_sys tb ();

  initial begin
    tb.start("tb_pool_sys_infer", 6_000_000);
    tb.load_case("dv/tests/cases/pool_sys_infer.txt");
    tb.configure();
    tb.wait_bags(5_000_000);

    // Nothing is written on a read-only cache
    tb.check_image();
    tb.check_counters();
    tb.finish();
  end

endmodule

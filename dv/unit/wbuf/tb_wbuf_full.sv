// Write-back buffer unit test at full size

module tb_wbuf_full;
  import bzt_pkg::*;

  tb_wbuf #(
      .NumTenants (MaxTenants),
      .NumTrackers(MaxTrackers),
      .Name       ("tb_wbuf_full")
  ) u_tb ();

endmodule

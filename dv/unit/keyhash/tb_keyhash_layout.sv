// Key hash test at layout size

module tb_keyhash_layout;

  tb_keyhash #(
      .NumTenants(bzt_pkg::LayoutTenants),
      .NumSets   (bzt_pkg::LayoutSets),
      .Name      ("tb_keyhash_layout")
  ) u_test ();

endmodule

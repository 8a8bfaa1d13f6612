// Adagrad engine register file test at layout size

module tb_ada_csr_layout;

  tb_ada_csr #(
      .NumTenants(bzt_pkg::LayoutTenants),
      .StateRows (bzt_ada_pkg::LayoutStateRows),
      .Name      ("tb_ada_csr_layout")
  ) u_test ();

endmodule

// Adagrad engine top-level smoke test at full size

module tb_ada_smoke_full;

  tb_ada_smoke #(
      .NumTenants(bzt_pkg::MaxTenants),
      .StateRows (bzt_ada_pkg::MaxStateRows),
      .Name      ("tb_ada_smoke_full")
  ) u_test ();

endmodule

// Register file test at layout size

module tb_csr_layout;

  tb_csr #(
      .NumTenants (bzt_pkg::LayoutTenants),
      .NumSets    (bzt_pkg::LayoutSets),
      .NumMshrs   (bzt_pkg::LayoutMshrs),
      .NumRespRows(bzt_pkg::LayoutRespRows),
      .Training   (1'b0),
      .Name       ("tb_csr_layout")
  ) u_test ();

endmodule

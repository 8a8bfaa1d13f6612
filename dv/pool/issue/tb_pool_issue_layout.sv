// Pooling issue test at the layout size

module tb_pool_issue_layout;

  tb_pool_issue #(
      .NumSlots  (bzt_pool_pkg::LayoutSlots),
      .NumTenants(bzt_pkg::LayoutTenants),
      .Name      ("tb_pool_issue_layout")
  ) u_test ();

endmodule

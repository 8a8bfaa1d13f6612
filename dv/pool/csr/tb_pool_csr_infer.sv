// Pooling engine register file test, inference build at layout size

module tb_pool_csr_infer;

  tb_pool_csr #(
      .Training  (1'b0),
      .NumSlots  (bzt_pool_pkg::LayoutSlots),
      .NumTenants(bzt_pkg::LayoutTenants),
      .Name      ("tb_pool_csr_infer")
  ) u_test ();

endmodule

// Pooling issue test of the inference build

module tb_pool_issue_infer;

  tb_pool_issue #(
      .Training(1'b0),
      .Name    ("tb_pool_issue_infer")
  ) u_test ();

endmodule

// Pooling engine intake and framing test, inference build

module tb_pool_cmd_infer;

  tb_pool_cmd #(
      .Training(1'b0),
      .Name    ("tb_pool_cmd_infer")
  ) u_test ();

endmodule

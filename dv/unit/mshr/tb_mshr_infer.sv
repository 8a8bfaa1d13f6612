// MSHR unit test, inference build

module tb_mshr_infer;

  tb_mshr #(
      .Training(1'b0),
      .Name    ("tb_mshr_infer")
  ) u_test ();

endmodule

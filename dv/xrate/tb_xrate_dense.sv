// Top of the xrate_dense test
module tb_xrate_dense;
  tb_xrate #(
      .TEST("dense"),
      .NAME("xrate_dense")
  ) u_tb ();
endmodule

// Top of the xrate_ratio test
module tb_xrate_ratio;
  tb_xrate #(
      .TEST("ratio"),
      .NAME("xrate_ratio")
  ) u_tb ();
endmodule

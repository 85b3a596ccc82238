// Top of the xrate_second test
module tb_xrate_second;
  tb_xrate #(
      .TEST("second"),
      .NAME("xrate_second")
  ) u_tb ();
endmodule

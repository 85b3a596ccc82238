// Top of the xrate_early test
module tb_xrate_early;
  tb_xrate #(
      .TEST("early"),
      .NAME("xrate_early")
  ) u_tb ();
endmodule

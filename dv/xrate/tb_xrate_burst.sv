// Top of the xrate_burst test
module tb_xrate_burst;
  tb_xrate #(
      .TEST("burst"),
      .NAME("xrate_burst")
  ) u_tb ();
endmodule

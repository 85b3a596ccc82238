// Top of the xrate_disable test
module tb_xrate_disable;
  tb_xrate #(
      .TEST("disable"),
      .NAME("xrate_disable")
  ) u_tb ();
endmodule

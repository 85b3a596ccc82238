// Top of the xrate_hold test
module tb_xrate_hold;
  tb_xrate #(
      .TEST("hold"),
      .NAME("xrate_hold")
  ) u_tb ();
endmodule

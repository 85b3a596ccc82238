// Top of the xrate_pair test
module tb_xrate_pair;
  tb_xrate #(
      .TEST("collide"),
      .NAME("xrate_pair")
  ) u_tb ();
endmodule

// Top of the xrate_flip test
module tb_xrate_flip;
  tb_xrate #(
      .TEST("flip"),
      .NAME("xrate_flip")
  ) u_tb ();
endmodule

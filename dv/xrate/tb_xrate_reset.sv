// Top of the xrate_reset test
module tb_xrate_reset;
  tb_xrate #(
      .TEST("reset"),
      .NAME("xrate_reset")
  ) u_tb ();
endmodule

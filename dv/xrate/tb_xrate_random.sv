// Top of the xrate_random test
module tb_xrate_random;
  tb_xrate #(
      .TEST("random"),
      .NAME("xrate_random")
  ) u_tb ();
endmodule

// Top of the xrate_clamp test
module tb_xrate_clamp;
  tb_xrate #(
      .TEST("clamp"),
      .NAME("xrate_clamp")
  ) u_tb ();
endmodule

// Top of the xrate_mixed test
module tb_xrate_mixed;
  tb_xrate #(
      .TEST("mixed"),
      .NAME("xrate_mixed")
  ) u_tb ();
endmodule

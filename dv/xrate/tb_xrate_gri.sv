// Top of the xrate_gri test
module tb_xrate_gri;
  tb_xrate #(
      .TEST("gri"),
      .NAME("xrate_gri")
  ) u_tb ();
endmodule

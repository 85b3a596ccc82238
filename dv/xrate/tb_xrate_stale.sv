// Top of the xrate_stale test
module tb_xrate_stale;
  tb_xrate #(
      .TEST("stale"),
      .NAME("xrate_stale")
  ) u_tb ();
endmodule

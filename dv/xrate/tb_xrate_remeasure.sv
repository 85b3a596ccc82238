// Top of the xrate_remeasure test
module tb_xrate_remeasure;
  tb_xrate #(
      .TEST("remeasure"),
      .NAME("xrate_remeasure")
  ) u_tb ();
endmodule

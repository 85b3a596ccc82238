// Top of the xrate_order test
module tb_xrate_order;
  tb_xrate #(
      .TEST("order"),
      .NAME("xrate_order")
  ) u_tb ();
endmodule

// Top of the xrate_pending test
module tb_xrate_pending;
  tb_xrate #(
      .TEST("pending"),
      .NAME("xrate_pending")
  ) u_tb ();
endmodule

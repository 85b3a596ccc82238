// Top of the xrate_lock test
module tb_xrate_lock;
  tb_xrate #(
      .TEST("lock"),
      .NAME("xrate_lock")
  ) u_tb ();
endmodule

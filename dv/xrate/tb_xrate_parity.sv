// Top of the xrate_parity test
module tb_xrate_parity;
  tb_xrate #(
      .TEST("parity"),
      .NAME("xrate_parity")
  ) u_tb ();
endmodule

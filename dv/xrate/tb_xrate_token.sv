// Top of the xrate_token test
module tb_xrate_token;
  tb_xrate #(
      .TEST("token"),
      .NAME("xrate_token")
  ) u_tb ();
endmodule

// Top of the xrate_limit test
module tb_xrate_limit;
  tb_xrate #(
      .TEST("limit"),
      .NAME("xrate_limit")
  ) u_tb ();
endmodule

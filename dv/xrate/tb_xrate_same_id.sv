// Top of the xrate_same_id test
module tb_xrate_same_id;
  tb_xrate #(
      .TEST("same_id"),
      .NAME("xrate_same_id")
  ) u_tb ();
endmodule

// Top of the xrate_record test
module tb_xrate_record;
  tb_xrate #(
      .TEST("record"),
      .NAME("xrate_record")
  ) u_tb ();
endmodule

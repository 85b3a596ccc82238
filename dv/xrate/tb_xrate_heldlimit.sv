// Top of the xrate_heldlimit test
module tb_xrate_heldlimit;
  tb_xrate #(
      .TEST("heldlimit"),
      .NAME("xrate_heldlimit")
  ) u_tb ();
endmodule

// Top of the xrate_random_seed2 test
module tb_xrate_random_seed2;
  tb_xrate #(
      .TEST("random"),
      .NAME("xrate_random_seed2"),
      .SEED(2)
  ) u_tb ();
endmodule

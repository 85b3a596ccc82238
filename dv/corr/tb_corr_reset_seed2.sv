// Top of the corr_reset_seed2 test
module tb_corr_reset_seed2;
  tb_corr #(
      .TEST      ("reset"),
      .NAME      ("corr_reset_seed2"),
      .CANCEL_LAT(0)
  ) u_tb ();
endmodule

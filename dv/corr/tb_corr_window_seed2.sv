// Top of the corr_window_seed2 test
module tb_corr_window_seed2;
  tb_corr #(
      .TEST      ("window"),
      .NAME      ("corr_window_seed2"),
      .CANCEL_LAT(1)
  ) u_tb ();
endmodule

// Top of the corr_acq_seed2 test
module tb_corr_acq_seed2;
  tb_corr #(
      .TEST      ("acq"),
      .NAME      ("corr_acq_seed2"),
      .CANCEL_LAT(3)
  ) u_tb ();
endmodule

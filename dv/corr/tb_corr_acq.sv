// Top of the corr_acq test
module tb_corr_acq;
  tb_corr #(
      .TEST      ("acq"),
      .NAME      ("corr_acq"),
      .CANCEL_LAT(0)
  ) u_tb ();
endmodule

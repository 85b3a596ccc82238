// Top of the corr_window test
module tb_corr_window;
  tb_corr #(
      .TEST      ("window"),
      .NAME      ("corr_window"),
      .CANCEL_LAT(5)
  ) u_tb ();
endmodule

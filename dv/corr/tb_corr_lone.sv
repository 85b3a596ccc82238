// Top of the corr_lone test
module tb_corr_lone;
  tb_corr #(
      .TEST      ("lone"),
      .NAME      ("corr_lone"),
      .CANCEL_LAT(3)
  ) u_tb ();
endmodule

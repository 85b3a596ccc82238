// Top of the corr_reset test
module tb_corr_reset;
  tb_corr #(
      .TEST      ("reset"),
      .NAME      ("corr_reset"),
      .CANCEL_LAT(2)
  ) u_tb ();
endmodule

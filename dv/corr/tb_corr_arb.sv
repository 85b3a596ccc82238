// Top of the corr_arb test
module tb_corr_arb;
  tb_corr #(
      .TEST      ("arb"),
      .NAME      ("corr_arb"),
      .CANCEL_LAT(0)
  ) u_tb ();
endmodule

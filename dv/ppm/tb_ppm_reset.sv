// Reset mid-pulse and with records waiting, and a pulse in the first cycle after reset
module tb_ppm_reset;
  tb_bg_ppm #(
      .NAME("ppm_reset"),
      .DIR ("build/ppm/reset")
  ) u_tb ();
endmodule

// Random traffic on the reduced build: data pulses are dropped after tracking
module tb_track_reduced;
  tb_bg_track #(
      .CFG (bg_pkg::BG_CFG_REDUCED),
      .NAME("track_reduced"),
      .DIR ("build/track/reduced")
  ) u_tb ();
endmodule

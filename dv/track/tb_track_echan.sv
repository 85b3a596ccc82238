// Random three-channel traffic: E channel correlations, WEIGHT2 and the E notch delay
module tb_track_echan;
  tb_bg_track #(
      .NAME("track_echan"),
      .DIR ("build/track/echan")
  ) u_tb ();
endmodule

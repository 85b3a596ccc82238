// Fully blanked, lost, data-only and all-zero groups hold the loops and are marked coast
module tb_track_coast;
  tb_bg_track #(
      .NAME("track_coast"),
      .DIR ("build/track/coast")
  ) u_tb ();
endmodule

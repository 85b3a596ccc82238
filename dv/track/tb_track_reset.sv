// Reset in the middle of a group, then tracking from initial state
module tb_track_reset;
  tb_bg_track #(
      .NAME("track_reset"),
      .DIR ("build/track/reset")
  ) u_tb ();
endmodule

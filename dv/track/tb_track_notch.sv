// Notch reports changing inside open groups: every group keeps the report of its first window
module tb_track_notch;
  tb_bg_track #(
      .NAME("track_notch"),
      .DIR ("build/track/notch")
  ) u_tb ();
endmodule

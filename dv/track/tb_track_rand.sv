// Random window results, tokens, start bits, blanked, lost, data and cancelled pulses
module tb_track_rand;
  tb_bg_track #(
      .NAME("track_rand"),
      .DIR ("build/track/rand")
  ) u_tb ();
endmodule

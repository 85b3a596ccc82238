// Coast groups right after a switch group and as the first group after reset carry no jump of G
module tb_track_switch_coast;
  tb_bg_track #(
      .NAME("track_switch_coast"),
      .DIR ("build/track/switch_coast")
  ) u_tb ();
endmodule

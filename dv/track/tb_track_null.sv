// Groups with NULL set: adaptive weights, every fallback case and the matrix choice
module tb_track_null;
  tb_bg_track #(
      .NAME("track_null"),
      .DIR ("build/track/null")
  ) u_tb ();
endmodule

// 32 first windows back to back, each waiting for its adaptive weights
module tb_track_null_burst;
  tb_bg_track #(
      .NAME       ("track_null_burst"),
      .DIR        ("build/track/null_burst"),
      .CHAIN_LIMIT(8000),
      .WAIT_LIMIT (200)
  ) u_tb ();
endmodule

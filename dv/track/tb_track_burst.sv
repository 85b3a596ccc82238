// 32 slots whose groups end together: every result leaves within the group-chain share
module tb_track_burst;
  tb_bg_track #(
      .NAME       ("track_burst"),
      .DIR        ("build/track/burst"),
      .CHAIN_LIMIT(8000)
  ) u_tb ();
endmodule

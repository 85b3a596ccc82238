// bg_tbase bench, directed PPS skip cases
module tb_tbase_skip;
  tb_tbase_core #(
      .NAME    ("tb_tbase_skip"),
      .SCENARIO(4),
      .CYCLES  (2000 * 11 * 3)
  ) u_bench ();
endmodule

// bg_tbase bench, scenario pps
module tb_tbase_pps;
  tb_tbase_core #(
      .NAME    ("tb_tbase_pps"),
      .SCENARIO(1),
      .CYCLES  (1500000)
  ) u_bench ();
endmodule

// bg_tbase bench, scenario fineinc
module tb_tbase_fineinc;
  tb_tbase_core #(
      .NAME    ("tb_tbase_fineinc"),
      .SCENARIO(3),
      .CYCLES  (1000000)
  ) u_bench ();
endmodule

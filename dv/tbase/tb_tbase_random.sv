// bg_tbase bench, scenario random
module tb_tbase_random;
  tb_tbase_core #(
      .NAME    ("tb_tbase_random"),
      .SCENARIO(0),
      .CYCLES  (1500000)
  ) u_bench ();
endmodule

// bg_tbase bench, scenario latency
module tb_tbase_latency;
  tb_tbase_core #(
      .NAME    ("tb_tbase_latency"),
      .SCENARIO(2),
      .CYCLES  (600000)
  ) u_bench ();
endmodule

// Noisy data pulses at every nominal offset, extreme values, broken pulses and the latency
module tb_ppm_offsets;
  tb_bg_ppm #(
      .NAME("ppm_offsets"),
      .DIR ("build/ppm/offsets")
  ) u_tb ();
endmodule

// bg_fe bench, notch hook as a wire
module tb_fe_exact;
  tb_fe_core #(
      .NAME ("tb_fe_exact"),
      .VECS ("build/sigpath/fe/tb_fe_exact.txt"),
      .STALL(1'b0)
  ) u_bench ();
endmodule

// bg_fe bench, notch hook with stalls and delays
module tb_fe_stall;
  tb_fe_core #(
      .NAME ("tb_fe_stall"),
      .VECS ("build/sigpath/fe/tb_fe_stall.txt"),
      .STALL(1'b1)
  ) u_bench ();
endmodule

// bg_fe bench, strobes from a clocked process in bursts on consecutive cycles
module tb_fe_burst #(
    parameter string VECS = "build/sigpath/fe/tb_fe_burst.txt"
);
  tb_fe_core #(
      .NAME   ("tb_fe_burst"),
      .VECS   (VECS),
      .CLOCKED(1'b1),
      .SEED   (64'h0fe0_b075_7000_0001)
  ) u_bench ();
endmodule

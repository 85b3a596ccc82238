// Record port held off: dropped records counted in the next one
module tb_ppm_drop;
  tb_bg_ppm #(
      .NAME("ppm_drop"),
      .DIR ("build/ppm/drop")
  ) u_tb ();
endmodule

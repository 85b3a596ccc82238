// Group starts across the wrap of the low 32 bits of the sample index
module tb_sched_wrap32;
  tb_sched_core #(
      .NAME("sched_wrap32"),
      .SCEN(5),
      .N0(64'h0000_0000_FFFF_F000),
      .SLOTS_USED(6),
      .RUN_SAMPLES(30000)
  ) u_core ();
endmodule

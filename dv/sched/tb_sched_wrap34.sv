// Windows across the wrap of the low 32 bits of the 250 kHz index
module tb_sched_wrap34;
  tb_sched_core #(
      .NAME("sched_wrap34"),
      .SCEN(5),
      .FE(200),
      .N0(64'h0000_0003_FFFF_C000),
      .SLOTS_USED(6),
      .RUN_SAMPLES(30000)
  ) u_core ();
endmodule

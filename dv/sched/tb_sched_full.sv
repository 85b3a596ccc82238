// Queue-full pulses in a burst of 32 windows that meets the window reserve
module tb_sched_full;
  tb_sched_core #(
      .NAME("sched_full"),
      .SCEN(11),
      .SLOTS_USED(32),
      .RUN_SAMPLES(16000)
  ) u_core ();
endmodule

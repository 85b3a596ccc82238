// Job queue overflow during a long correlator stall: windows marked lost, none dropped
module tb_sched_overflow;
  tb_sched_core #(
      .NAME("sched_overflow"),
      .SCEN(4),
      .SLOTS_USED(32),
      .RUN_SAMPLES(24000)
  ) u_core ();
endmodule

// Scheduling stopped by SCHED_EN while slots run: no event meanwhile, every event after it
module tb_sched_freeze;
  tb_sched_core #(
      .NAME("sched_freeze"),
      .SCEN(9),
      .SLOTS_USED(8),
      .RUN_SAMPLES(30000)
  ) u_core ();
endmodule

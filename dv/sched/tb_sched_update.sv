// Group updates in time, late, missing and stale after a restart
module tb_sched_update;
  tb_sched_core #(
      .NAME("sched_update"),
      .SCEN(2),
      .SLOTS_USED(6),
      .RUN_SAMPLES(60000)
  ) u_core ();
endmodule

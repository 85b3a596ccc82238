// Commits at the commit point: settings changes, restarts, disables, enables and refusals
module tb_sched_commit;
  tb_sched_core #(
      .NAME("sched_commit"),
      .SCEN(1),
      .SLOTS_USED(8),
      .RUN_SAMPLES(60000)
  ) u_core ();
endmodule

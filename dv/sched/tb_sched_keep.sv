// Group updates stored while a commit without restart is open are applied by the next advance
module tb_sched_keep;
  tb_sched_core #(
      .NAME("sched_keep"),
      .SCEN(10),
      .SLOTS_USED(6),
      .RUN_SAMPLES(60000)
  ) u_core ();
endmodule

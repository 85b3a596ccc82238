// Group updates handed over around the APPLY event of a commit without restart
module tb_sched_keep_apply;
  tb_sched_core #(
      .NAME("sched_keep_apply"),
      .SCEN(10),
      .SLOTS_USED(6),
      .RUN_SAMPLES(60000),
      .KEEP_SWEEP(1'b1)
  ) u_core ();
endmodule

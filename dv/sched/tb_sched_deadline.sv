// Group updates handed over around the advance's deadline, one cycle either side
module tb_sched_deadline;
  tb_sched_core #(
      .NAME("sched_deadline"),
      .SCEN(8),
      .SLOTS_USED(1),
      .RUN_SAMPLES(60000)
  ) u_core ();
endmodule

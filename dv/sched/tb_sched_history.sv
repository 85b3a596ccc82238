// Token timestamps at the bounds of the tick history: around its depth and around the first
// tick after reset
module tb_sched_history;
  tb_sched_core #(
      .NAME("sched_history"),
      .SCEN(13),
      .N0(64'd1000000),
      .SLOTS_USED(18),
      .RUN_SAMPLES(12000)
  ) u_core ();
endmodule

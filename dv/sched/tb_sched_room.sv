// A burst of 32 tokens that meets a queue filled to the window reserve
module tb_sched_room;
  tb_sched_core #(
      .NAME("sched_room"),
      .SCEN(12),
      .SLOTS_USED(32),
      .RUN_SAMPLES(12000)
  ) u_core ();
endmodule

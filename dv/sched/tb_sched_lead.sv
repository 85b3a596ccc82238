// Starts at the minimum lead produce no burst; a start in the past comes out paced
module tb_sched_lead;
  tb_sched_core #(
      .NAME("sched_lead"),
      .SCEN(7),
      .SLOTS_USED(2),
      .RUN_SAMPLES(40000)
  ) u_core ();
endmodule

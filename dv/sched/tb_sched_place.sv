// Window placement with a fractional front-end delay, random settings and group updates
module tb_sched_place;
  tb_sched_core #(
      .NAME("sched_place"),
      .SCEN(0),
      .FE(37),
      .SLOTS_USED(6),
      .RUN_SAMPLES(60000)
  ) u_core ();
endmodule

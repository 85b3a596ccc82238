// All 32 slots at DIV 32 and minimum spacing against a correlator with acquisition stalls
module tb_sched_stress;
  tb_sched_core #(
      .NAME("sched_stress"),
      .SCEN(3),
      .SLOTS_USED(32),
      .RUN_SAMPLES(30000)
  ) u_core ();
endmodule

// Reset in mid-traffic, then a new run from another sample index
module tb_sched_reset;
  tb_sched_core #(
      .NAME("sched_reset"),
      .SCEN(6),
      .N0(64'h0000_0123_4567_0000),
      .SLOTS_USED(8),
      .RUN_SAMPLES(40000)
  ) u_core ();
endmodule

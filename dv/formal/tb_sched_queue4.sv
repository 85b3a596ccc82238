// Scheduler admission properties in simulation: 4 slots, job queue of 4 entries
module tb_sched_queue4;
  tb_sched_queue_core #(
      .NAME   ("sched_queue4_sim"),
      .DEPTH  (4),
      .RESERVE(1)
  ) u_bench ();
endmodule

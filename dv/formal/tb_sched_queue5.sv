// Scheduler admission properties in simulation: 4 slots, job queue of 5 entries
module tb_sched_queue5;
  tb_sched_queue_core #(
      .NAME   ("sched_queue5_sim"),
      .DEPTH  (5),
      .RESERVE(1)
  ) u_bench ();
endmodule

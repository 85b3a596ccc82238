// Job-queue properties in simulation: bg_fifo of 5 entries, RAM-backed
module tb_queue_ram5;
  tb_queue_core #(
      .NAME          ("queue_ram5_sim"),
      .DEPTH         (5),
      .FLOP_MAX_DEPTH(2)
  ) u_bench ();
endmodule

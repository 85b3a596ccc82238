// Job-queue properties in simulation: bg_fifo of 4 entries, RAM-backed
module tb_queue_ram4;
  tb_queue_core #(
      .NAME          ("queue_ram4_sim"),
      .DEPTH         (4),
      .FLOP_MAX_DEPTH(2)
  ) u_bench ();
endmodule

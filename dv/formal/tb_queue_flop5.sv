// Job-queue properties in simulation: bg_fifo of 5 entries in flops
module tb_queue_flop5;
  tb_queue_core #(
      .NAME          ("queue_flop5_sim"),
      .DEPTH         (5),
      .FLOP_MAX_DEPTH(16)
  ) u_bench ();
endmodule

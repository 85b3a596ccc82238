// Job-queue properties in simulation: bg_fifo of 4 entries in flops
module tb_queue_flop4;
  tb_queue_core #(
      .NAME          ("queue_flop4_sim"),
      .DEPTH         (4),
      .FLOP_MAX_DEPTH(16)
  ) u_bench ();
endmodule

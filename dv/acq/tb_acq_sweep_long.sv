// Top of the acq_sweep_long test
module tb_acq_sweep_long;
  tb_acq #(
      .NAME  ("acq_sweep_long"),
      .EVENTS("build/acq/sweep_long/events.txt"),
      .DEPTH (1024)
  ) u_tb ();
endmodule

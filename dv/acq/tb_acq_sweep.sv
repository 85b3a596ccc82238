// Top of the acq_sweep test
module tb_acq_sweep;
  tb_acq #(
      .NAME  ("acq_sweep"),
      .EVENTS("build/acq/sweep/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

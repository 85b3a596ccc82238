// Top of the acq_restart test
module tb_acq_restart;
  tb_acq #(
      .NAME  ("acq_restart"),
      .EVENTS("build/acq/restart/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

// Top of the acq_overrun test
module tb_acq_overrun;
  tb_acq #(
      .NAME  ("acq_overrun"),
      .EVENTS("build/acq/overrun/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

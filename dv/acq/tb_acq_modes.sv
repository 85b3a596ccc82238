// Top of the acq_modes test
module tb_acq_modes;
  tb_acq #(
      .NAME  ("acq_modes"),
      .EVENTS("build/acq/modes/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

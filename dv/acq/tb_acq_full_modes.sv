// Top of the acq_full_modes test
module tb_acq_full_modes;
  tb_acq #(
      .NAME  ("acq_full_modes"),
      .EVENTS("build/acq/full_modes/events.txt"),
      .DEPTH (16384)
  ) u_tb ();
endmodule

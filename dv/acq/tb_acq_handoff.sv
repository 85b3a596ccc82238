// Top of the acq_handoff test
module tb_acq_handoff;
  tb_acq #(
      .NAME  ("acq_handoff"),
      .EVENTS("build/acq/handoff/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

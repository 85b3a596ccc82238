// Top of the acq_ties test
module tb_acq_ties;
  tb_acq #(
      .NAME  ("acq_ties"),
      .EVENTS("build/acq/ties/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

// Top of the acq_full test
module tb_acq_full;
  tb_acq #(
      .NAME  ("acq_full"),
      .EVENTS("build/acq/full/events.txt"),
      .DEPTH (16384)
  ) u_tb ();
endmodule

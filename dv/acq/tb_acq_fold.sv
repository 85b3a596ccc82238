// Top of the acq_fold test
module tb_acq_fold;
  tb_acq #(
      .NAME  ("acq_fold"),
      .EVENTS("build/acq/fold/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

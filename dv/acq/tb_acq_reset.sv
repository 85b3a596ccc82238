// Top of the acq_reset test
module tb_acq_reset;
  tb_acq #(
      .NAME  ("acq_reset"),
      .EVENTS("build/acq/reset/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

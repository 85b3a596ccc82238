// Top of the acq_origin test
module tb_acq_origin;
  tb_acq #(
      .NAME  ("acq_origin"),
      .EVENTS("build/acq/origin/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

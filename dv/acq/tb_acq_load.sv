// Top of the acq_load test
module tb_acq_load;
  tb_acq #(
      .NAME  ("acq_load"),
      .EVENTS("build/acq/load/events.txt"),
      .DEPTH (256),
      .HOLD  (30)
  ) u_tb ();
endmodule

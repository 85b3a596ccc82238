// Top of the acq_race_e test
module tb_acq_race_e;
  tb_acq #(
      .NAME  ("acq_race_e"),
      .EVENTS("build/acq/race_e/events.txt"),
      .DEPTH (256),
      .E_EN  (1'b1)
  ) u_tb ();
endmodule

// Top of the acq_race test
module tb_acq_race;
  tb_acq #(
      .NAME  ("acq_race"),
      .EVENTS("build/acq/race/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

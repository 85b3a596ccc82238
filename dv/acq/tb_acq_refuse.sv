// Top of the acq_refuse test
module tb_acq_refuse;
  tb_acq #(
      .NAME  ("acq_refuse"),
      .EVENTS("build/acq/refuse/events.txt"),
      .DEPTH (256)
  ) u_tb ();
endmodule

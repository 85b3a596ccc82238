// Top of the acq_null test
module tb_acq_null;
  tb_acq #(
      .NAME  ("acq_null"),
      .EVENTS("build/acq/null/events.txt"),
      .DEPTH (256),
      .E_EN  (1'b1)
  ) u_tb ();
endmodule

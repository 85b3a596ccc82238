// Top of the acq_fold_e test
module tb_acq_fold_e;
  tb_acq #(
      .NAME  ("acq_fold_e"),
      .EVENTS("build/acq/fold_e/events.txt"),
      .DEPTH (256),
      .E_EN  (1'b1)
  ) u_tb ();
endmodule

// Acquisition and handoff test of bg_host in the reduced build
`timescale 1ns / 1ps

module tb_host_acq_reduced;
  tb_host_acq #(.REDUCED(1'b1)) u_bench ();
endmodule

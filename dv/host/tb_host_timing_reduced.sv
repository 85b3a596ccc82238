// Commit and handoff timing test of bg_host in the reduced build
`timescale 1ns / 1ps

module tb_host_timing_reduced;
  tb_host_timing #(.REDUCED(1'b1)) u_bench ();
endmodule

// Register map test of bg_host in the reduced build, where the notch and PPM registers read zero
`timescale 1ns / 1ps

module tb_host_regs_reduced;

  localparam string TestName = "host_regs_reduced";
  localparam bg_pkg::bg_cfg_t TbCfg = bg_pkg::BG_CFG_REDUCED;
  localparam longint unsigned WatchdogCycles = 400_000;

  `include "tb_host_common.svh"
  `include "tb_host_regs_body.svh"

endmodule

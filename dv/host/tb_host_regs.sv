// Register map test of bg_host: reset values, read and write of every register, SLVERR cases,
// AW and W order, read and write racing on one address, hardware set against software clear,
// snapshots, error counters, and accesses around reset
`timescale 1ns / 1ps

module tb_host_regs;

  localparam string TestName = "host_regs";
  localparam bg_pkg::bg_cfg_t TbCfg = bg_pkg::BG_CFG_DEFAULT;
  localparam longint unsigned WatchdogCycles = 400_000;

  `include "tb_host_common.svh"
  `include "tb_host_regs_body.svh"

endmodule

// bg_ram_tp in every implementation: behavioural arrays and each fakeregfile macro it can tile
module tb_bg_ram_tp;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_ram_tp";
  localparam int unsigned Units = 8;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 25000;
  localparam int unsigned MinChecks = 1000;
  localparam int unsigned MinCollisions = 50;

  logic        clk;
  logic        rst_n;
  int unsigned checks    [Units];
  int unsigned collisions[Units];
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Configurations: behavioural, then one per macro, then deep and forced tilings
  tb_bg_ram_tp_unit #(
      .DEPTH(16),
      .WIDTH(8),
      .SEED (31)
  ) u_behav_16x8 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[0]),
      .collisions_o(collisions[0])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(100),
      .WIDTH(40),
      .SEED (32)
  ) u_behav_100x40 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[1]),
      .collisions_o(collisions[1])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(256),
      .WIDTH(64),
      .EXPECT_MACRO(0),
      .SEED(33)
  ) u_128x64 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[2]),
      .collisions_o(collisions[2])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(64),
      .WIDTH(128),
      .EXPECT_MACRO(1),
      .SEED(34)
  ) u_64x64 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[3]),
      .collisions_o(collisions[3])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(32),
      .WIDTH(184),
      .EXPECT_MACRO(2),
      .SEED(35)
  ) u_32x46 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[4]),
      .collisions_o(collisions[4])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(200),
      .WIDTH(70),
      .EXPECT_MACRO(0),
      .SEED(36)
  ) u_200x70 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[5]),
      .collisions_o(collisions[5])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(300),
      .WIDTH(64),
      .EXPECT_MACRO(0),
      .SEED(37)
  ) u_3rows (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[6]),
      .collisions_o(collisions[6])
  );
  tb_bg_ram_tp_unit #(
      .DEPTH(10),
      .WIDTH(5),
      .IMPL("macro"),
      .EXPECT_MACRO(2),
      .SEED(38)
  ) u_forced (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .checks_o    (checks[7]),
      .collisions_o(collisions[7])
  );

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Resets at start and in mid-traffic, asserted between clock edges
  initial begin
    rng   = new(32'd2);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(posedge clk);
      if (rng.below(2000) == 0) begin
        #3 rst_n = 1'b0;
        repeat (1 + rng.below(3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      if (checks[unit] < MinChecks || collisions[unit] < MinCollisions) begin
        bg_fail(Test, $sformatf(
                "unit %0d made only %0d read checks and %0d collisions",
                unit,
                checks[unit],
                collisions[unit]
                ));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

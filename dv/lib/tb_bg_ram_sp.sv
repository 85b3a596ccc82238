// bg_ram_sp in every implementation: behavioural arrays and each fakeram macro it can tile
module tb_bg_ram_sp;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_ram_sp";
  localparam int unsigned Units = 12;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 25000;
  localparam int unsigned MinChecks = 1000;

  logic        clk;
  logic        rst_n;
  int unsigned checks[Units];
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Configurations: behavioural, then one per macro, then deep and forced tilings
  tb_bg_ram_sp_unit #(
      .DEPTH(64),
      .WIDTH(32),
      .SEED (11)
  ) u_behav_64x32 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[0])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(100),
      .WIDTH(40),
      .SEED (12)
  ) u_behav_100x40 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[1])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(4096),
      .WIDTH(39),
      .EXPECT_MACRO(0),
      .SEED(13)
  ) u_2048x39 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[2])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(256),
      .WIDTH(256),
      .EXPECT_MACRO(1),
      .SEED(14)
  ) u_256x256 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[3])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(64),
      .WIDTH(256),
      .EXPECT_MACRO(2),
      .SEED(15)
  ) u_64x256 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[4])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(256),
      .WIDTH(128),
      .EXPECT_MACRO(3),
      .SEED(16)
  ) u_256x128 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[5])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(256),
      .WIDTH(64),
      .EXPECT_MACRO(4),
      .SEED(17)
  ) u_256x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[6])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(256),
      .WIDTH(32),
      .EXPECT_MACRO(5),
      .SEED(18)
  ) u_256x32 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[7])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(128),
      .WIDTH(64),
      .EXPECT_MACRO(6),
      .SEED(19)
  ) u_128x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[8])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(1000),
      .WIDTH(40),
      .EXPECT_MACRO(7),
      .SEED(20)
  ) u_512x8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[9])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(1500),
      .WIDTH(20),
      .EXPECT_MACRO(7),
      .SEED(21)
  ) u_3rows (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[10])
  );
  tb_bg_ram_sp_unit #(
      .DEPTH(20),
      .WIDTH(12),
      .IMPL("macro"),
      .EXPECT_MACRO(6),
      .SEED(22)
  ) u_forced (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(checks[11])
  );

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Resets at start and in mid-traffic, asserted between clock edges
  initial begin
    rng   = new(32'd1);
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
      if (checks[unit] < MinChecks) begin
        bg_fail(Test, $sformatf("unit %0d made only %0d read checks", unit, checks[unit]));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

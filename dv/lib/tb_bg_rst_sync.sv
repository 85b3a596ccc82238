// bg_rst_sync with reset pulses from sub-cycle glitches to several cycles, at random offsets
module tb_bg_rst_sync;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_rst_sync";
  localparam int unsigned Units = 3;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MinReleases = 200;

  logic        clk;
  logic        rst_n;
  int unsigned releases [Units];
  int unsigned glitches;
  int unsigned start;
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_bg_rst_sync_unit #(
      .STAGES(2)
  ) u_stages_2 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .releases_o(releases[0])
  );
  tb_bg_rst_sync_unit #(
      .STAGES(3)
  ) u_stages_3 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .releases_o(releases[1])
  );
  tb_bg_rst_sync_unit #(
      .STAGES(5)
  ) u_stages_5 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .releases_o(releases[2])
  );

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Pulses start and end 2 to 8 units after a rising edge of the 10-unit clock
  initial begin
    rng = new(32'd4);
    glitches = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(posedge clk);
      if (rng.chance(8)) begin
        start = 2 + rng.below(5);
        repeat (start) #1;
        rst_n = 1'b0;
        if (rng.chance(30)) begin
          repeat (1 + rng.below(7 - start)) #1;
          rst_n = 1'b1;
          glitches++;
        end else begin
          repeat (1 + rng.below(6)) @(posedge clk);
          repeat (2 + rng.below(7)) #1;
          rst_n = 1'b1;
        end
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      if (releases[unit] < MinReleases || glitches < MinReleases) begin
        bg_fail(Test, $sformatf(
                "unit %0d: only %0d releases and %0d glitches", unit, releases[unit], glitches));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

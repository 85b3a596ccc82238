// bg_cordic in three sizes, both modes, with backpressure and reset in mid-operation
module tb_bg_cordic;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_cordic";
  localparam int unsigned Units = 3;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned MinTimingChecks = 100;
  localparam int unsigned MinZeros = 10;

  logic        clk;
  logic        rst_n;
  logic        done           [Units];
  int unsigned interval_checks[Units];
  int unsigned latency_checks [Units];
  int unsigned zeros          [Units];
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_bg_cordic_unit #(
      .SEED(51)
  ) u_default (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[0]),
      .interval_checks_o(interval_checks[0]),
      .latency_checks_o (latency_checks[0]),
      .zeros_o          (zeros[0])
  );
  tb_bg_cordic_unit #(
      .IN_W       (12),
      .ANGLE_W    (10),
      .ITER       (12),
      .GUARD      (3),
      .ANGLE_GUARD(3),
      .SEED       (52)
  ) u_small (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[1]),
      .interval_checks_o(interval_checks[1]),
      .latency_checks_o (latency_checks[1]),
      .zeros_o          (zeros[1])
  );
  tb_bg_cordic_unit #(
      .IN_W       (24),
      .ANGLE_W    (24),
      .ITER       (24),
      .GUARD      (2),
      .ANGLE_GUARD(5),
      .SEED       (53)
  ) u_wide (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[2]),
      .interval_checks_o(interval_checks[2]),
      .latency_checks_o (latency_checks[2]),
      .zeros_o          (zeros[2])
  );

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Resets at start and in mid-operation until every unit has its results
  initial begin
    rng   = new(32'd5);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!(done[0] && done[1] && done[2])) begin
      @(posedge clk);
      if (rng.below(5000) == 0) begin
        #3 rst_n = 1'b0;
        repeat (1 + rng.below(3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      if (interval_checks[unit] < MinTimingChecks || latency_checks[unit] < MinTimingChecks ||
          zeros[unit] < MinZeros) begin
        bg_fail(Test, $sformatf(
                "unit %0d: only %0d interval, %0d latency checks, %0d zeros",
                unit,
                interval_checks[unit],
                latency_checks[unit],
                zeros[unit]
                ));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

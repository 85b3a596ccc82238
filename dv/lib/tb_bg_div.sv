// bg_div in five shapes, with fraction bits, overflow, zero denominators, backpressure and reset
module tb_bg_div;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_div";
  localparam int unsigned Units = 5;
  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned MinTimingChecks = 100;
  localparam int unsigned MinZeros = 50;

  logic        clk;
  logic        rst_n;
  logic        done           [Units];
  int unsigned interval_checks[Units];
  int unsigned latency_checks [Units];
  int unsigned zeros          [Units];
  int unsigned overflows      [Units];
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_bg_div_unit #(
      .SEED(61)
  ) u_default (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[0]),
      .interval_checks_o(interval_checks[0]),
      .latency_checks_o (latency_checks[0]),
      .zeros_o          (zeros[0]),
      .overflows_o      (overflows[0])
  );
  tb_bg_div_unit #(
      .NUM_W (16),
      .DEN_W (12),
      .QUO_W (20),
      .FRAC_W(8),
      .SEED  (62)
  ) u_fraction (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[1]),
      .interval_checks_o(interval_checks[1]),
      .latency_checks_o (latency_checks[1]),
      .zeros_o          (zeros[1]),
      .overflows_o      (overflows[1])
  );
  tb_bg_div_unit #(
      .NUM_W(8),
      .DEN_W(16),
      .QUO_W(12),
      .SEED (63)
  ) u_long_quotient (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[2]),
      .interval_checks_o(interval_checks[2]),
      .latency_checks_o (latency_checks[2]),
      .zeros_o          (zeros[2]),
      .overflows_o      (overflows[2])
  );
  tb_bg_div_unit #(
      .NUM_W (48),
      .DEN_W (48),
      .QUO_W (5),
      .FRAC_W(5),
      .SEED  (64)
  ) u_fine_code (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[3]),
      .interval_checks_o(interval_checks[3]),
      .latency_checks_o (latency_checks[3]),
      .zeros_o          (zeros[3]),
      .overflows_o      (overflows[3])
  );
  tb_bg_div_unit #(
      .NUM_W(64),
      .DEN_W(64),
      .QUO_W(64),
      .SEED (65)
  ) u_wide (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .done_o           (done[4]),
      .interval_checks_o(interval_checks[4]),
      .latency_checks_o (latency_checks[4]),
      .zeros_o          (zeros[4]),
      .overflows_o      (overflows[4])
  );

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Resets at start and in mid-operation until every unit has its results
  initial begin
    rng   = new(32'd6);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!(done[0] && done[1] && done[2] && done[3] && done[4])) begin
      @(posedge clk);
      if (rng.below(5000) == 0) begin
        #3 rst_n = 1'b0;
        repeat (1 + rng.below(3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      // Overflow cannot occur where the quotient is as wide as the dividend
      if (interval_checks[unit] < MinTimingChecks || latency_checks[unit] < MinTimingChecks ||
          zeros[unit] < MinZeros || ((unit == 1 || unit == 3) && overflows[unit] < MinZeros)) begin
        bg_fail(Test, $sformatf(
                "unit %0d: only %0d interval, %0d latency checks, %0d zero, %0d overflow",
                unit,
                interval_checks[unit],
                latency_checks[unit],
                zeros[unit],
                overflows[unit]
                ));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

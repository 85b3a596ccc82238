// bg_fifo in flop and RAM storage, around the depth threshold, with reset in mid-traffic
module tb_bg_fifo;
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_fifo";
  localparam int unsigned Units = 7;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned WatchdogCycles = 45000;
  localparam int unsigned MinPops = 5000;
  localparam int unsigned MinFulls = 20;
  localparam int unsigned MinStreams = 1000;

  typedef struct packed {
    logic [3:0]        kind;
    logic signed [6:0] value;
  } item_t;

  logic        clk;
  logic        rst_n;
  int unsigned pops   [Units];
  int unsigned fulls  [Units];
  int unsigned streams[Units];
  bg_rng       rng;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_bg_fifo_unit #(
      .T    (logic [7:0]),
      .DEPTH(4),
      .SEED (41)
  ) u_flops_4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[0]),
      .fulls_o  (fulls[0]),
      .streams_o(streams[0])
  );
  tb_bg_fifo_unit #(
      .T    (logic [7:0]),
      .DEPTH(1),
      .SEED (42)
  ) u_flops_1 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[1]),
      .fulls_o  (fulls[1]),
      .streams_o(streams[1])
  );
  tb_bg_fifo_unit #(
      .T    (item_t),
      .DEPTH(5),
      .SEED (43)
  ) u_flops_5 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[2]),
      .fulls_o  (fulls[2]),
      .streams_o(streams[2])
  );
  tb_bg_fifo_unit #(
      .T    (logic [15:0]),
      .DEPTH(16),
      .SEED (44)
  ) u_flops_16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[3]),
      .fulls_o  (fulls[3]),
      .streams_o(streams[3])
  );
  tb_bg_fifo_unit #(
      .T         (logic [15:0]),
      .DEPTH     (17),
      .EXPECT_RAM(1),
      .SEED      (45)
  ) u_ram_17 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[4]),
      .fulls_o  (fulls[4]),
      .streams_o(streams[4])
  );
  tb_bg_fifo_unit #(
      .T         (item_t),
      .DEPTH     (40),
      .EXPECT_RAM(1),
      .SEED      (46)
  ) u_ram_40 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[5]),
      .fulls_o  (fulls[5]),
      .streams_o(streams[5])
  );
  tb_bg_fifo_unit #(
      .T         (logic [63:0]),
      .DEPTH     (300),
      .EXPECT_RAM(1),
      .SEED      (47)
  ) u_ram_300 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pops_o   (pops[6]),
      .fulls_o  (fulls[6]),
      .streams_o(streams[6])
  );

  // The 300-deep FIFO sits on register-file macros
  initial begin
    if (u_ram_300.u_dut.g_ram.u_ram.g_macro.Macro != 0) bg_fail(Test, "DEPTH 300: not on macros");
  end

  // Watchdog
  initial begin
    for (int unsigned cycle = 0; cycle < WatchdogCycles; cycle++) @(posedge clk);
    bg_fail(Test, "watchdog expired");
  end

  // Resets at start and in mid-traffic, asserted between clock edges
  initial begin
    rng   = new(32'd3);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(posedge clk);
      if (rng.below(4000) == 0) begin
        #3 rst_n = 1'b0;
        repeat (1 + rng.below(3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      // A one-entry FIFO never pushes and pops in the same cycle, because in_ready is !full
      if (pops[unit] < MinPops || fulls[unit] < MinFulls ||
          (unit != 1 && streams[unit] < MinStreams)) begin
        bg_fail(Test, $sformatf(
                "unit %0d: only %0d pops, %0d full cycles, %0d streaming cycles",
                unit,
                pops[unit],
                fulls[unit],
                streams[unit]
                ));
      end
    end
    bg_pass(Test);
    $finish;
  end

endmodule

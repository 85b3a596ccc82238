// Random traffic through bg_fifo with the job-queue checker's properties in simulation
module tb_queue_core #(
    parameter string       NAME           = "queue",
    parameter int unsigned DEPTH          = 4,
    parameter int unsigned FLOP_MAX_DEPTH = 16,
    parameter int unsigned CYCLES         = 200000,
    parameter longint      SEED           = 64'h5eed_0f1f_0c0d_e001
);

  localparam int unsigned Width = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid;
  logic [Width-1:0] in_data;
  logic out_ready;
  logic tag_a;
  logic tag_b;
  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic pair_done;

  always #5 clk = !clk;

  fv_queue_top #(
      .DEPTH         (DEPTH),
      .FLOP_MAX_DEPTH(FLOP_MAX_DEPTH),
      .WIDTH         (Width)
  ) u_top (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready),
      .tag_a_i    (tag_a),
      .tag_b_i    (tag_b),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .pair_done_o(pair_done)
  );

  // xorshift64, the same stream in both simulators
  longint unsigned rng = SEED;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic bit chance(int unsigned percent);
    return rand64() % 100 < longint'(percent);
  endfunction

  // A plain queue as a second scoreboard on every word
  logic [Width-1:0] expected[$];
  int errors = 0;
  int pairs = 0;
  int words = 0;
  int full_cycles = 0;
  int resets = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $display("FAIL %s: word %h popped from an empty queue", NAME, out_data);
        end else begin
          if (out_data !== expected[0]) begin
            errors++;
            if (errors < 10)
              $display("FAIL %s: popped %h, expected %h", NAME, out_data, expected[0]);
          end
          void'(expected.pop_front());
          words++;
        end
      end
      if (in_valid && in_ready) expected.push_back(in_data);
      if (pair_done) pairs++;
      if (!in_ready) full_cycles++;
    end
  end

  initial begin
    automatic int unsigned in_rate = 50;
    automatic int unsigned out_rate = 50;
    automatic bit keep = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of filling, draining and streaming
      if (cycle % 2000 == 0) begin
        in_rate  = int'(rand64() % 101);
        out_rate = int'(rand64() % 101);
      end
      // a producer keeps its word until it is taken
      if (!keep) begin
        in_valid = chance(in_rate);
        in_data  = Width'(rand64());
      end
      out_ready = chance(out_rate);
      tag_a = chance(20);
      tag_b = chance(20);
      keep = in_valid && !in_ready;
      @(negedge clk);
      if (cycle % 50000 == 25000) begin
        rst_n = 1'b0;
        in_valid = 1'b0;
        keep = 1'b0;
        expected.delete();
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (pairs < 1000 || words < 10000 || full_cycles < 1000) begin
      $display("FAIL %s: too little traffic: %0d pairs, %0d words, %0d full cycles", NAME, pairs,
               words, full_cycles);
      $fatal(1);
    end else if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", NAME, errors);
      $fatal(1);
    end else begin
      $display("%s: %0d words, %0d tagged pairs, %0d full cycles, %0d resets", NAME, words, pairs,
               full_cycles, resets);
      $display("PASS %s", NAME);
      $finish;
    end
  end

  // Watchdog
  int unsigned wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > CYCLES + 1000) begin
      $display("FAIL %s: watchdog", NAME);
      $fatal(1);
    end
  end

endmodule

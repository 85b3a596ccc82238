// Acceptance cycle of each sample at bg_notch against its strobe into bg_fe
module tb_notch_fe #(
    parameter string  NAME = "tb_notch_fe",
    parameter longint SEED = 64'h51e3_0c27_9ab4_d618
);

  import bg_pkg::*;

  localparam int unsigned Latency = 3;
  localparam int unsigned Samples = 3000;
  localparam int unsigned PassCycles = 28;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  logic sample_valid = 1'b0;
  logic sample_ready;
  bg_sample_t sample;
  logic hook_valid;
  logic hook_ready;
  bg_real_t hook;
  logic back_valid;
  logic back_ready;
  bg_real_t back;
  logic bb_valid;
  bg_bb_t bb;
  logic acq_valid;
  bg_bb_t acq;
  bg_notch_dly_t dly;
  logic [63:0] dly_n;
  bg_notch_stat_t stat;

  always #5 clk = !clk;

  bg_fe u_fe (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .glb_i         (glb),
      .sample_valid_i(sample_valid),
      .sample_ready_o(sample_ready),
      .sample_i      (sample),
      .notch_valid_o (hook_valid),
      .notch_ready_i (hook_ready),
      .notch_o       (hook),
      .notch_valid_i (back_valid),
      .notch_ready_o (back_ready),
      .notch_i       (back),
      .bb_valid_o    (bb_valid),
      .bb_ready_i    (1'b1),
      .bb_o          (bb),
      .acq_valid_o   (acq_valid),
      .acq_ready_i   (1'b1),
      .acq_o         (acq)
  );

  bg_notch u_notch (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .glb_i      (glb),
      .in_valid_i (hook_valid),
      .in_ready_o (hook_ready),
      .in_i       (hook),
      .out_valid_o(back_valid),
      .out_ready_i(back_ready),
      .out_o      (back),
      .dly_o      (dly),
      .dly_n_o    (dly_n),
      .stat_o     (stat)
  );

  // Random numbers, xorshift64
  longint unsigned rng = SEED;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  // Edge counter and the strobe edge of every sample
  longint now = 0;
  longint strobe_edge[Samples];
  longint accept_edge[Samples];
  int strobes = 0;
  int accepts = 0;
  int errors = 0;
  int checked = 0;
  int regular = 0;
  longint last_accept = -1000;

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n && sample_valid && sample_ready) begin
      strobe_edge[strobes] = now + 1;
      strobes <= strobes + 1;
    end
    if (rst_n && hook_valid && hook_ready) begin
      accept_edge[accepts] = now + 1;
      if (hook.n != accepts) begin
        errors++;
        $display("FAIL %s: sample %0d accepted with n = %0d", NAME, accepts, hook.n);
      end
      accepts <= accepts + 1;
    end
  end

  // Checks every acceptance against the rule: strobe edge + 3 whenever the sample is at least 2
  // cycles after the previous strobe and 28 after the previous acceptance
  task automatic check(int n);
    longint expect_edge;
    expect_edge = strobe_edge[n] + Latency;
    if (n > 0) begin
      if (strobe_edge[n-1] + 2 > strobe_edge[n]) return;
      if (accept_edge[n-1] + PassCycles > expect_edge) return;
    end
    checked++;
    if (accept_edge[n] != expect_edge) begin
      errors++;
      if (errors <= 20)
        $display(
            "FAIL %s: sample %0d strobed at edge %0d, accepted at %0d, expected %0d",
            NAME,
            n,
            strobe_edge[n],
            accept_edge[n],
            expect_edge
        );
    end
  endtask

  initial begin
    int gap;
    glb = '0;
    glb.dc_shift = 4'd10;
    glb.notch_en = 1'b1;
    glb.notch_step = 4'd10;
    for (int l = 0; l < 2; l++) begin
      glb.notch_cfg[l][0] = {16'd5505, 8'd255, 4'd2, 4'd1};
      glb.notch_cfg[l][1] = {16'd7700, 8'd200, 4'd5, 4'd1};
    end
    sample = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // first strobe in the first cycle after reset, then DIV 32, then random gaps of 28 to 40 with
    // one burst of 12 strobes two cycles apart
    for (int n = 0; n < Samples; n++) begin
      sample_valid <= 1'b1;
      sample.n <= BG_SAMPLE_W'(n);
      sample.phase <= BG_PHASE_W'(n % 10);
      sample.a <= BG_ADC_W'(int'(rand64() % 4001) - 2000);
      sample.b <= BG_ADC_W'(int'(rand64() % 4001) - 2000);
      @(posedge clk);
      sample_valid <= 1'b0;
      gap = (n < Samples / 2) ? 32 : 28 + int'(rand64() % 13);
      if (n >= 2000 && n < 2011) gap = 2;
      if (gap > 1) repeat (gap - 1) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (accepts != Samples) begin
      errors++;
      $display("FAIL %s: %0d of %0d samples accepted", NAME, accepts, Samples);
    end
    for (int n = 0; n < accepts; n++) check(n);
    if (checked < Samples / 2) begin
      errors++;
      $display("FAIL %s: only %0d samples checked", NAME, checked);
    end
    $display("%s: %0d acceptances checked at strobe + %0d", NAME, checked, Latency);
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL %s: watchdog", NAME);
    $finish;
  end

endmodule

// Output cycle of every 250 kHz and 62.5 kHz beat of bg_fe against the strobe of its last sample
module tb_fe_acq_time #(
    parameter string NAME = "tb_fe_acq_time"
);

  import bg_pkg::*;

  localparam bg_cfg_t CFG = BG_CFG_BUILD;
  localparam int unsigned FrontLatency = 77;
  localparam int unsigned HookLatency = CFG.notch_en ? 18 : 0;
  localparam int unsigned Latency = FrontLatency + HookLatency;
  localparam int unsigned Samples = 4096;
  localparam int unsigned FastSamples = 2048;
  localparam int unsigned DivSamples = 1024;
  localparam int unsigned MinDiv = 32;
  localparam int unsigned MaxDiv = 1023;
  localparam int unsigned MinGap = 28;
  localparam int unsigned MaxGap = 1023;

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

  always #5 clk = !clk;

  bg_fe #(
      .CFG(CFG)
  ) u_fe (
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

  // Notch hook as the top level builds it
  if (CFG.notch_en) begin : g_notch
    bg_notch_dly_t dly;
    logic [63:0] dly_n;
    bg_notch_stat_t stat;

    bg_notch #(
        .CFG(CFG)
    ) u_notch (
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
  end else begin : g_wire
    assign back       = hook;
    assign back_valid = hook_valid;
    assign hook_ready = back_ready;
  end

  // Cycle counter, strobe cycle of every sample
  longint cycle = 0;
  longint strobe_cycle[Samples];
  int strobes = 0;
  int bb_beats = 0;
  int acq_beats = 0;
  int errors = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL %s: %s", NAME, text);
  endtask

  always @(posedge clk) begin
    longint expect_cycle;
    cycle = cycle + 1;
    if (rst_n && sample_valid && sample_ready) begin
      strobe_cycle[strobes] = cycle;
      strobes++;
    end

    // 250 kHz beat m, completed by sample 4m + 3
    if (rst_n && bb_valid) begin
      if (bb.m != BG_SAMPLE_W'(bb_beats)) begin
        fail($sformatf("250 kHz beat %0d carries m = %0d", bb_beats, bb.m));
      end else if (4 * bb_beats + 3 >= strobes) begin
        fail($sformatf("250 kHz beat %0d before its last sample", bb_beats));
      end else begin
        expect_cycle = strobe_cycle[4*bb_beats+3] + longint'(Latency);
        if (cycle != expect_cycle) begin
          fail($sformatf(
               "250 kHz beat %0d in cycle %0d, expected %0d (strobe %0d)",
               bb_beats,
               cycle,
               expect_cycle,
               strobe_cycle[4*bb_beats+3]
               ));
        end
      end
      bb_beats++;
    end

    // 62.5 kHz beat k, completed by sample 16k + 15
    if (rst_n && acq_valid) begin
      if (acq.m != BG_SAMPLE_W'(acq_beats)) begin
        fail($sformatf("62.5 kHz beat %0d carries k = %0d", acq_beats, acq.m));
      end else if (16 * acq_beats + 15 >= strobes) begin
        fail($sformatf("62.5 kHz beat %0d before its last sample", acq_beats));
      end else begin
        expect_cycle = strobe_cycle[16*acq_beats+15] + longint'(Latency);
        if (cycle != expect_cycle) begin
          fail($sformatf(
               "62.5 kHz beat %0d in cycle %0d, expected %0d (strobe %0d)",
               acq_beats,
               cycle,
               expect_cycle,
               strobe_cycle[16*acq_beats+15]
               ));
        end
      end
      if (!bb_valid || acq.loop0 != bb.loop0 || acq.loop1 != bb.loop1) begin
        fail($sformatf("62.5 kHz beat %0d differs from its 250 kHz beat", acq_beats));
      end
      acq_beats++;
    end
  end

  // Random notch settings and DC shift, as the registers could hold them
  task automatic shuffle_settings();
    glb.dc_shift   = 4'($urandom_range(0, 15));
    glb.notch_en   = 1'($urandom_range(0, 1));
    glb.notch_step = 4'($urandom_range(0, 15));
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < 8; i++) begin
        glb.notch_cfg[l][i] = $urandom();
      end
    end
  endtask

  initial begin
    int div;
    int gap;
    int amplitude;
    glb = '0;
    shuffle_settings();
    sample = '0;
    div = $urandom_range(MinDiv + 1, MaxDiv);
    $display("%s: DIV 32 for %0d samples, DIV %0d for %0d, then gaps of %0d to %0d cycles", NAME,
             FastSamples, div, DivSamples, MinGap, MaxGap);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat ($urandom_range(2, 40)) @(posedge clk);

    for (int n = 0; n < Samples; n++) begin
      if (n % 512 == 0) shuffle_settings();
      amplitude = (n % 1024 < 512) ? 2000 : 32767;
      sample_valid <= 1'b1;
      sample.n <= BG_SAMPLE_W'(n);
      sample.phase <= BG_PHASE_W'(n % 10);
      sample.a <= BG_ADC_W'($urandom_range(0, 2 * amplitude) - amplitude);
      sample.b <= BG_ADC_W'($urandom_range(0, 2 * amplitude) - amplitude);
      @(posedge clk);
      sample_valid <= 1'b0;
      if (n < FastSamples) gap = MinDiv;
      else if (n < FastSamples + DivSamples) gap = div;
      else gap = $urandom_range(MinGap, MaxGap);
      repeat (gap - 1) @(posedge clk);
    end
    repeat (Latency + 100) @(posedge clk);

    if (strobes != Samples) fail($sformatf("%0d of %0d samples taken", strobes, Samples));
    if (bb_beats != Samples / 4) begin
      fail($sformatf("%0d of %0d 250 kHz beats", bb_beats, Samples / 4));
    end
    if (acq_beats != Samples / 16) begin
      fail($sformatf("%0d of %0d 62.5 kHz beats", acq_beats, Samples / 16));
    end
    $display("%s: %0d 62.5 kHz and %0d 250 kHz beats checked at strobe + %0d", NAME, acq_beats,
             bb_beats, Latency);
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

  initial begin
    #100ms;
    $display("FAIL %s: watchdog", NAME);
    $finish;
  end

endmodule

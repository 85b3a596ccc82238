// Closed-loop check of bg_track: the testbench plays the scheduler, moving the slot time G by
// each group's phase step and rate, and synthesizes correlator results of pulses whose true time
// starts 2 samples off and drifts by a constant amount per group (a phase ramp). The loop must
// pull G onto the pulses, follow the ramp with its rate, and lock.
module tb_track_loop;

  import bg_pkg::*;

  localparam int unsigned Groups = 64;
  localparam int unsigned Pulses = 8;
  localparam real Spacing = 1000.0;
  localparam real Gri = 99_910.0;
  localparam real Drift = 0.05;
  localparam real Amp = 1.0e9;
  localparam real Noise = 0.02;
  localparam real Pi = 3.14159265358979323846;
  localparam real Two32 = 4294967296.0;
  localparam int unsigned Watchdog = 2_000_000;

  logic          clk;
  logic          rst_n;
  bg_corr_rsp_t  rsp;
  logic          rsp_valid;
  logic          rsp_ready;
  bg_cfgbc_t     cfg;
  logic          cfg_valid;
  logic          cfg_ready;
  bg_glb_t       glb;
  bg_notch_dly_t notch;
  bg_grp_t       grp;
  logic          grp_valid;
  logic          grp_ready;
  bg_ppm_req_t   ppm;
  logic          ppm_valid;
  bg_amp_t       amp;
  logic          amp_valid;

  bg_track #(
      .CFG(BG_CFG_DEFAULT)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rsp_i        (rsp),
      .rsp_valid_i  (rsp_valid),
      .rsp_ready_o  (rsp_ready),
      .cfg_i        (cfg),
      .cfg_valid_i  (cfg_valid),
      .cfg_ready_o  (cfg_ready),
      .glb_i        (glb),
      .notch_i      (notch),
      .notch_n_i    ('0),
      .grp_o        (grp),
      .grp_valid_o  (grp_valid),
      .grp_ready_i  (grp_ready),
      .ppm_o        (ppm),
      .ppm_valid_o  (ppm_valid),
      .ppm_ready_i  (1'b1),
      .amp_o        (amp),
      .amp_valid_o  (amp_valid),
      .amp_ready_i  (1'b1),
      .mat_i        ('0),
      .mat_valid_i  (1'b0),
      .nullu_o      (),
      .nullu_valid_o()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) begin
      $display("FAIL track_loop: watchdog");
      $fatal(1);
    end
  end

  // Gaussian noise from two uniform draws
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1_000_000))) / 1_000_001.0;
    u2 = (real'($urandom_range(0, 1_000_000))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic logic [39:0] to40(real value);
    return 40'(longint'(value));
  endfunction

  task automatic send(input bg_corr_rsp_t beat);
    @(negedge clk);
    rsp = beat;
    rsp_valid = 1'b1;
    #1;
    while (!rsp_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    rsp_valid <= 1'b0;
  endtask

  task automatic write_cfg(input logic [3:0] word, input logic [31:0] data);
    @(negedge clk);
    cfg.slot  = 5'd9;
    cfg.word  = word;
    cfg.data  = data;
    cfg.last  = 1'b0;
    cfg_valid = 1'b1;
    @(posedge clk);
    cfg_valid <= 1'b0;
  endtask

  real         g_time;
  real         t_true;
  real         err;
  real         step;
  real         rate;
  real         errs     [Groups];
  bg_grp_hdr_t hdr;
  int          failures;

  initial begin
    bg_corr_rsp_t beat;
    real t_pulse;
    real offset;
    real sub;
    real env;
    real phase;
    longint g_int;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    cfg_valid = 1'b0;
    cfg = '0;
    notch = '0;
    glb = '0;
    glb.dc_shift = 4'd10;
    grp_ready = 1'b1;
    cycle = 0;
    failures = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    write_cfg(BG_SW_CTRL, 32'h0008_0001);
    write_cfg(BG_SW_PULSES, 32'd1000);
    write_cfg(BG_SW_WEIGHT0, 32'h0000_7fff);
    write_cfg(BG_SW_WEIGHT1, 32'h0000_0000);
    write_cfg(BG_SW_LOOP, 32'h7c9e_0140);
    write_cfg(BG_SW_LOCK, 32'h0844_060c);
    repeat (300) @(posedge clk);

    g_time = 1_000_003.7;
    t_true = g_time + 2.0;
    rate   = 0.0;
    for (int k = 0; k < Groups; k++) begin
      g_int = longint'($floor(g_time));
      beat = '0;
      beat.res = BG_RES_TOKEN;
      beat.last = 1'b1;
      beat.job.kind = BG_JOB_TOKEN;
      beat.job.slot = 5'd9;
      beat.job.seq = 16'(k);
      beat.job.start = (k == 0);
      beat.job.g.n = g_int;
      beat.job.g.frac = 32'(longint'((g_time - real'(g_int)) * Two32));
      send(beat);
      for (int p = 0; p < Pulses; p++) begin
        t_pulse = t_true + p * Spacing;
        offset = (t_pulse - (g_time + p * Spacing)) / 4.0;
        sub = 0.375;
        phase = -2.0 * Pi * (t_pulse / 10.0 - $floor(t_pulse / 10.0));
        for (int d = 0; d < 16; d++) begin
          env = $exp(-(((d - 8.0 - sub - offset) / 6.0) ** 2));
          beat = '0;
          beat.res = BG_RES_OK;
          beat.job.kind = BG_JOB_WINDOW;
          beat.job.slot = 5'd9;
          beat.job.seq = 16'(k);
          beat.job.pulse = 4'(p);
          beat.job.last = (p == Pulses - 1);
          beat.job.sub = 32'h6000_0000;
          beat.point = 4'(d);
          beat.last = (d == 15);
          beat.c0.re = to40(Amp * (env * $cos(phase) + Noise * gauss()));
          beat.c0.im = to40(Amp * (env * $sin(phase) + Noise * gauss()));
          beat.c1.re = to40(Amp * Noise * gauss());
          beat.c1.im = to40(Amp * Noise * gauss());
          send(beat);
        end
      end

      // Group result: take the header of the first beat, then drain the rest
      while (!(grp_valid && grp.point == 4'd0)) @(posedge clk);
      hdr = grp.hdr;
      for (int d = 0; d < 16; d++) begin
        while (!grp_valid) @(posedge clk);
        @(posedge clk);
      end
      err = t_true - g_time;
      errs[k] = err;
      step = real'(hdr.phase_step) / Two32;
      rate = real'(hdr.rate) / Two32;
      if (hdr.coast) begin
        $display("FAIL track_loop: group %0d marked coast", k);
        failures++;
      end
      g_time = g_time + Gri + rate + step;
      t_true = t_true + Gri + Drift;
    end

    $display("track_loop: time error %f, %f, %f, %f samples after 1, 16, 32, %0d groups; rate %f",
             errs[0], errs[15], errs[31], errs[Groups-1], Groups, rate);
    for (int k = 48; k < Groups; k++) begin
      if (errs[k] > 0.02 || errs[k] < -0.02) begin
        $display("FAIL track_loop: group %0d error %f samples", k, errs[k]);
        failures++;
      end
    end
    if (rate < Drift - 0.005 || rate > Drift + 0.005) begin
      $display("FAIL track_loop: rate %f does not follow the drift %f", rate, Drift);
      failures++;
    end
    if (!hdr.lock) begin
      $display("FAIL track_loop: not locked, SNR %0d", hdr.snr);
      failures++;
    end
    if (failures == 0) begin
      $display("PASS track_loop");
    end else begin
      $display("FAIL track_loop: %0d failures", failures);
      $fatal(1);
    end
    $finish;
  end

endmodule

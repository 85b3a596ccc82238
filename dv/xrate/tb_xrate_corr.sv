// bg_xrate in front of the real bg_corr: windows of a weak slot overlapped by one strong station
// are cancelled, and their delay points are checked against the correlation of the cancelled
// samples (interface specification, window placement and cross-rate blanking and cancelling).
// The time between windows measures the cost of the canceller. Every channel of the build is
// checked, the E channel with its own cancel amplitude.
module tb_xrate_corr #(
    parameter string NAME = "xrate_corr"
);
  import bg_pkg::*;

  localparam bg_cfg_t CFG = BG_CFG_DEFAULT;
  localparam int unsigned FeDelayQ4 = BG_FE_DELAY_Q4;
  localparam int unsigned Own = 1;
  localparam int unsigned Source = 2;
  localparam int unsigned Samples = 230;
  localparam int unsigned Chans = CFG.e_en ? BG_CHANS : BG_LOOPS;
  localparam int unsigned WindowCycles = CFG.e_en ? 240 : 160;
  localparam int unsigned Gain = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Units
  bg_glb_t glb;
  logic cfg_valid;
  logic cfg_ready;
  bg_cfgbc_t cfg;
  logic xint_valid;
  logic xint_ready;
  bg_xint_t xint;
  logic amp_valid;
  logic amp_ready;
  bg_amp_t amp;
  logic job_valid;
  logic job_ready;
  bg_job_t job;
  logic cjob_valid;
  logic cjob_ready;
  bg_job_t cjob;
  bg_corr_feed_t feed_out;
  logic feed_out_valid;
  bg_corr_feed_t feed_back;
  logic feed_back_valid;
  logic ctap_bank;
  logic [BG_TAP_W-1:0] ctap_addr;
  bg_cplx16_t [1:0] ctap;
  bg_bb_t bb;
  logic bb_valid;
  logic bb_ready;
  bg_corr_rsp_t rsp;
  logic rsp_valid;
  bg_tpl_req_t tpl_req;
  logic tpl_req_valid;
  logic tpl_req_ready;
  bg_tpl_rsp_t tpl_rsp;
  logic tpl_rsp_valid;
  logic acq_req_ready;
  logic acq_smp_ready;
  bg_acq_rsp_t acq_rsp;
  logic acq_rsp_valid;
  bg_err_t err;
  bg_gate_t gate;
  logic gate_valid;

  bg_xrate #(
      .CFG(CFG)
  ) u_xrate (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .glb_i       (glb),
      .cfg_valid_i (cfg_valid),
      .cfg_ready_o (cfg_ready),
      .cfg_i       (cfg),
      .xint_valid_i(xint_valid),
      .xint_ready_o(xint_ready),
      .xint_i      (xint),
      .amp_valid_i (amp_valid),
      .amp_ready_o (amp_ready),
      .amp_i       (amp),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .job_valid_o (cjob_valid),
      .job_ready_i (cjob_ready),
      .job_o       (cjob),
      .feed_valid_i(feed_out_valid),
      .feed_i      (feed_out),
      .feed_valid_o(feed_back_valid),
      .feed_o      (feed_back),
      .ctap_bank_o (ctap_bank),
      .ctap_addr_o (ctap_addr),
      .ctap_i      (ctap),
      .gate_o      (gate),
      .gate_valid_o(gate_valid)
  );

  bg_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bb_i           (bb),
      .bb_valid_i     (bb_valid),
      .bb_ready_o     (bb_ready),
      .job_i          (cjob),
      .job_valid_i    (cjob_valid),
      .job_ready_o    (cjob_ready),
      .rsp_o          (rsp),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (1'b1),
      .tpl_req_i      (tpl_req),
      .tpl_req_valid_i(tpl_req_valid),
      .tpl_req_ready_o(tpl_req_ready),
      .tpl_rsp_o      (tpl_rsp),
      .tpl_rsp_valid_o(tpl_rsp_valid),
      .acq_req_i      ('0),
      .acq_req_valid_i(1'b0),
      .acq_req_ready_o(acq_req_ready),
      .acq_smp_i      ('0),
      .acq_smp_valid_i(1'b0),
      .acq_smp_ready_o(acq_smp_ready),
      .acq_rsp_o      (acq_rsp),
      .acq_rsp_valid_o(acq_rsp_valid),
      .acq_rsp_ready_i(1'b1),
      .feed_o         (feed_out),
      .feed_valid_o   (feed_out_valid),
      .feed_i         (feed_back),
      .feed_valid_i   (feed_back_valid),
      .ctap_bank_i    (ctap_bank),
      .ctap_addr_i    (ctap_addr),
      .ctap_o         (ctap),
      .err_o          (err)
  );

  // Stimulus and reference data
  int sample[3][Samples][2];  // channel, m, re/im
  int tpl[32][64][2];
  int source_first;
  int source_code;
  int amp_source[6];
  int amp_own[6];

  typedef struct {
    int unsigned m0;
    int ntaps;
    bit code_neg;
    bit cancel;
    longint c[3][16][2];
  } window_t;

  window_t windows[$];
  int unsigned done_cycle[$];

  function automatic longint floor_div(longint num, longint den);
    longint q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic int clamp(longint value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return int'(value);
  endfunction

  // Expected delay points of one window of the own slot
  function automatic window_t model_window(int unsigned m0, int ntaps, bit code_neg, bit cancel);
    window_t w;
    int camp[6];
    int offset;
    int s[3][80][2];
    w.m0 = m0;
    w.ntaps = ntaps;
    w.code_neg = code_neg;
    w.cancel = cancel;
    w.c = '{default: 0};
    for (int i = 0; i < 6; i++)
    camp[i] = clamp(floor_div(longint'(amp_source[i]) * Gain + 1024, 2048), -32767, 32767);
    offset = int'(floor_div(16 * longint'(source_first) + FeDelayQ4, 64)) - int'(m0);
    for (int l = 0; l < Chans; l++) begin
      for (int k = 0; k <= 14 + ntaps; k++) begin
        int j = k - offset;
        s[l][k][0] = sample[l][m0+k][0];
        s[l][k][1] = sample[l][m0+k][1];
        if (cancel && j >= 0 && j < 64) begin
          longint tre = source_code ? -tpl[Source][j][0] : tpl[Source][j][0];
          longint tim = source_code ? -tpl[Source][j][1] : tpl[Source][j][1];
          longint are = camp[2*l];
          longint aim = camp[2*l+1];
          longint rre = floor_div(are * tre - aim * tim + (1 << 14), 1 << 15);
          longint rim = floor_div(are * tim + aim * tre + (1 << 14), 1 << 15);
          s[l][k][0] = clamp(s[l][k][0] - rre, -32768, 32767);
          s[l][k][1] = clamp(s[l][k][1] - rim, -32768, 32767);
        end
      end
      for (int d = 0; d < 16; d++) begin
        longint re = 0;
        longint im = 0;
        for (int j = 0; j < ntaps; j++) begin
          longint gre = code_neg ? -tpl[Own][j][0] : tpl[Own][j][0];
          longint gim = code_neg ? -tpl[Own][j][1] : tpl[Own][j][1];
          re += s[l][d+j][0] * gre - s[l][d+j][1] * gim;
          im += s[l][d+j][0] * gim + s[l][d+j][1] * gre;
        end
        w.c[l][d][0] = re;
        w.c[l][d][1] = im;
      end
    end
    return w;
  endfunction

  // Result monitor
  int unsigned window_index = 0;
  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      if (window_index >= windows.size()) begin
        $error("%s: result with no window", NAME);
        errors++;
      end else begin
        automatic window_t w = windows[window_index];
        automatic int d = rsp.point;
        if (rsp.res != BG_RES_OK || rsp.job.cancel.en != w.cancel || rsp.job.m0 != w.m0
            || rsp.c0.re != w.c[0][d][0] || rsp.c0.im != w.c[0][d][1]
            || rsp.c1.re != w.c[1][d][0] || rsp.c1.im != w.c[1][d][1]
            || rsp.c2.re != w.c[2][d][0] || rsp.c2.im != w.c[2][d][1]) begin
          errors++;
          if (errors < 20)
            $error(
                "%s: window %0d point %0d res %0d cancel %0d/%0d c0 %0d,%0d want %0d,%0d c2 %0d,%0d want %0d,%0d",
                NAME,
                window_index,
                d,
                rsp.res,
                rsp.job.cancel.en,
                w.cancel,
                rsp.c0.re,
                rsp.c0.im,
                w.c[0][d][0],
                w.c[0][d][1],
                rsp.c2.re,
                rsp.c2.im,
                w.c[2][d][0],
                w.c[2][d][1]
            );
        end
        checked++;
        if (rsp.last) begin
          done_cycle.push_back(cycle);
          window_index++;
        end
      end
    end
  end

  // Drivers
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic write_tap(int slot, int tap, int re, int im);
    tpl_req_valid = 1;
    tpl_req.write = 1;
    tpl_req.slot  = 5'(slot);
    tpl_req.tap   = 6'(tap);
    tpl_req.data  = {16'(im), 16'(re)};
    @(posedge clk);
    while (!tpl_req_ready) @(posedge clk);
    @(negedge clk);
    tpl_req_valid = 0;
  endtask

  task automatic send_commit(int slot, int unsigned ctrl, int unsigned code, int unsigned xr);
    for (int w = 0; w < 16; w++) begin
      cfg_valid = 1;
      cfg.slot  = 5'(slot);
      cfg.word  = 4'(w);
      cfg.last  = (w == 15);
      cfg.data  = (w == 0) ? ctrl : (w == 7) ? code : (w == 15) ? xr : 32'd0;
      @(posedge clk);
      while (!cfg_ready) @(posedge clk);
      @(negedge clk);
      cfg_valid = 0;
    end
    idle(3);
  endtask

  task automatic send_amp(int slot, int parts[6]);
    amp_valid = 1;
    amp.slot = 5'(slot);
    amp.amp0.re = 16'(parts[0]);
    amp.amp0.im = 16'(parts[1]);
    amp.amp1.re = 16'(parts[2]);
    amp.amp1.im = 16'(parts[3]);
    amp.amp2.re = 16'(parts[4]);
    amp.amp2.im = 16'(parts[5]);
    @(posedge clk);
    while (!amp_ready) @(posedge clk);
    @(negedge clk);
    amp_valid = 0;
    idle(3);
  endtask

  // Back-to-back windows; the gaps between results must stay within the window budget
  task automatic run_windows(int count, int ntaps, bit cancel, int unsigned first_m0);
    int unsigned start_index = windows.size();
    int unsigned done_before = done_cycle.size();
    for (int i = 0; i < count; i++) begin
      int unsigned m0 = first_m0 + 3 * i;
      bit neg = 1'($urandom);
      windows.push_back(model_window(m0, ntaps, neg, cancel));
      job = '0;
      job.kind = BG_JOB_WINDOW;
      job.slot = 5'(Own);
      job.m0 = m0;
      job.ntaps = 7'(ntaps);
      job.code_neg = neg;
      job_valid = 1;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      @(negedge clk);
      job_valid = 0;
    end
    while (window_index < start_index + count) @(negedge clk);
    idle(20);
    begin
      int unsigned worst = 0;
      int unsigned total;
      for (int i = done_before + 2; i < done_before + count; i++) begin
        int unsigned gap = done_cycle[i] - done_cycle[i-1];
        if (gap > worst) worst = gap;
      end
      total = done_cycle[done_before+count-1] - done_cycle[done_before+1];
      $display("%s: %0d windows of %0d taps, cancel %0d: worst gap %0d cycles, mean %0d.%02d", NAME,
               count, ntaps, cancel, worst, total / (count - 2), (100 * total / (count - 2)) % 100);
      if (worst > WindowCycles) begin
        $error("%s: a window took %0d cycles, over the %0d of %0d channels", NAME, worst,
               WindowCycles, Chans);
        errors++;
      end
    end
  endtask

  // Gate beats of the one interval sent
  int unsigned gates = 0;

  always @(posedge clk) begin
    if (rst_n && gate_valid) begin
      longint power = 0;
      for (int i = 0; i < 4; i++) power += longint'(amp_source[i]) * longint'(amp_source[i]);
      gates++;
      if (gate.slot != 5'(Source) || gate.first != 32'(source_first)
          || gate.last != 32'(source_first + 255) || gate.power != 33'(power)) begin
        $error("%s: gate beat slot %0d first %0d power %0d, want %0d %0d %0d", NAME, gate.slot,
               gate.first, gate.power, Source, source_first, power);
        errors++;
      end
    end
  end

  initial begin
    glb = '0;
    cfg_valid = 0;
    cfg = '0;
    xint_valid = 0;
    xint = '0;
    amp_valid = 0;
    amp = '0;
    job_valid = 0;
    job = '0;
    bb_valid = 0;
    bb = '0;
    tpl_req_valid = 0;
    tpl_req = '0;
    #1 rst_n = 0;
    idle(4);
    rst_n = 1;
    idle(3);

    // Templates: the own slot and the source, each part within plus or minus 32,767
    for (int s = 1; s <= 2; s++) begin
      for (int j = 0; j < 64; j++) begin
        tpl[s][j][0] = $urandom_range(40000) - 20000;
        tpl[s][j][1] = $urandom_range(40000) - 20000;
        write_tap(s, j, tpl[s][j][0], tpl[s][j][1]);
      end
    end

    // Ring contents: a strong pulse of the source on top of noise
    source_first = 200;
    source_code  = 1;
    for (int m = 0; m < Samples; m++) begin
      for (int l = 0; l < 3; l++) begin
        sample[l][m][0] = $urandom_range(6000) - 3000;
        sample[l][m][1] = $urandom_range(6000) - 3000;
      end
      bb_valid = 1;
      bb.m = 64'(m);
      bb.loop0.re = 16'(sample[0][m][0]);
      bb.loop0.im = 16'(sample[0][m][1]);
      bb.loop1.re = 16'(sample[1][m][0]);
      bb.loop1.im = 16'(sample[1][m][1]);
      bb.loop2.re = 16'(sample[2][m][0]);
      bb.loop2.im = 16'(sample[2][m][1]);
      @(posedge clk);
      while (!bb_ready) @(posedge clk);
      @(negedge clk);
    end
    bb_valid = 0;

    // Settings: own slot weak and cancel allowed, source strong with a code word of -1 on pulse 0
    glb.cancel_en = 1;
    glb.xrate_guard = 16'd0;
    send_commit(Own, 32'h0008_0101, 32'h0, 32'h0000_0110);
    send_commit(Source, 32'h0008_0201, 32'h0000_0001, {16'(Gain), 16'h0000});
    amp_own = '{50, 20, -30, 10, 40, -25};
    amp_source = '{9000, -4000, 3000, 7000, -6000, 5000};
    send_amp(Own, amp_own);
    send_amp(Source, amp_source);
    xint_valid = 1;
    xint.slot  = 5'(Source);
    xint.first = 32'(source_first);
    xint.last  = 32'(source_first + 255);
    @(posedge clk);
    while (!xint_ready) @(posedge clk);
    @(negedge clk);
    xint_valid = 0;
    idle(4);

    // 64 own taps, then 16 own taps with all 64 of the source, then no cancel
    run_windows(12, 64, 1, 20);
    run_windows(12, 16, 1, 40);
    glb.cancel_en = 0;
    glb.xrate_guard = 16'd0;
    amp_source = '{0, 0, 0, 0, 0, 0};
    send_amp(Source, amp_source);
    run_windows(12, 64, 0, 25);

    if (windows.size() != window_index) begin
      $error("%s: %0d windows without results", NAME, windows.size() - window_index);
      errors++;
    end
    if (gates != (CFG.e_en ? 1 : 0)) begin
      $error("%s: %0d gate beats for one interval", NAME, gates);
      errors++;
    end
    $display("%s: %0d result beats checked", NAME, checked);
    if (errors == 0 && checked == 16 * windows.size()) $display("PASS %s", NAME);
    else $display("FAIL %s errors %0d", NAME, errors);
    $finish;
  end

  initial begin
    #(10 * 500_000);
    $display("FAIL %s watchdog", NAME);
    $finish;
  end

endmodule

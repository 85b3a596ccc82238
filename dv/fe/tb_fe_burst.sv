// bg_fe fed by bursts of strobes on consecutive cycles, driven from a clocked process as the time
// base drives them, against vectors from the bit-exact model (fe_model.py)
module tb_fe_burst #(
    parameter string  NAME = "tb_fe_burst",
    parameter string  VECS = "build/sigpath/fe/tb_fe_burst.txt",
    parameter longint SEED = 64'h0fe0_b075_7000_0001
);

  import bg_pkg::*;

  localparam int unsigned Div = 32;
  localparam int unsigned MaxBurst = 64;
  localparam int unsigned SegmentWatchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  logic sample_valid;
  logic sample_ready;
  bg_sample_t sample;
  logic hook_valid;
  logic hook_ready;
  bg_real_t hook;
  logic bb_valid;
  bg_bb_t bb;
  logic acq_valid;
  bg_bb_t acq;

  always #5 clk = !clk;

  bg_fe dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .glb_i         (glb),
      .sample_valid_i(sample_valid),
      .sample_ready_o(sample_ready),
      .sample_i      (sample),
      .notch_valid_o (hook_valid),
      .notch_ready_i (hook_ready),
      .notch_o       (hook),
      .notch_valid_i (hook_valid),
      .notch_ready_o (hook_ready),
      .notch_i       (hook),
      .bb_valid_o    (bb_valid),
      .bb_ready_i    (1'b1),
      .bb_o          (bb),
      .acq_valid_o   (acq_valid),
      .acq_ready_i   (1'b1),
      .acq_o         (acq)
  );

  // Random numbers, xorshift64
  longint unsigned rng = SEED;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic int unsigned urand(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  // Segment data
  int fd;
  logic [15:0] stim_a[$];
  logic [15:0] stim_b[$];
  logic [15:0] exp_bb[$][4];
  logic [15:0] exp_acq[$][4];
  int bb_seen;
  int acq_seen;
  int errors = 0;
  int total_bb = 0;
  int total_acq = 0;
  int total_samples = 0;
  int segments = 0;
  int skipped = 0;
  int bursts = 0;
  int longest = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %s: segment %0d: %s", NAME, segments, what);
  endtask

  // Strobes: each edge writes every input once, so a sample follows the previous one in the next
  // cycle whenever a burst goes on. A burst of B samples is followed by B x (DIV - 1) idle cycles,
  // which keeps the average at one sample per DIV cycles.
  bit feed_on = 1'b0;
  int next_sample;
  int burst_left;
  int idle_left;
  int run;

  always @(posedge clk) begin
    if (!rst_n || !feed_on) begin
      sample_valid <= 1'b0;
      burst_left = 0;
      idle_left = 0;
      run = 0;
    end else if (next_sample < stim_a.size() && idle_left == 0) begin
      if (burst_left == 0) begin
        burst_left = int'(urand(MaxBurst)) + 1;
        bursts++;
      end
      sample_valid <= 1'b1;
      sample.n <= BG_SAMPLE_W'(next_sample);
      sample.phase <= BG_PHASE_W'(next_sample % 10);
      sample.a <= stim_a[next_sample];
      sample.b <= stim_b[next_sample];
      next_sample++;
      total_samples++;
      run++;
      if (run > longest) longest = run;
      burst_left--;
      if (burst_left == 0) begin
        idle_left = run * int'(Div - 1);
        run = 0;
      end
    end else begin
      sample_valid <= 1'b0;
      if (idle_left > 0) idle_left--;
    end
  end

  // Every offered sample is taken (the unit also asserts it)
  always @(posedge clk) begin
    if (rst_n && sample_valid && !sample_ready) fail("sample offered while the input FIFO is full");
  end

  // Output checks
  always @(posedge clk) begin
    if (rst_n && bb_valid) begin
      if (bb_seen >= exp_bb.size()) fail("more 250 kHz outputs than expected");
      else begin
        if (bb.m !== 64'(bb_seen)) fail($sformatf("bb index %0d, expected %0d", bb.m, bb_seen));
        if (bb.loop0.re !== exp_bb[bb_seen][0] || bb.loop0.im !== exp_bb[bb_seen][1] ||
            bb.loop1.re !== exp_bb[bb_seen][2] || bb.loop1.im !== exp_bb[bb_seen][3])
          fail($sformatf("bb m %0d differs from the model", bb_seen));
      end
      bb_seen++;
      total_bb++;
    end
    if (rst_n && acq_valid) begin
      if (acq_seen >= exp_acq.size()) fail("more 62.5 kHz outputs than expected");
      else begin
        if (acq.m !== 64'(acq_seen))
          fail($sformatf("acq index %0d, expected %0d", acq.m, acq_seen));
        if (acq.loop0.re !== exp_acq[acq_seen][0] || acq.loop0.im !== exp_acq[acq_seen][1] ||
            acq.loop1.re !== exp_acq[acq_seen][2] || acq.loop1.im !== exp_acq[acq_seen][3])
          fail($sformatf("acq k %0d differs from the model", acq_seen));
      end
      acq_seen++;
      total_acq++;
    end
  end

  task automatic read_segment(output bit done, output int shift, output int cut);
    string word;
    int nsamp, nbb, nacq;
    int r;
    logic [63:0] idx;
    logic [15:0] v0, v1, v2, v3;
    stim_a.delete();
    stim_b.delete();
    exp_bb.delete();
    exp_acq.delete();
    r = $fscanf(fd, "%s", word);
    if (r != 1 || word == "end") begin
      done = 1'b1;
      return;
    end
    done = 1'b0;
    r = $fscanf(fd, "%d %d %d %d %d", nsamp, shift, cut, nbb, nacq);
    if (r != 5) $fatal(1, "FAIL %s: bad segment header", NAME);
    for (int i = 0; i < nsamp; i++) begin
      r = $fscanf(fd, "%h %h", v0, v1);
      if (r != 2) $fatal(1, "FAIL %s: bad sample line", NAME);
      stim_a.push_back(v0);
      stim_b.push_back(v1);
    end
    for (int i = 0; i < nbb; i++) begin
      r = $fscanf(fd, "%h %h %h %h %h", idx, v0, v1, v2, v3);
      if (r != 5 || idx != 64'(i)) $fatal(1, "FAIL %s: bad vector line", NAME);
      exp_bb.push_back('{v0, v1, v2, v3});
    end
    for (int i = 0; i < nacq; i++) begin
      r = $fscanf(fd, "%h %h %h %h %h", idx, v0, v1, v2, v3);
      if (r != 5 || idx != 64'(i)) $fatal(1, "FAIL %s: bad vector line", NAME);
      exp_acq.push_back('{v0, v1, v2, v3});
    end
  endtask

  initial begin
    bit done;
    int shift, cut;
    longint start;
    glb = '0;
    sample = '0;
    fd = $fopen(VECS, "r");
    if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", NAME, VECS);
    #1 rst_n = 1'b0;

    forever begin
      read_segment(done, shift, cut);
      if (done) break;
      // segments cut by a reset belong to the other benches
      if (cut != 0) begin
        skipped++;
        continue;
      end
      glb.dc_shift = 4'(shift);
      rst_n = 1'b0;
      feed_on = 1'b0;
      repeat (urand(4) + 2) @(negedge clk);
      bb_seen = 0;
      acq_seen = 0;
      next_sample = 0;
      rst_n = 1'b1;
      feed_on = 1'b1;
      start = 0;
      while (bb_seen < exp_bb.size() || acq_seen < exp_acq.size() ||
             next_sample < stim_a.size()) begin
        @(negedge clk);
        start++;
        if (start > longint'(SegmentWatchdog) * 40) begin
          $display("FAIL %s: watchdog in segment %0d (%0d of %0d outputs)", NAME, segments,
                   bb_seen, exp_bb.size());
          $fatal(1);
        end
      end
      repeat (200) @(negedge clk);
      segments++;
    end

    if (segments < 5 || total_bb < 1000 || longest < 32) fail("too little stimulus");
    $display("%s: %0d segments (%0d cut ones left out), %0d samples in %0d bursts of up to %0d",
             NAME, segments, skipped, total_samples, bursts, longest);
    $display("%s: %0d outputs at 250 kHz and %0d at 62.5 kHz", NAME, total_bb, total_acq);
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", NAME, errors);
      $fatal(1);
    end
  end

endmodule

// Self-checking bench of bg_fe against vectors from the bit-exact model (fe_model.py). With
// CLOCKED the strobes come from a clocked process, as the time base drives them, in bursts on
// consecutive cycles; segments cut by a reset are then left to the other benches.
module tb_fe_core #(
    parameter string  NAME    = "fe",
    parameter string  VECS    = "build/sigpath/fe/fe_vec.txt",
    parameter bit     STALL   = 1'b0,
    parameter bit     CLOCKED = 1'b0,
    parameter longint SEED    = 64'h0fe0_1234_5678_9abc
);

  import bg_pkg::*;

  localparam int unsigned SegmentWatchdog = 400000;
  localparam int unsigned Div = 32;
  localparam int unsigned MaxBurst = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  logic sample_valid;
  logic sample_ready;
  bg_sample_t sample;
  logic notch_out_valid;
  logic notch_out_ready;
  bg_real_t notch_out;
  logic notch_in_valid;
  logic notch_in_ready;
  bg_real_t notch_in;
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
      .notch_valid_o (notch_out_valid),
      .notch_ready_i (notch_out_ready),
      .notch_o       (notch_out),
      .notch_valid_i (notch_in_valid),
      .notch_ready_o (notch_in_ready),
      .notch_i       (notch_in),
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

  // Notch hook: a wire, or a stand-in that stalls and delays without changing the data
  bg_real_t hook_q[$];
  longint hook_due[$];
  longint now = 0;
  logic hook_ready;

  always @(posedge clk) now <= now + 1;

  logic stall_in_valid;
  bg_real_t stall_in;

  if (STALL) begin : g_stall
    assign notch_out_ready = hook_ready;
    assign notch_in_valid = stall_in_valid;
    assign notch_in = stall_in;
  end else begin : g_wire
    assign notch_out_ready = notch_in_ready;
    assign notch_in_valid = notch_out_valid;
    assign notch_in = notch_out;
  end

  // The stand-in holds its valid until taken, as the handshake requires
  always @(negedge clk) begin
    hook_ready <= urand(100) < 60;
    if (!rst_n) begin
      stall_in_valid <= 1'b0;
    end else if (!stall_in_valid) begin
      if (hook_q.size() > 0 && hook_due[0] <= now && urand(100) >= 30) begin
        stall_in_valid <= 1'b1;
        stall_in <= hook_q[0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hook_q.delete();
      hook_due.delete();
    end else if (STALL) begin
      if (stall_in_valid && notch_in_ready) begin
        void'(hook_q.pop_front());
        void'(hook_due.pop_front());
        stall_in_valid <= 1'b0;
      end
      if (notch_out_valid && notch_out_ready) begin
        hook_q.push_back(notch_out);
        hook_due.push_back(now + longint'(urand(40)));
      end
    end
  end

  // Expected values of the current segment
  int fd;
  logic [15:0] stim_a[$];
  logic [15:0] stim_b[$];
  logic [15:0] stim_e[$];
  logic [15:0] exp_bb[$][6];
  logic [15:0] exp_acq[$][6];
  // Without the E channel its outputs must stay zero
  localparam bit EChannel = BG_CFG_BUILD.e_en;
  int bb_seen;
  int acq_seen;
  int errors = 0;
  int total_bb = 0;
  int total_acq = 0;
  int segments = 0;
  int cuts = 0;
  int lat_min = 1 << 30;
  int lat_max = 0;
  int latency;
  longint issue_cycle[$];
  bit paced;
  int skipped = 0;
  int total_samples = 0;
  int bursts = 0;
  int longest = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %s: segment %0d: %s", NAME, segments, what);
  endtask

  // Clocked strobes: each edge writes every input once, so a sample follows the previous one in
  // the next cycle while a burst goes on. A burst of B samples is followed by B x (DIV - 1) idle
  // cycles, which keeps the average at one sample per DIV cycles.
  bit feed_on = 1'b0;
  int next_sample = 0;

  if (CLOCKED) begin : g_clocked_feed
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
        sample.e <= stim_e[next_sample];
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
      if (rst_n && sample_valid && !sample_ready)
        fail("sample offered while the input FIFO is full");
    end
  end

  // Output checks
  always @(posedge clk) begin
    if (rst_n && bb_valid) begin
      if (bb_seen >= exp_bb.size()) fail("more 250 kHz outputs than expected");
      else begin
        if (bb.m !== 64'(bb_seen)) fail($sformatf("bb index %0d, expected %0d", bb.m, bb_seen));
        if (bb.loop0.re !== exp_bb[bb_seen][0] || bb.loop0.im !== exp_bb[bb_seen][1] ||
            bb.loop1.re !== exp_bb[bb_seen][2] || bb.loop1.im !== exp_bb[bb_seen][3])
          fail($sformatf(
               "bb m %0d: %h %h %h %h, model %h %h %h %h",
               bb_seen,
               bb.loop0.re,
               bb.loop0.im,
               bb.loop1.re,
               bb.loop1.im,
               exp_bb[bb_seen][0],
               exp_bb[bb_seen][1],
               exp_bb[bb_seen][2],
               exp_bb[bb_seen][3]
               ));
        if (bb.loop2.re !== (EChannel ? exp_bb[bb_seen][4] : 16'h0) ||
            bb.loop2.im !== (EChannel ? exp_bb[bb_seen][5] : 16'h0))
          fail($sformatf(
               "bb m %0d: E channel %h %h, model %h %h",
               bb_seen,
               bb.loop2.re,
               bb.loop2.im,
               exp_bb[bb_seen][4],
               exp_bb[bb_seen][5]
               ));
        if (paced && issue_cycle.size() > bb_seen) begin
          latency = int'(now - issue_cycle[bb_seen]);
          if (latency < lat_min) lat_min = latency;
          if (latency > lat_max) lat_max = latency;
        end
      end
      bb_seen++;
      total_bb++;
    end
    if (rst_n && acq_valid) begin
      if (!bb_valid || bb.m[1:0] != 2'd3) fail("62.5 kHz output without its 250 kHz output");
      if (acq_seen >= exp_acq.size()) fail("more 62.5 kHz outputs than expected");
      else begin
        if (acq.m !== 64'(acq_seen))
          fail($sformatf("acq index %0d, expected %0d", acq.m, acq_seen));
        if (acq.loop0.re !== exp_acq[acq_seen][0] || acq.loop0.im !== exp_acq[acq_seen][1] ||
            acq.loop1.re !== exp_acq[acq_seen][2] || acq.loop1.im !== exp_acq[acq_seen][3])
          fail($sformatf("acq k %0d differs from the model", acq_seen));
        if (acq.loop2.re !== (EChannel ? exp_acq[acq_seen][4] : 16'h0) ||
            acq.loop2.im !== (EChannel ? exp_acq[acq_seen][5] : 16'h0))
          fail($sformatf("acq k %0d: E channel differs from the model", acq_seen));
      end
      acq_seen++;
      total_acq++;
    end
  end

  // Notch output order and stability
  logic [63:0] hook_n;
  always @(posedge clk) begin
    if (!rst_n) hook_n <= '0;
    else if (notch_out_valid && notch_out_ready) begin
      if (notch_out.n !== hook_n) fail($sformatf("notch n %0d, expected %0d", notch_out.n, hook_n));
      if (notch_out.phase !== 4'(hook_n % 10)) fail("notch phase is not n mod 10");
      hook_n <= hook_n + 1;
    end
  end

  task automatic read_segment(output bit done, output int shift, output int cut);
    string word;
    int nsamp, nbb, nacq;
    int r;
    logic [63:0] idx;
    logic [15:0] v0, v1, v2, v3, v4, v5;
    stim_a.delete();
    stim_b.delete();
    stim_e.delete();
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
      r = $fscanf(fd, "%h %h %h", v0, v1, v2);
      if (r != 3) $fatal(1, "FAIL %s: bad sample line", NAME);
      stim_a.push_back(v0);
      stim_b.push_back(v1);
      stim_e.push_back(v2);
    end
    for (int i = 0; i < nbb; i++) begin
      r = $fscanf(fd, "%h %h %h %h %h %h %h", idx, v0, v1, v2, v3, v4, v5);
      if (r != 7 || idx != 64'(i)) $fatal(1, "FAIL %s: bad vector line", NAME);
      exp_bb.push_back('{v0, v1, v2, v3, v4, v5});
    end
    for (int i = 0; i < nacq; i++) begin
      r = $fscanf(fd, "%h %h %h %h %h %h %h", idx, v0, v1, v2, v3, v4, v5);
      if (r != 7 || idx != 64'(i)) $fatal(1, "FAIL %s: bad vector line", NAME);
      exp_acq.push_back('{v0, v1, v2, v3, v4, v5});
    end
  endtask

  task automatic do_reset();
    rst_n   = 1'b0;
    feed_on = 1'b0;
    if (!CLOCKED) sample_valid = 1'b0;
    repeat (urand(4) + 1) @(negedge clk);
    bb_seen = 0;
    acq_seen = 0;
    next_sample = 0;
    issue_cycle.delete();
    rst_n   = 1'b1;
    feed_on = CLOCKED;
  endtask

  initial begin
    bit done;
    int shift, cut;
    int mode;
    int burst;
    int burst_len;
    longint start;
    glb = '0;
    sample = '0;
    if (!CLOCKED) sample_valid = 1'b0;
    stall_in_valid = 1'b0;
    stall_in = '0;
    fd = $fopen(VECS, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", NAME, VECS);
      $fatal(1);
    end
    #1 rst_n = 1'b0;
    @(negedge clk);

    forever begin
      read_segment(done, shift, cut);
      if (done) break;
      if (CLOCKED && cut != 0) begin
        skipped++;
        continue;
      end
      glb.dc_shift = 4'(shift);
      do_reset();
      mode = (segments == 0) ? 0 : urand(3);
      paced = (mode == 0) && !STALL && !CLOCKED;
      start = now;
      burst = 0;
      burst_len = 0;

      // feed: one sample per DIV cycles, bursts at one per cycle, or random gaps
      for (int i = 0; i < stim_a.size() && !CLOCKED; i++) begin
        if (cut != 0 && i == cut) break;
        sample = '0;
        sample.n = 64'(i);
        sample.phase = 4'(i % 10);
        sample.a = stim_a[i];
        sample.b = stim_b[i];
        sample.e = stim_e[i];
        sample_valid = 1'b1;
        if (!sample_ready) fail("input FIFO not ready");
        issue_cycle.push_back(now);
        @(negedge clk);
        sample_valid = 1'b0;
        case (mode)
          0: repeat (Div - 1) @(negedge clk);
          1: begin
            // bursts at one sample per cycle, at one sample per DIV cycles on average
            if (burst == 0) begin
              repeat (burst_len * (Div - 1)) @(negedge clk);
              burst_len = urand(200) + 1;
              burst = burst_len;
            end
            burst--;
          end
          default: repeat (urand(64)) @(negedge clk);
        endcase
        // drop the cycle stamps of the other samples so index m finds its own
        if (i % 4 != 3) void'(issue_cycle.pop_back());
      end

      if (cut != 0) begin
        repeat (urand(300)) @(negedge clk);
        cuts++;
        if (bb_seen == 0) fail("no output before the mid-stream reset");
      end else begin
        while (bb_seen < exp_bb.size() || acq_seen < exp_acq.size() ||
               (CLOCKED && next_sample < stim_a.size())) begin
          @(negedge clk);
          if (now - start > longint'(SegmentWatchdog) * 40) begin
            $display("FAIL %s: watchdog in segment %0d (%0d of %0d outputs)", NAME, segments,
                     bb_seen, exp_bb.size());
            $fatal(1);
          end
        end
        repeat (200) @(negedge clk);
      end
      segments++;
    end

    if (CLOCKED) begin
      if (segments < 5 || total_bb < 1000 || longest < 32) fail("too little stimulus");
      $display("%s: %0d segments (%0d cut ones left out), %0d samples in %0d bursts of up to %0d",
               NAME, segments, skipped, total_samples, bursts, longest);
    end else if (segments < 5 || cuts < 1 || total_bb < 1000) begin
      fail("too little stimulus");
    end
    $display("%s: %0d segments (%0d cut by reset), %0d outputs at 250 kHz, %0d at 62.5 kHz", NAME,
             segments, cuts, total_bb, total_acq);
    if (!STALL && !CLOCKED)
      $display("%s: input to output latency at DIV 32: %0d to %0d cycles", NAME, lat_min, lat_max);
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", NAME, errors);
      $fatal(1);
    end
  end

endmodule

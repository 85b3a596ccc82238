// Testbench of the acquisition unit with the real correlator on its acquisition port. It replays
// an event file written by the reference model (dv/acq/acq_model.py) and checks every status,
// peak table and handoff answer that the file expects.
module tb_acq #(
    parameter string       NAME   = "acq",
    parameter string       EVENTS = "build/acq/acq/events.txt",
    parameter int unsigned DEPTH  = 256,
    // Share of chunk headers held back, in percent, as if tracking had the correlator
    parameter int unsigned HOLD   = 0,
    // Build the unit with the E channel and its nulling product
    parameter bit          E_EN   = 1'b0
);

  import bg_pkg::*;

  localparam bg_cfg_t Cfg = '{
      notch_en: 1'b0,
      cancel_en: 1'b0,
      ppm_en: 1'b0,
      e_en: E_EN,
      num_slots: 7'd32,
      fold_depth: 18'(DEPTH),
      axi_addr_w: 7'd40
  };
  localparam longint unsigned Watchdog = 64'd20_000_000;

  logic clk;
  logic rst_n;

  // Reset falls before the first clock edge, so every flop sees it
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 forever #1 clk = !clk;
  end

  // DUT and correlator
  logic            bb_valid;
  logic            bb_ready;
  bg_bb_t          bb;
  bg_acq_cfg_t     cfg;
  bg_acq_stat_t    stat;
  logic            hreq_valid;
  logic            hreq_ready;
  bg_handoff_req_t hreq;
  logic            hrsp_valid;
  logic            hrsp_ready;
  bg_handoff_t     hrsp;
  logic            req_valid;
  logic            req_ready;
  bg_acq_req_t     req;
  logic            smp_valid;
  logic            smp_ready;
  bg_acq_smp_t     smp;
  logic            rsp_valid;
  logic            rsp_ready;
  bg_acq_rsp_t     rsp;
  bg_null_mat_t    mat;
  logic            mat_valid;

  bg_acq #(
      .CFG(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bb_valid_i     (bb_valid),
      .bb_ready_o     (bb_ready),
      .bb_i           (bb),
      .mat_i          (mat),
      .mat_valid_i    (mat_valid),
      .cfg_i          (cfg),
      .stat_o         (stat),
      .hreq_valid_i   (hreq_valid),
      .hreq_ready_o   (hreq_ready),
      .hreq_i         (hreq),
      .hrsp_valid_o   (hrsp_valid),
      .hrsp_ready_i   (hrsp_ready),
      .hrsp_o         (hrsp),
      .acq_req_valid_o(req_valid),
      .acq_req_ready_i(req_ready),
      .acq_req_o      (req),
      .acq_smp_valid_o(smp_valid),
      .acq_smp_ready_i(smp_ready),
      .acq_smp_o      (smp),
      .acq_rsp_valid_i(rsp_valid),
      .acq_rsp_ready_o(rsp_ready),
      .acq_rsp_i      (rsp)
  );

  bg_corr_feed_t       feed;
  logic                feed_valid;
  bg_cplx16_t    [1:0] ctap;
  bg_corr_rsp_t        corr_rsp;
  logic                corr_rsp_valid;
  logic                job_ready;
  logic                tpl_ready;
  bg_tpl_rsp_t         tpl_rsp;
  logic                tpl_rsp_valid;
  logic                corr_bb_ready;
  bg_err_t             corr_err;
  logic                corr_req_ready;
  logic                hold = 1'b0;
  int                  hold_left = 0;
  int                  held = 0;

  assign req_ready = corr_req_ready && !hold;

  // Tracking load: a header is held for up to 300 cycles at random
  always @(posedge clk) begin
    if (hold_left > 0) begin
      hold_left <= hold_left - 1;
      if (hold_left == 1) hold <= 1'b0;
    end else if (req_valid && !hold && HOLD != 0 && $urandom_range(0, 99) < HOLD) begin
      hold <= 1'b1;
      hold_left <= $urandom_range(1, 300);
      held <= held + 1;
    end
  end

  bg_corr #(
      .CFG(Cfg)
  ) u_corr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bb_i           ('0),
      .bb_valid_i     (1'b0),
      .bb_ready_o     (corr_bb_ready),
      .job_i          ('0),
      .job_valid_i    (1'b0),
      .job_ready_o    (job_ready),
      .rsp_o          (corr_rsp),
      .rsp_valid_o    (corr_rsp_valid),
      .rsp_ready_i    (1'b1),
      .tpl_req_i      ('0),
      .tpl_req_valid_i(1'b0),
      .tpl_req_ready_o(tpl_ready),
      .tpl_rsp_o      (tpl_rsp),
      .tpl_rsp_valid_o(tpl_rsp_valid),
      .acq_req_i      (req),
      .acq_req_valid_i(req_valid && !hold),
      .acq_req_ready_o(corr_req_ready),
      .acq_smp_i      (smp),
      .acq_smp_valid_i(smp_valid),
      .acq_smp_ready_o(smp_ready),
      .acq_rsp_o      (rsp),
      .acq_rsp_valid_o(rsp_valid),
      .acq_rsp_ready_i(rsp_ready),
      .feed_o         (feed),
      .feed_valid_o   (feed_valid),
      .feed_i         (feed),
      .feed_valid_i   (feed_valid),
      .ctap_bank_i    (1'b0),
      .ctap_addr_i    ('0),
      .ctap_o         (ctap),
      .err_o          (corr_err)
  );

  // Event counters and protocol monitors. Edges are labelled with the value of cycle that the
  // always block reads at them, and a strobe set at a falling edge is taken at the next label.
  longint unsigned cycle = 0;
  longint unsigned launch_label = 0;
  longint unsigned pass_duration = 0;
  logic [15:0] seen_pass = '0;
  string last_kind = "";
  int errors = 0;
  int checks = 0;
  int done_events = 0;
  int refused_events = 0;
  int chunk_beats = 0;
  int max_chunk = 0;
  bit in_chunk = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) in_chunk = 0;
    if (rst_n) begin
      // Launch: first edge that sees the new pass number; done_evt comes one edge after the pass end
      if (stat.pass != seen_pass) begin
        seen_pass <= stat.pass;
        launch_label <= cycle;
      end
      if (stat.done_evt) pass_duration <= cycle - launch_label;
      if (stat.done_evt) done_events++;
      if (stat.refused_evt) refused_events++;
      if (bb_valid && !bb_ready) begin
        $display("FAIL %s: beat offered while bb_ready_o is low at cycle %0d", NAME, cycle);
        errors++;
      end
      if (rsp_valid && !rsp_ready) begin
        $display("FAIL %s: tap sum stalled at cycle %0d", NAME, cycle);
        errors++;
      end
      if (req_valid && req_ready) begin
        in_chunk = 1;
        chunk_beats = 0;
      end
      if (in_chunk && !(smp_valid && smp_ready) && chunk_beats != 0) begin
        $display("FAIL %s: gap in a chunk at cycle %0d", NAME, cycle);
        errors++;
      end
      if (smp_valid && smp_ready) begin
        chunk_beats++;
        if (smp.last) begin
          in_chunk = 0;
          if (chunk_beats > max_chunk) max_chunk = chunk_beats;
          if (chunk_beats > 256) begin
            $display("FAIL %s: chunk of %0d beats", NAME, chunk_beats);
            errors++;
          end
        end
      end
    end
    if (cycle > Watchdog) begin
      $display("FAIL %s: watchdog at cycle %0d, event %s", NAME, cycle, last_kind);
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", NAME, what, cycle);
    if (errors > 20) begin
      $display("FAIL %s: too many errors", NAME);
      $fatal(1);
    end
  endtask

  task automatic check64(input string what, input logic [63:0] seen, input logic [63:0] want);
    checks++;
    if (seen !== want)
      fail($sformatf("%s: seen %0d (0x%0h), expected %0d (0x%0h)", what, seen, seen, want, want));
  endtask

  // Handoff with a stalled answer now and then
  longint unsigned t_accept;
  int handoff_max = 0;

  task automatic handoff(input int pass, input int peak, input int slot, input int lead,
                         input bit first_cycle);
    int stall;
    hreq.pass  = 16'(pass);
    hreq.peak  = 3'(peak);
    hreq.slot  = 5'(slot);
    hreq.lead  = 24'(lead);
    hreq_valid = 1'b1;
    if (first_cycle) begin
      checks++;
      if (hreq_ready) fail("handoff ready in the first cycle after reset");
    end
    while (!hreq_ready) @(negedge clk);
    @(negedge clk);
    hreq_valid = 1'b0;
    t_accept = cycle;
    stall = $urandom_range(0, 3);
    hrsp_ready = 1'b0;
    while (!hrsp_valid) @(negedge clk);
    if (cycle - t_accept > handoff_max) handoff_max = int'(cycle - t_accept);
    repeat (stall) @(negedge clk);
    hrsp_ready = 1'b1;
    @(negedge clk);
    hrsp_ready = 1'b0;
  endtask

  int fd;
  int gap = 6;
  longint unsigned last_beat = 0;
  longint unsigned limit = 0;
  longint unsigned measured = 0;
  int refused_seen = 0;
  int last_pass = 0;
  bg_handoff_t answer;

  task automatic beat(input longint m, input int r0, input int i0, input int r1, input int i1);
    bb.m = 64'(m);
    bb.loop0.re = 16'(r0);
    bb.loop0.im = 16'(i0);
    bb.loop1.re = 16'(r1);
    bb.loop1.im = 16'(i1);
    bb_valid = 1'b1;
    @(negedge clk);
    bb_valid  = 1'b0;
    last_beat = cycle;
    repeat (gap - 1) @(negedge clk);
  endtask

  task automatic strobe(input int start, input int stop, input int rearm);
    cfg.start = start[0];
    cfg.stop  = stop[0];
    cfg.rearm = rearm[0];
    @(negedge clk);
    cfg.start = 1'b0;
    cfg.stop  = 1'b0;
    cfg.rearm = 1'b0;
  endtask

  // Answer capture
  always @(posedge clk) begin
    if (hrsp_valid && hrsp_ready) answer <= hrsp;
  end

  initial begin
    string kind;
    int code;
    longint a, b, c, d, e, f, r2;
    bit ok;

    cfg = '0;
    bb = '0;
    bb_valid = 1'b0;
    mat = '0;
    mat_valid = 1'b0;
    hreq = '0;
    hreq_valid = 1'b0;
    hrsp_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fd = $fopen(EVENTS, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", NAME, EVENTS);
      $fatal(1);
    end

    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        fail("event file ends without X");
        break;
      end
      if (kind == "X") break;
      last_kind = kind;
      case (kind)
        "G": begin
          code = $fscanf(fd, "%d", gap);
        end
        "C": begin
          int v[10];
          for (int i = 0; i < 10; i++) code = $fscanf(fd, "%d", v[i]);
          cfg.mode = bg_acq_mode_e'(v[0]);
          cfg.gri = 24'(v[1]);
          cfg.gri_frac = 32'(v[2]);
          cfg.folds = 7'(v[3]);
          cfg.pulses = 5'(v[4]);
          cfg.spacing = 16'(v[5]);
          cfg.code_ma = 16'(v[6]);
          cfg.code_mb = 16'(v[7]);
          cfg.code_sa = 16'(v[8]);
          cfg.code_sb = 16'(v[9]);
          for (int j = 0; j < 16; j++) begin
            int re;
            int im;
            code = $fscanf(fd, "%d %d", re, im);
            cfg.taps[j] = {16'(im), 16'(re)};
          end
        end
        "K": begin
          code = $fscanf(fd, "%d %d %d", a, b, c);
          strobe(int'(a), int'(b), int'(c));
        end
        "HK": begin
          // Strobes taken at the edge that accepts the next handoff
          longint p;
          longint q;
          longint r;
          longint s;
          code = $fscanf(fd, "%d %d %d", a, b, c);
          code = $fscanf(fd, "%s %d %d %d %d", kind, p, q, r, s);
          checks++;
          if (kind != "H") fail("HK without its handoff");
          if (!hreq_ready) fail("handoff not ready for a strobe in its cycle");
          fork
            strobe(int'(a), int'(b), int'(c));
            handoff(int'(p), int'(q), int'(r), int'(s), 1'b0);
          join
        end
        "BK": begin
          // A beat and a strobe delay cycles later
          longint delay;
          longint m;
          longint r0;
          longint i0;
          longint r1;
          longint i1;
          int span;
          code = $fscanf(fd, "%d %d %d %d", delay, a, b, c);
          code = $fscanf(fd, "%d %d %d %d %d", m, r0, i0, r1, i1);
          bb.m = 64'(m);
          bb.loop0.re = 16'(r0);
          bb.loop0.im = 16'(i0);
          bb.loop1.re = 16'(r1);
          bb.loop1.im = 16'(i1);
          bb_valid = 1'b1;
          span = (int'(delay) + 1 > gap) ? int'(delay) + 1 : gap;
          for (int k = 0; k < span; k++) begin
            if (k == int'(delay)) begin
              cfg.start = a[0];
              cfg.stop  = b[0];
              cfg.rearm = c[0];
            end
            @(negedge clk);
            if (k == 0) last_beat = cycle;
            bb_valid  = 1'b0;
            cfg.start = 1'b0;
            cfg.stop  = 1'b0;
            cfg.rearm = 1'b0;
          end
        end
        "S": begin
          // REARM at the edge of the next pass end plus j, timed by the last measured pass
          longint unsigned t0;
          longint unsigned target;
          code = $fscanf(fd, "%d", a);
          t0   = cycle;
          while (launch_label <= last_beat && cycle - t0 < 100) @(negedge clk);
          checks++;
          if (launch_label <= last_beat) fail("no pass launch after the last beat");
          else if (pass_duration == 0) fail("no pass measured before a timed REARM");
          else begin
            target = launch_label - 1 + pass_duration + 64'(a);
            if (target < cycle) fail("timed REARM already past");
            while (cycle < target) @(negedge clk);
            strobe(0, 0, 1);
          end
        end
        "P": begin
          code = $fscanf(fd, "%d", a);
          repeat (8) @(negedge clk);
          check64("ACQ_STATUS pass", 64'(stat.pass), 64'(a));
        end
        "B": begin
          code = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
          beat(a, int'(b), int'(c), int'(d), int'(e));
        end
        "B3": begin
          // A beat with the E channel
          code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, r2);
          if (code != 7) fail("short B3 event");
          bb.loop2.re = 16'(f);
          bb.loop2.im = 16'(r2);
          beat(a, int'(b), int'(c), int'(d), int'(e));
        end
        "MT": begin
          // One publication of bg_null, for one cycle
          longint v[13];
          for (int i = 0; i < 13; i++) begin
            if ($fscanf(fd, "%d", v[i]) != 1) fail("short MT event");
          end
          mat.ident = v[0][0];
          mat.sat = v[1][0];
          mat.m_last = 32'(v[2]);
          mat.k = 4'(v[3]);
          for (int c2 = 0; c2 < 3; c2++) begin
            mat.diag[c2]   = 16'(v[4+c2]);
            mat.off[c2].re = 16'(v[7+2*c2]);
            mat.off[c2].im = 16'(v[8+2*c2]);
          end
          mat_valid = 1'b1;
          @(negedge clk);
          mat_valid = 1'b0;
          // The unit must take the matrix only with its strobe
          mat = bg_null_mat_t'(
              $bits(bg_null_mat_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
        end
        "D": begin
          code = $fscanf(fd, "%d", a);
          repeat (a) @(negedge clk);
        end
        "M": begin
          code = $fscanf(fd, "%d", limit);
        end
        "W": begin
          longint unsigned t0;
          t0 = cycle;
          while (!stat.done && cycle - t0 < 4_000_000) @(negedge clk);
          measured = cycle - last_beat;
          if (!stat.done) fail("no done within 4,000,000 cycles");
          check64("ACQ_STATUS done", 64'(stat.done), 64'(1));
          if (limit != 0) begin
            $display("%s: last fold sample to done in %0d cycles, longest chunk %0d beats", NAME,
                     measured, max_chunk);
            checks++;
            if (measured > limit)
              fail($sformatf("pass took %0d cycles, limit %0d", measured, limit));
            limit = 0;
          end
        end
        "T": ;
        "E": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          check64("table pass", 64'(stat.peak_pass), 64'(a));
          last_pass = int'(a);
          check64("table GRI", 64'(stat.peak_gri), 64'(b));
          check64("table GRI fraction", 64'(stat.peak_gri_frac), 64'(c));
          check64("table origin", stat.peak_origin, 64'(d));
          for (int i = 0; i < 8; i++) begin
            longint unsigned en;
            code = $fscanf(fd, "%s %d %d %d %d", kind, a, b, c, en);
            check64($sformatf("peak %0d valid", i), 64'(stat.peaks[i].valid), 64'(a));
            if (a != 0) begin
              check64($sformatf("peak %0d code set", i), 64'(stat.peaks[i].code_set), 64'(b));
              check64($sformatf("peak %0d offset", i), 64'(stat.peaks[i].offset), 64'(c));
              check64($sformatf("peak %0d energy", i), stat.peaks[i].energy, en);
            end
          end
        end
        "L": begin
          // The table must equal the expected one with the same fold origin
          int count;
          int found;
          code  = $fscanf(fd, "%d", count);
          found = 0;
          checks++;
          if (stat.peak_pass <= 16'(last_pass)) fail("table did not advance to a later pass");
          for (int n = 0; n < count; n++) begin
            longint unsigned origin;
            bit match;
            code  = $fscanf(fd, "%s %d %d %d %d", kind, a, b, c, origin);
            match = stat.peak_origin == origin;
            if (match) begin
              found++;
              check64("table GRI", 64'(stat.peak_gri), 64'(b));
              check64("table GRI fraction", 64'(stat.peak_gri_frac), 64'(c));
            end
            for (int i = 0; i < 8; i++) begin
              longint unsigned en;
              code = $fscanf(fd, "%s %d %d %d %d", kind, a, b, c, en);
              if (match) begin
                check64($sformatf("peak %0d valid", i), 64'(stat.peaks[i].valid), 64'(a));
                if (a != 0) begin
                  check64($sformatf("peak %0d code set", i), 64'(stat.peaks[i].code_set), 64'(b));
                  check64($sformatf("peak %0d offset", i), 64'(stat.peaks[i].offset), 64'(c));
                  check64($sformatf("peak %0d energy", i), stat.peaks[i].energy, en);
                end
              end
            end
          end
          $display("%s: table of pass %0d among %0d candidate accumulations", NAME, stat.peak_pass,
                   count);
          checks++;
          if (found != 1)
            fail($sformatf(
                 "table origin %0d matches %0d expected accumulations", stat.peak_origin, found));
        end
        "N": check64("ACQ_STATUS done", 64'(stat.done), 64'(0));
        "I": check64("ACQ_STATUS busy", 64'(stat.busy), 64'(0));
        "F": begin
          code = $fscanf(fd, "%d", a);
          repeat (2) @(negedge clk);
          check64("settings error", 64'(stat.err_depth), 64'(a));
          check64("refused events", 64'(refused_events), 64'(refused_seen + int'(a)));
          refused_seen = refused_events;
        end
        "H": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          handoff(int'(a), int'(b), int'(c), int'(d), 1'b0);
        end
        "A": begin
          longint unsigned n;
          code = $fscanf(fd, "%d %d %d %d %d %d", a, b, n, d, e, f);
          check64("handoff ok", 64'(answer.ok), 64'(a));
          check64("handoff slot", 64'(answer.slot), 64'(b));
          check64("handoff start", answer.start.n, n);
          check64("handoff fraction", 64'(answer.start.frac), 64'(d));
          check64("handoff A code", 64'(answer.code_a), 64'(e));
          check64("handoff B code", 64'(answer.code_b), 64'(f));
        end
        "Z": begin
          longint m;
          int r0;
          int i0;
          int r1;
          int i1;
          code  = $fscanf(fd, "%d", a);
          // Reset between edges in mid-pass
          rst_n = 1'b0;
          repeat (a) @(negedge clk);
          rst_n = 1'b1;
          check64("busy after reset", 64'(stat.busy), 64'(0));
          check64("pass after reset", 64'(stat.pass), 64'(0));
          check64("table pass after reset", 64'(stat.peak_pass), 64'(0));
          // First cycle after reset: a start, a beat and a handoff together
          code = $fscanf(fd, "%s %d %d %d %d %d", kind, m, r0, i0, r1, i1);
          cfg.start = 1'b1;
          bb.m = 64'(m);
          bb.loop0 = {16'(i0), 16'(r0)};
          bb.loop1 = {16'(i1), 16'(r1)};
          bb_valid = 1'b1;
          fork
            begin
              @(negedge clk);
              cfg.start = 1'b0;
              bb_valid  = 1'b0;
            end
            handoff(0, 0, 1, 2000, 1'b1);
          join
          repeat (gap) @(negedge clk);
        end
        default: begin
          fail($sformatf("unknown event %s", kind));
          break;
        end
      endcase
    end

    repeat (20) @(negedge clk);
    checks++;
    if (corr_err.lost_window) fail("correlator reported an error");
    if (checks < 10) fail($sformatf("only %0d checks", checks));
    $display("%s: %0d checks, %0d done events, %0d refused starts, %0d cycles", NAME, checks,
             done_events, refused_events, cycle);
    if (HOLD != 0) $display("%s: %0d chunk headers held back", NAME, held);
    if (HOLD != 0) begin
      checks++;
      if (held < 10) fail($sformatf("only %0d headers held back", held));
    end
    if (handoff_max != 0)
      $display("%s: longest handoff answer %0d cycles after acceptance", NAME, handoff_max);
    checks++;
    if (handoff_max > 100) fail($sformatf("handoff answer after %0d cycles", handoff_max));
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

endmodule

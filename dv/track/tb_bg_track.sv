// Testbench of bg_track against the model's vectors: drives the stimulus with random gaps and
// random backpressure on every output, and compares each output beat in order. WAIT_LIMIT bounds
// the cycles any window beat waits at the input.
module tb_bg_track #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter string NAME = "track",
    parameter string DIR = "build/track/rand",
    parameter int unsigned WATCHDOG = 3_000_000,
    parameter int unsigned CHAIN_LIMIT = 0,
    parameter int unsigned WAIT_LIMIT = 0
);

  import bg_pkg::*;

  logic                 clk;
  logic                 rst_n;
  bg_corr_rsp_t         rsp;
  logic                 rsp_valid;
  logic                 rsp_ready;
  bg_cfgbc_t            cfg;
  logic                 cfg_valid;
  logic                 cfg_ready;
  bg_glb_t              glb;
  bg_notch_dly_t        notch;
  logic          [63:0] notch_n;
  bg_grp_t              grp;
  logic                 grp_valid;
  logic                 grp_ready;
  bg_ppm_req_t          ppm;
  logic                 ppm_valid;
  logic                 ppm_ready;
  bg_amp_t              amp;
  logic                 amp_valid;
  logic                 amp_ready;
  bg_null_mat_t         mat;
  logic                 mat_valid;
  bg_null_u_t           nullu;
  logic                 nullu_valid;

  bg_track #(
      .CFG(CFG)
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
      .notch_n_i    (notch_n),
      .grp_o        (grp),
      .grp_valid_o  (grp_valid),
      .grp_ready_i  (grp_ready),
      .ppm_o        (ppm),
      .ppm_valid_o  (ppm_valid),
      .ppm_ready_i  (ppm_ready),
      .amp_o        (amp),
      .amp_valid_o  (amp_valid),
      .amp_ready_i  (amp_ready),
      .mat_i        (mat),
      .mat_valid_i  (mat_valid),
      .nullu_o      (nullu),
      .nullu_valid_o(nullu_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expected beats
  bg_grp_t                     exp_grp   [       $];
  bg_ppm_req_t                 exp_ppm   [       $];
  bg_amp_t                     exp_amp   [       $];
  bg_null_u_t                  exp_nullu [       $];
  int                          n_nullu;
  int                          n_grp;
  int                          n_ppm;
  int                          n_amp;
  int                          errors;
  longint                      cycle;
  longint                      last_in;
  logic signed [BG_TRIM_W-1:0] last_rate [BG_SLOTS];
  logic        [ BG_SLOTS-1:0] have_rate;
  longint                      last_out;
  longint                      wait_max;
  bit                          done;

  task automatic load_expected();
    int fd;
    bg_grp_t g;
    bg_ppm_req_t p;
    bg_amp_t a;
    bg_null_u_t u;
    fd = $fopen({DIR, "/grp.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/grp.txt", NAME, DIR);
    while ($fscanf(fd, "%h", g) == 1) exp_grp.push_back(g);
    $fclose(fd);
    fd = $fopen({DIR, "/ppm.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/ppm.txt", NAME, DIR);
    while ($fscanf(fd, "%h", p) == 1) exp_ppm.push_back(p);
    $fclose(fd);
    fd = $fopen({DIR, "/amp.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/amp.txt", NAME, DIR);
    while ($fscanf(fd, "%h", a) == 1) exp_amp.push_back(a);
    $fclose(fd);
    fd = $fopen({DIR, "/nullu.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/nullu.txt", NAME, DIR);
    while ($fscanf(fd, "%h", u) == 1) exp_nullu.push_back(u);
    $fclose(fd);
  endtask

  // Output checks and random backpressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    grp_ready <= (CHAIN_LIMIT != 0) || ($urandom_range(0, 99) < 70);
    ppm_ready <= (CHAIN_LIMIT != 0) || ($urandom_range(0, 99) < ((cycle / 5000) % 2 == 1 ? 5 : 60));
    amp_ready <= (CHAIN_LIMIT != 0) || ($urandom_range(0, 99) < 80);
    if (rsp_valid && rsp_ready) last_in <= cycle;
    if (grp_valid && grp_ready) last_out <= cycle;
    if (!rst_n) have_rate <= '0;
    if (rst_n && grp_valid && grp_ready) begin
      // No measurement: no phase step, rate kept, empty points
      if (grp.hdr.coast && ((grp.hdr.phase_step != '0 && !grp.hdr.sig_switch) ||
                            grp.hdr.phase_err != '0 ||
                            (have_rate[grp.hdr.slot] && !grp.hdr.start &&
                             grp.hdr.rate != last_rate[grp.hdr.slot]))) begin
        $display("FAIL %s: coast group of slot %0d moved the loop", NAME, grp.hdr.slot);
        errors++;
      end
      if (grp.hdr.measured == '0 && (grp.c.re != '0 || grp.c.im != '0 || !grp.hdr.coast)) begin
        $display("FAIL %s: empty group of slot %0d not coast with zero points", NAME, grp.hdr.slot);
        errors++;
      end
      if (grp.last) begin
        last_rate[grp.hdr.slot] <= grp.hdr.rate;
        have_rate[grp.hdr.slot] <= 1'b1;
      end
      if (n_grp >= exp_grp.size()) begin
        $display("FAIL %s: extra group beat %h", NAME, grp);
        errors++;
      end else if (grp !== exp_grp[n_grp]) begin
        $display("FAIL %s: group beat %0d slot %0d point %0d differs", NAME, n_grp, grp.hdr.slot,
                 grp.point);
        $display("  got %h", grp);
        $display("  exp %h", exp_grp[n_grp]);
        errors++;
      end
      n_grp++;
    end
    if (rst_n && ppm_valid && ppm_ready) begin
      if (n_ppm >= exp_ppm.size()) begin
        $display("FAIL %s: extra PPM beat %h", NAME, ppm);
        errors++;
      end else if (ppm !== exp_ppm[n_ppm]) begin
        $display("FAIL %s: PPM beat %0d differs\n  got %h\n  exp %h", NAME, n_ppm, ppm,
                 exp_ppm[n_ppm]);
        errors++;
      end
      n_ppm++;
    end
    if (rst_n && amp_valid && amp_ready) begin
      if (n_amp >= exp_amp.size()) begin
        $display("FAIL %s: extra amplitude %h", NAME, amp);
        errors++;
      end else if (amp !== exp_amp[n_amp]) begin
        $display("FAIL %s: amplitude %0d differs\n  got %h\n  exp %h", NAME, n_amp, amp,
                 exp_amp[n_amp]);
        errors++;
      end
      n_amp++;
    end
    if (rst_n && nullu_valid) begin
      if (n_nullu >= exp_nullu.size()) begin
        $display("FAIL %s: extra weight beat %h", NAME, nullu);
        errors++;
      end else if (nullu !== exp_nullu[n_nullu]) begin
        $display("FAIL %s: weight beat %0d differs\n  got %h\n  exp %h", NAME, n_nullu, nullu,
                 exp_nullu[n_nullu]);
        errors++;
      end
      n_nullu++;
    end
    if (errors > 10) begin
      $display("FAIL %s: too many errors", NAME);
      $finish;
    end
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL %s: watchdog at cycle %0d (groups %0d/%0d, ppm %0d/%0d, amp %0d/%0d)", NAME,
               cycle, n_grp, exp_grp.size(), n_ppm, exp_ppm.size(), n_amp, exp_amp.size());
      $display("  weights %0d/%0d", n_nullu, exp_nullu.size());
      $fatal(1);
    end
  end

  // No output valid during reset
  always @(posedge clk) begin
    if (!rst_n && (grp_valid || ppm_valid || amp_valid || rsp_ready || cfg_ready)) begin
      $display("FAIL %s: handshake active during reset", NAME);
      errors++;
    end
  end

  // One beat line into a response
  task automatic read_beat(int fd, output bg_corr_rsp_t beat);
    logic [63:0] f[25];
    bg_corr_rsp_t rsp;
    for (int i = 0; i < 25; i++) begin
      if ($fscanf(fd, "%h", f[i]) != 1) $fatal(1, "FAIL %s: short beat line", NAME);
    end
    rsp = '0;
    rsp.res = bg_res_e'(f[0][1:0]);
    rsp.job.kind = (f[0][1:0] == 2'd3) ? BG_JOB_TOKEN : BG_JOB_WINDOW;
    rsp.job.slot = f[1][4:0];
    rsp.job.seq = f[2][15:0];
    rsp.job.parity = f[3][0];
    rsp.job.start = f[4][0];
    rsp.job.late = f[5][0];
    rsp.job.pulse = f[6][3:0];
    rsp.job.last = f[7][0];
    rsp.job.data = f[8][0];
    rsp.job.cancel.en = f[9][0];
    rsp.job.blank = (f[0][1:0] == 2'd1);
    rsp.job.lost = (f[0][1:0] == 2'd2);
    rsp.job.sub = f[10][31:0];
    rsp.job.g.n = f[11];
    rsp.job.g.frac = f[12][31:0];
    rsp.job.ts.sec = f[13][47:0];
    rsp.job.ts.ns = f[14][31:0];
    rsp.job.ts.frac = f[15][15:0];
    rsp.point = f[16][3:0];
    rsp.last = f[17][0];
    rsp.c0.re = f[18][39:0];
    rsp.c0.im = f[19][39:0];
    rsp.c1.re = f[20][39:0];
    rsp.c1.im = f[21][39:0];
    rsp.c2.re = f[22][39:0];
    rsp.c2.im = f[23][39:0];
    rsp.job.m0 = f[24][31:0];
    beat = rsp;
  endtask

  // Matrix fields of an M or P line
  task automatic read_mat(int fd, output bg_null_mat_t published);
    logic [63:0] f[13];
    for (int i = 0; i < 13; i++) begin
      if ($fscanf(fd, "%h", f[i]) != 1) $fatal(1, "FAIL %s: short matrix line", NAME);
    end
    published = '0;
    published.ident = f[0][0];
    published.sat = f[1][0];
    published.m_last = f[2][31:0];
    published.k = f[3][3:0];
    for (int i = 0; i < 3; i++) begin
      published.diag[i]   = f[4+i][15:0];
      published.off[i].re = f[7+2*i][15:0];
      published.off[i].im = f[8+2*i][15:0];
    end
  endtask

  task automatic send_beat(int fd);
    bg_corr_rsp_t beat;
    int unsigned gap;
    longint presented;
    read_beat(fd, beat);
    gap = (CHAIN_LIMIT != 0) ? 99 : $urandom_range(0, 99);
    @(negedge clk);
    if (gap < 30) repeat ($urandom_range(1, 4)) @(negedge clk);
    rsp = beat;
    rsp_valid = 1'b1;
    presented = cycle;
    #1;
    while (!rsp_ready) begin
      @(negedge clk);
      #1;
    end
    if (rsp.res != BG_RES_TOKEN && cycle - presented > wait_max) wait_max = cycle - presented;
    @(posedge clk);
    rsp_valid <= 1'b0;
  endtask

  initial begin
    int fd;
    string kind;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;
    logic [63:0] e;
    logic [63:0] f_skip;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    cfg_valid = 1'b0;
    cfg = '0;
    notch = '0;
    notch_n = '0;
    glb = '0;
    glb.dc_shift = 4'd10;
    glb.null_cfg.den_e = 6'd16;
    mat = '0;
    mat_valid = 1'b0;
    n_nullu = 0;
    wait_max = 0;
    errors = 0;
    cycle = 0;
    n_grp = 0;
    n_ppm = 0;
    n_amp = 0;
    done = 1'b0;
    load_expected();
    fd = $fopen({DIR, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/stim.txt", NAME, DIR);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    while (!done) begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "FAIL %s: stimulus ends without E", NAME);
      case (kind)
        "C": begin
          if ($fscanf(fd, "%h %h %h %h", a, b, c, d) != 4)
            $fatal(1, "FAIL %s: short %s line", NAME, kind);
          @(negedge clk);
          cfg.slot  = a[4:0];
          cfg.word  = b[3:0];
          cfg.data  = c[31:0];
          cfg.ext   = d[31:0];
          cfg.last  = 1'b0;
          cfg_valid = 1'b1;
          #1;
          while (!cfg_ready) begin
            @(negedge clk);
            #1;
          end
          @(posedge clk);
          cfg_valid <= 1'b0;
        end
        "N": begin
          logic [63:0] tau2;
          logic [63:0] group2;
          if ($fscanf(fd, "%h %h %h %h %h %h %h", e, a, b, tau2, c, d, group2) != 7)
            $fatal(1, "FAIL %s: short %s line", NAME, kind);
          notch_n <= e;
          notch.phase_delay0 <= a[31:0];
          notch.phase_delay1 <= b[31:0];
          notch.phase_delay2 <= tau2[31:0];
          notch.group_delay0 <= c[31:0];
          notch.group_delay1 <= d[31:0];
          notch.group_delay2 <= group2[31:0];
          repeat (300) @(posedge clk);
        end
        "M": begin
          bg_null_mat_t published;
          read_mat(fd, published);
          @(negedge clk);
          mat = published;
          mat_valid = 1'b1;
          @(negedge clk);
          mat_valid = 1'b0;
        end
        "P": begin
          // A publication while the next beat, a first window, waits for its weights
          bg_null_mat_t published;
          bg_corr_rsp_t beat;
          string item;
          if ($fscanf(fd, "%h", d) != 1) $fatal(1, "FAIL %s: short P line", NAME);
          read_mat(fd, published);
          if ($fscanf(fd, "%s", item) != 1 || item != "B")
            $fatal(1, "FAIL %s: P without a beat", NAME);
          read_beat(fd, beat);
          @(negedge clk);
          rsp = beat;
          rsp_valid = 1'b1;
          repeat (int'(d)) begin
            #1;
            if (rsp_ready) begin
              $display("FAIL %s: beat taken before the publication %0d cycles after it", NAME, d);
              errors++;
            end
            @(negedge clk);
          end
          mat = published;
          mat_valid = 1'b1;
          #1;
          if (!rsp_ready) begin
            @(negedge clk);
            mat_valid = 1'b0;
            #1;
            while (!rsp_ready) begin
              @(negedge clk);
              #1;
            end
          end
          @(posedge clk);
          rsp_valid <= 1'b0;
          mat_valid <= 1'b0;
        end
        "L": begin
          if ($fscanf(fd, "%h", a) != 1) $fatal(1, "FAIL %s: short %s line", NAME, kind);
          glb.null_cfg.den_e <= a[5:0];
          @(posedge clk);
        end
        "D": begin
          if ($fscanf(fd, "%h", a) != 1) $fatal(1, "FAIL %s: short %s line", NAME, kind);
          glb.dc_shift <= a[3:0];
          repeat (300) @(posedge clk);
        end
        "I": begin
          if ($fscanf(fd, "%h", a) != 1) $fatal(1, "FAIL %s: short %s line", NAME, kind);
          repeat (int'(a)) @(posedge clk);
        end
        "R": begin
          if ($fscanf(fd, "%h %h %h %h %h", a, b, c, e, d) != 5)
            $fatal(1, "FAIL %s: short %s line", NAME, kind);
          if (d[0]) begin
            // The last group's amplitude is out and half its beats: the rest is lost in reset
            while (n_grp < int'(a) - 8 || n_ppm < int'(b) || n_amp < int'(c) || n_nullu < int'(e))
            @(posedge clk);
          end else begin
            while (n_grp < int'(a) || n_ppm < int'(b) || n_amp < int'(c) || n_nullu < int'(e))
            @(posedge clk);
            // the weight beat follows the group's last beat
            repeat (2) @(posedge clk);
          end
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          n_grp = int'(a);
          // The next item drives its request in the first cycle after reset
          rst_n <= 1'b1;
        end
        "W": begin
          // Reset while the next beat waits at the input; the rest of its window is never sent
          bg_corr_rsp_t beat;
          string item;
          if ($fscanf(fd, "%h %h %h %h %h %h", a, b, c, e, d, f_skip) != 6)
            $fatal(1, "FAIL %s: short %s line", NAME, kind);
          while (n_grp < int'(a) || n_ppm < int'(b) || n_amp < int'(c) || n_nullu < int'(e))
          @(posedge clk);
          repeat (2) @(posedge clk);
          if ($fscanf(fd, "%s", item) != 1 || item != "B")
            $fatal(1, "FAIL %s: W without a beat", NAME);
          read_beat(fd, beat);
          @(negedge clk);
          rsp = beat;
          rsp_valid = 1'b1;
          repeat (int'(d)) begin
            #1;
            if (rsp_ready) begin
              $display("FAIL %s: beat taken %0d cycles before the reset it should wait for", NAME,
                       d);
              errors++;
            end
            @(negedge clk);
          end
          rsp_valid = 1'b0;
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          for (int i = 0; i < int'(f_skip); i++) begin
            if ($fscanf(fd, "%s", item) != 1 || item != "B") $fatal(1, "FAIL %s: short W", NAME);
            read_beat(fd, beat);
          end
        end
        "B": send_beat(fd);
        "E": done = 1'b1;
        default: $fatal(1, "FAIL %s: bad stimulus item %s", NAME, kind);
      endcase
    end
    while (n_grp < exp_grp.size() || n_ppm < exp_ppm.size() || n_amp < exp_amp.size() ||
           n_nullu < exp_nullu.size()) begin
      @(posedge clk);
    end
    repeat (3000) @(posedge clk);
    if (CHAIN_LIMIT != 0) begin
      $display("%s: last group beat %0d cycles after the last input beat", NAME,
               last_out - last_in);
      if (last_out - last_in > longint'(CHAIN_LIMIT)) begin
        $display("FAIL %s: group chain took %0d cycles, limit %0d", NAME, last_out - last_in,
                 CHAIN_LIMIT);
        errors++;
      end
    end
    if (WAIT_LIMIT != 0) begin
      $display("%s: longest wait of a window beat %0d cycles", NAME, wait_max);
      if (wait_max > longint'(WAIT_LIMIT)) begin
        $display("FAIL %s: a window beat waited %0d cycles, limit %0d", NAME, wait_max, WAIT_LIMIT);
        errors++;
      end
    end
    if (errors == 0 && n_grp == exp_grp.size() && n_ppm == exp_ppm.size() &&
        n_amp == exp_amp.size() && n_nullu == exp_nullu.size()) begin
      $display(
          "PASS %s (%0d group beats, %0d PPM beats, %0d amplitudes, %0d weight beats, %0d cycles)",
          NAME, n_grp, n_ppm, n_amp, n_nullu, cycle);
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule

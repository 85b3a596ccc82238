// Self-checking bench of bg_tbase against the cycle model in tbase_model.cpp
module tb_tbase_core #(
    parameter string       NAME     = "tbase",
    parameter int unsigned SCENARIO = 0,
    parameter int unsigned CYCLES   = 200000,
    parameter longint      SEED     = 64'h1234_5678_9abc_def1
);

  import bg_pkg::*;

  localparam int unsigned WatchdogCycles = CYCLES + 10000;
  localparam longint NsPerSec = 1000000000;

  // Scenarios
  localparam int unsigned ScRandom = 0;
  localparam int unsigned ScPps = 1;
  localparam int unsigned ScLatency = 2;
  localparam int unsigned ScFineInc = 3;
  localparam int unsigned ScSkip = 4;

  // Skip cases: each runs in its own window of SkipWindow cycles
  localparam int unsigned SkipWindow = 2000;
  localparam int unsigned SkipCases = 11;
  localparam int unsigned SkipCount = 40;
  localparam longint SkipOffset = 500000000;

  import "DPI-C" function void tbm_reset();
  import "DPI-C" function void tbm_out(
    output int adc_sample,
    output int sample_valid,
    output longint n,
    output int phase,
    output int a,
    output int b,
    output int inserted,
    output longint ts_sec,
    output int ts_ns,
    output int ts_frac,
    output longint stat_inc,
    output longint now_sec,
    output int now_ns,
    output int now_frac,
    output int slew_active,
    output int stepped,
    output int pps,
    output int fine,
    output int frame,
    output int skip
  );
  import "DPI-C" function void tbm_clock(
    input int adc_en,
    input int div,
    input int adc_lat,
    input int pps_en,
    input int off_ns,
    input int off_frac,
    input int width,
    input int load,
    input longint load_sec,
    input int load_ns,
    input int load_frac,
    input int step,
    input longint step_val,
    input int inc_set,
    input longint inc,
    input int slew,
    input longint slew_inc,
    input int slew_cycles,
    input int slew_stop,
    input int valid,
    input int a,
    input int b
  );

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  bg_tb_cmd_t cmd;
  logic adc_sample;
  logic adc_valid;
  logic [15:0] adc_a;
  logic [15:0] adc_b;
  // The E sample is driven as a fixed scramble of loop A's, so its expected value follows from the
  // model's A sample
  localparam logic [15:0] EScramble = 16'h5a5a;
  logic [15:0] adc_e;
  logic [15:0] exp_e;
  logic sample_valid;
  bg_sample_t sample;
  logic tick_valid;
  bg_tick_t tick;
  bg_tb_stat_t stat;
  logic pps;
  logic [4:0] pps_fine;
  bg_err_t err;

  always #5 clk = !clk;

  bg_tbase dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .glb_i         (glb),
      .cmd_i         (cmd),
      .adc_sample_o  (adc_sample),
      .adc_valid_i   (adc_valid),
      .adc_a_i       (adc_a),
      .adc_b_i       (adc_b),
      .adc_e_i       (adc_e),
      .sample_valid_o(sample_valid),
      .sample_ready_i(1'b1),
      .sample_o      (sample),
      .tick_valid_o  (tick_valid),
      .tick_ready_i  (1'b1),
      .tick_o        (tick),
      .stat_o        (stat),
      .pps_o         (pps),
      .pps_fine_o    (pps_fine),
      .err_o         (err)
  );

  // Random numbers, xorshift64 so both simulators see the same stream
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
  function automatic bit chance(int unsigned per_million);
    return urand(1000000) < per_million;
  endfunction

  // Checks
  int errors = 0;
  int pps_edges = 0;
  int samples_seen = 0;
  int inserted_seen = 0;
  int frames_seen = 0;
  int steps_seen = 0;
  int latency_checked = 0;
  int skips_jump = 0;
  int skips_drop = 0;
  longint cycle = 0;
  longint total = 0;
  int unsigned toggle_left = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %s: cycle %0d: %s", NAME, cycle, what);
  endtask

  task automatic compare();
    int m_adc, m_sv, m_phase, m_a, m_b, m_ins, m_tsns, m_tsfrac, m_nowns, m_nowfrac;
    int m_slew, m_stepped, m_pps, m_fine, m_frame, m_skip;
    longint m_n, m_tssec, m_inc, m_nowsec;
    tbm_out(m_adc, m_sv, m_n, m_phase, m_a, m_b, m_ins, m_tssec, m_tsns, m_tsfrac, m_inc, m_nowsec,
            m_nowns, m_nowfrac, m_slew, m_stepped, m_pps, m_fine, m_frame, m_skip);
    if (adc_sample !== 1'(m_adc)) fail($sformatf("adc_sample %b, model %0d", adc_sample, m_adc));
    if (sample_valid !== 1'(m_sv))
      fail($sformatf("sample_valid %b, model %0d", sample_valid, m_sv));
    if (tick_valid !== 1'(m_sv)) fail("tick_valid differs from the model");
    if (m_sv != 0 && sample_valid === 1'b1) begin
      samples_seen++;
      if (m_ins != 0) inserted_seen++;
      exp_e = (m_ins != 0) ? 16'h0 : 16'(m_a) ^ EScramble;
      if (sample.e !== exp_e)
        fail($sformatf("sample n %0d e %h, expected %h", m_n, sample.e, exp_e));
      if (sample.n !== 64'(m_n) || sample.phase !== 4'(m_phase) || sample.a !== 16'(m_a) ||
          sample.b !== 16'(m_b) || sample.inserted !== 1'(m_ins) ||
          sample.ts.sec !== 48'(m_tssec) || sample.ts.ns !== 32'(m_tsns) ||
          sample.ts.frac !== 16'(m_tsfrac))
        fail({
             $sformatf(
                 "sample n %0d ph %0d a %h b %h ins %b ts %0d.%09d.%h, ",
                 sample.n,
                 sample.phase,
                 sample.a,
                 sample.b,
                 sample.inserted,
                 sample.ts.sec,
                 sample.ts.ns,
                 sample.ts.frac
             ),
             $sformatf(
                 "model n %0d ph %0d a %h b %h ins %0d ts %0d.%09d.%h",
                 m_n,
                 m_phase,
                 16'(m_a),
                 16'(m_b),
                 m_ins,
                 m_tssec,
                 32'(m_tsns),
                 16'(m_tsfrac)
             )
             });
      if (tick.n !== sample.n || tick.ts !== sample.ts || tick.inc !== stat.inc)
        fail("tick differs from its sample or the status increment");
    end
    if (stat.now.sec !== 48'(m_nowsec) || stat.now.ns !== 32'(m_nowns) ||
        stat.now.frac !== 16'(m_nowfrac))
      fail($sformatf(
           "now %0d.%09d.%h, model %0d.%09d.%h",
           stat.now.sec,
           stat.now.ns,
           stat.now.frac,
           m_nowsec,
           32'(m_nowns),
           16'(m_nowfrac)
           ));
    if (stat.inc !== 48'(m_inc)) fail($sformatf("inc %h, model %h", stat.inc, 48'(m_inc)));
    if (stat.slew_active !== 1'(m_slew)) fail("slew_active differs");
    if (stat.stepped !== 1'(m_stepped)) fail("stepped differs");
    if (m_stepped != 0) steps_seen++;
    if (pps !== 1'(m_pps)) fail($sformatf("pps %b, model %0d", pps, m_pps));
    if (pps_fine !== 5'(m_fine)) fail($sformatf("pps_fine %0d, model %0d", pps_fine, m_fine));
    if (err.adc_frame !== 1'(m_frame))
      fail($sformatf("adc_frame %b, model %0d", err.adc_frame, m_frame));
    if (m_frame != 0) frames_seen++;
    if (err.pps_skip !== 1'(m_skip != 0))
      fail($sformatf("pps_skip %b, model %0d", err.pps_skip, m_skip));
    if (m_skip[0]) skips_jump++;
    if (m_skip[1]) skips_drop++;
    if (err.lost_window !== 1'b0 || err.late_update !== 1'b0 || err.queue_full !== 1'b0 ||
        err.slot !== '0)
      fail("unused error fields not zero");
  endtask

  // Independent PPS lead and hold checks
  a_tb_fine_lead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps
  ) |-> $past(
      pps_fine, 1
  ) == pps_fine && $past(
      pps_fine, 2
  ) == pps_fine)
  else $error("FAIL %s: fine code not stable %0d cycles before the edge", NAME, BG_PPS_FINE_LEAD);

  a_tb_fine_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pps
  ) |-> $stable(
      pps_fine
  ) [* BG_PPS_FINE_HOLD])
  else
    $error("FAIL %s: fine code changed within %0d cycles after the fall", NAME, BG_PPS_FINE_HOLD);

  a_tb_fine_high :
  assert property (@(posedge clk) disable iff (!rst_n) pps && $past(pps) |-> $stable(pps_fine))
  else $error("FAIL %s: fine code changed during the pulse", NAME);

  int fine_zero = 0;
  int fine_top = 0;
  always @(posedge clk) begin
    if (rst_n && $rose(pps)) begin
      pps_edges++;
      if (pps_fine == 5'd0) fine_zero++;
      if (pps_fine == 5'd31) fine_top++;
    end
  end

  // Stimulus state
  int unsigned div_sel;
  int unsigned lat_sel;
  int unsigned p_miss;
  int unsigned p_extra;
  int unsigned p_early;
  longint due[$];
  longint strobe_ts_sec[$];
  int strobe_ts_ns[$];
  int strobe_ts_frac[$];
  longint expect_out[$];
  bit clean_converter;

  task automatic clear_inputs();
    cmd = '0;
    adc_valid = 1'b0;
    adc_a = '0;
    adc_b = '0;
    adc_e = EScramble;
  endtask

  function automatic longint unsigned rand_inc();
    case (urand(
        6
    ))
      0: return 48'h0003_2000_0000;
      1: return 48'hFFFF_FFFF_FFFF;
      2: return 48'h0003_2000_0000 + longint'(urand(4096));
      3: return 48'h0003_2000_0000 - longint'(urand(4096));
      4: return {16'(urand(200) + 1), 32'(rand64())};
      default: return {16'(urand(65536)), 32'(rand64())};
    endcase
  endfunction

  // Commands: load near a second boundary, steps and slews of any size
  task automatic random_command(bit near_edges);
    longint unsigned r;
    int unsigned kind = urand(near_edges ? 6 : 8);
    case (kind)
      0: begin
        cmd.load = 1'b1;
        cmd.load_time.sec = 48'(rand64());
        if (near_edges && glb.pps_offset_ns < 32'(NsPerSec)) begin
          // land a few hundred cycles before the edge, sometimes exactly on the grid
          r = longint'(urand(400) + 20) * longint'(stat.inc[47:16]);
          cmd.load_time.ns = 32'((longint'(glb.pps_offset_ns) + NsPerSec - (r >> 16)) % NsPerSec);
          cmd.load_time.frac = chance(500000) ? glb.pps_offset_frac : 16'(rand64());
        end else begin
          cmd.load_time.ns   = 32'(rand64() % NsPerSec);
          cmd.load_time.frac = 16'(rand64());
        end
      end
      1: begin
        cmd.step = 1'b1;
        case (urand(
            4
        ))
          0: cmd.step_val = 48'(longint'(urand(2000000)) - 1000000);
          1:
          cmd.step_val = chance(500000) ? 48'(NsPerSec * 65536 - 1) : 48'(-(NsPerSec * 65536 - 1));
          2:
          cmd.step_val = 48'(longint'(rand64() % (2 * NsPerSec * 65536 - 1)) -
                             (NsPerSec * 65536 - 1));
          default: cmd.step_val = 48'(longint'(urand(200)) - 100);
        endcase
      end
      2: begin
        cmd.slew = 1'b1;
        cmd.slew_inc = rand_inc();
        cmd.slew_cycles = chance(100000) ? 32'd0 : 32'(urand(600) + 1);
      end
      3: cmd.slew_stop = 1'b1;
      4: begin
        cmd.inc_set = 1'b1;
        cmd.inc = rand_inc();
      end
      5: begin
        // several strobes in one cycle
        cmd.load = chance(500000);
        cmd.load_time = '{sec: 48'(rand64()), ns: 32'(rand64() % NsPerSec), frac: 16'(rand64())};
        cmd.step = 1'b1;
        cmd.step_val = 48'(longint'(urand(2000000)) - 1000000);
        cmd.slew = chance(500000);
        cmd.slew_inc = rand_inc();
        cmd.slew_cycles = 32'(urand(50));
        cmd.slew_stop = chance(300000);
        cmd.inc_set = chance(500000);
        cmd.inc = rand_inc();
      end
      default: begin
        cmd.inc_set = 1'b1;
        cmd.inc = 48'h0003_2000_0000;
      end
    endcase
  endtask

  task automatic pick_timing();
    int unsigned divs[4] = '{32, 32, 37, 64};
    int unsigned lats[8] = '{0, 1, 10, 31, 32, 70, 100, 300};
    glb.div = 10'(divs[urand(4)]);
    glb.adc_lat = 12'(lats[urand(8)]);
    if (chance(50000)) glb.adc_lat = 12'd4095;
  endtask

  // Drive one cycle of inputs, then clock the model with them
  task automatic drive_cycle();
    adc_valid = 1'b0;
    adc_a = '0;
    adc_b = '0;
    adc_e = EScramble;

    // converter answers
    if (adc_sample) begin
      if (!chance(p_miss)) begin
        if (chance(p_early) && glb.adc_lat > 0) due.push_back(cycle + longint'(urand(glb.adc_lat)));
        else due.push_back(cycle + longint'(glb.adc_lat));
      end
    end
    foreach (due[i]) begin
      if (due[i] == cycle) begin
        adc_valid = 1'b1;
      end
    end
    due = due.find(x) with (x > cycle);
    if (!adc_valid && chance(p_extra)) adc_valid = 1'b1;
    if (adc_valid) begin
      adc_a = 16'(rand64());
      adc_b = 16'(rand64());
      adc_e = adc_a ^ EScramble;
      if (clean_converter) expect_out.push_back(cycle + BG_TB_SAMPLE_LAT);
    end

    tbm_clock(int'(glb.adc_en), int'(glb.div), int'(glb.adc_lat), int'(glb.pps_en),
              int'(glb.pps_offset_ns), int'(glb.pps_offset_frac), int'(glb.pps_width),
              int'(cmd.load), longint'(cmd.load_time.sec), int'(cmd.load_time.ns),
              int'(cmd.load_time.frac), int'(cmd.step), longint'($signed(cmd.step_val)),
              int'(cmd.inc_set), longint'(cmd.inc), int'(cmd.slew), longint'(cmd.slew_inc),
              int'(cmd.slew_cycles), int'(cmd.slew_stop), int'(adc_valid), int'(adc_a),
              int'(adc_b));
  endtask

  // Latency check for a clean converter: each valid gives its sample two cycles later
  always @(negedge clk) begin
    if (rst_n && clean_converter) begin
      if (adc_sample) begin
        strobe_ts_sec.push_back(longint'(stat.now.sec));
        strobe_ts_ns.push_back(int'(stat.now.ns));
        strobe_ts_frac.push_back(int'(stat.now.frac));
      end
    end
  end

  // Strobe spacing, independent of the model: a strobe never follows the previous one by less
  // than the DIV in force the cycle before that one, however adc_en is cleared and set
  longint spacing_cycle = 0;
  longint last_strobe = 0;
  int unsigned strobe_period = 0;
  int unsigned div_before = 0;
  bit strobe_seen = 1'b0;
  bit en_cleared = 1'b0;
  int spacing_checked = 0;
  int strobes_held = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      spacing_cycle = 0;
      strobe_seen = 1'b0;
      en_cleared = 1'b0;
    end else begin
      if (adc_sample) begin
        if (strobe_seen) begin
          if (spacing_cycle - last_strobe < longint'(strobe_period))
            fail($sformatf(
                 "strobe %0d cycles after the previous one, DIV %0d",
                 spacing_cycle - last_strobe,
                 strobe_period
                 ));
          spacing_checked++;
          if (en_cleared && spacing_cycle - last_strobe == longint'(strobe_period)) strobes_held++;
        end
        last_strobe = spacing_cycle;
        strobe_period = div_before;
        strobe_seen = 1'b1;
        en_cleared = 1'b0;
      end
      if (!glb.adc_en) en_cleared = 1'b1;
      div_before = int'(glb.div);
      spacing_cycle++;
    end
  end

  task automatic check_latency();
    if (!clean_converter) return;
    if (expect_out.size() > 0 && expect_out[0] == cycle) begin
      void'(expect_out.pop_front());
      if (!sample_valid) fail($sformatf("no sample %0d cycles after its valid", BG_TB_SAMPLE_LAT));
      else if (strobe_ts_sec.size() == 0) fail("sample without a recorded strobe");
      else begin
        if (sample.ts.sec !== 48'(strobe_ts_sec[0]) || sample.ts.ns !== 32'(strobe_ts_ns[0]) ||
            sample.ts.frac !== 16'(strobe_ts_frac[0]))
          fail("sample timestamp is not the time of day of its strobe");
        void'(strobe_ts_sec.pop_front());
        void'(strobe_ts_ns.pop_front());
        void'(strobe_ts_frac.pop_front());
        latency_checked++;
      end
    end else if (sample_valid) begin
      fail("sample without a valid two cycles earlier");
    end
  endtask

  // Called at a negedge; returns at the negedge that starts cycle 0
  task automatic do_reset(int unsigned length);
    rst_n = 1'b0;
    tbm_reset();
    due.delete();
    strobe_ts_sec.delete();
    strobe_ts_ns.delete();
    strobe_ts_frac.delete();
    expect_out.delete();
    repeat (length) @(negedge clk);
    cycle = 0;
    rst_n = 1'b1;
  endtask

  // Directed skip cases. The time is loaded so that the edge at SkipOffset lies L cycles ahead,
  // then one action moves the time or the offset; the window expects a number of rises and of
  // skip pulses worked out by hand from the time-base section.
  int   win_rises = 0;
  int   win_skips = 0;
  int   windows_checked = 0;
  logic win_pps_prev = 1'b0;

  function automatic longint ns_units(longint ns);
    return ns <<< 16;
  endfunction

  task automatic skip_window_drive();
    int unsigned rel = int'(cycle % SkipWindow);
    int unsigned kind = int'((cycle / SkipWindow) % SkipCases);
    longint sec = 1000 + cycle / SkipWindow;
    bit short_lead = kind inside {1, 2, 4};
    longint base = kind == 9 ? 0 : (kind == 10 ? NsPerSec - 1000 : SkipOffset);
    if (rel == 0) begin
      glb.pps_offset_ns = 32'(base);
      glb.pps_offset_frac = '0;
      glb.pps_width = kind == 1 ? 24'd1000 : 24'd3;
      glb.pps_en = kind != 5;
    end
    if (rel == 10) begin
      cmd.load = 1'b1;
      cmd.load_time.sec = 48'(sec);
      cmd.load_time.ns = 32'((base + NsPerSec - (short_lead ? 500 : 1250)) % NsPerSec);
      cmd.load_time.frac = '0;
    end
    case (kind)
      // forward step across the edge
      0, 5: begin
        if (rel == 100) begin
          cmd.step = 1'b1;
          cmd.step_val = 48'(ns_units(5000));
        end
      end
      // step back across the fired edge, with the pulse still high or already low
      1, 2: begin
        if (rel == 300) begin
          cmd.step = 1'b1;
          cmd.step_val = 48'(-ns_units(1000));
        end
      end
      // offset moved behind the time, or ahead of it after the edge fired
      3: if (rel == 100) glb.pps_offset_ns = 32'(SkipOffset - 5000);
      4: if (rel == 300) glb.pps_offset_ns = 32'(SkipOffset + 1000);
      // load five seconds ahead, the edge still 320 cycles away
      6: begin
        if (rel == 100) begin
          cmd.load = 1'b1;
          cmd.load_time.sec = 48'(sec + 5);
          cmd.load_time.ns = 32'(SkipOffset - 1000);
          cmd.load_time.frac = '0;
        end
      end
      // offset moved 5 us back across the end of the second, and 1.2 us ahead across it
      9: if (rel == 100) glb.pps_offset_ns = 32'(NsPerSec - 5000);
      10: if (rel == 100) glb.pps_offset_ns = 32'd200;
      // steps inside the lead: the edge stays ahead, or is passed
      7, 8: begin
        if (rel == 405) begin
          cmd.step = 1'b1;
          cmd.step_val = 48'(ns_units(kind == 7 ? 10 : 50));
        end
      end
      default: ;
    endcase
  endtask

  task automatic skip_window_check();
    int unsigned rel = int'(cycle % SkipWindow);
    int unsigned kind = int'((cycle / SkipWindow) % SkipCases);
    int exp_rises[SkipCases] = '{0, 1, 2, 0, 2, 0, 1, 1, 0, 0, 1};
    int exp_skips[SkipCases] = '{1, 1, 0, 1, 0, 0, 1, 0, 1, 1, 0};
    if (rel >= SkipCount) begin
      if (pps && !win_pps_prev) win_rises++;
      if (err.pps_skip) win_skips++;
    end
    win_pps_prev = pps;
    if (rel == SkipWindow - 1) begin
      if (win_rises != exp_rises[kind] || win_skips != exp_skips[kind])
        fail($sformatf(
             "skip case %0d: %0d rises and %0d skips, expected %0d and %0d",
             kind,
             win_rises,
             win_skips,
             exp_rises[kind],
             exp_skips[kind]
             ));
      windows_checked++;
      win_rises = 0;
      win_skips = 0;
    end
  endtask

  // Closed-form time for the fine-increment run: loaded at zero, constant increment
  longint unsigned fine_start;
  longint unsigned fine_inc;

  task automatic check_closed_form();
    longint unsigned elapsed;
    logic [127:0] total;
    logic [127:0] whole_ns;
    longint unsigned exp_sec;
    longint unsigned exp_ns;
    longint unsigned exp_frac;
    elapsed = longint'(cycle) - fine_start;
    total = 128'(elapsed) * 128'(fine_inc);
    whole_ns = total >> 32;
    exp_sec = 64'(whole_ns / 128'(NsPerSec));
    exp_ns = 64'(whole_ns % 128'(NsPerSec));
    exp_frac = 64'(total[31:16]);
    if (stat.now.sec !== 48'(exp_sec) || stat.now.ns !== 32'(exp_ns) ||
        stat.now.frac !== 16'(exp_frac))
      fail($sformatf(
           "closed form %0d.%09d.%h, time of day %0d.%09d.%h",
           exp_sec,
           exp_ns,
           exp_frac,
           stat.now.sec,
           stat.now.ns,
           stat.now.frac
           ));
  endtask

  initial begin
    glb = '0;
    glb.div = 10'd320;
    glb.dc_shift = 4'd10;
    glb.pps_width = 24'd3;
    clear_inputs();
    p_miss = 0;
    p_extra = 0;
    p_early = 0;
    clean_converter = 1'b0;
    #1 rst_n = 1'b0;
    @(negedge clk);
    do_reset(3);

    case (SCENARIO)
      ScRandom: begin
        p_miss = 20000;
        p_extra = 1000;
        p_early = 30000;
        glb.adc_en = 1'b1;
        glb.pps_en = 1'b1;
        glb.pps_width = 24'd5;
      end
      ScPps: begin
        glb.adc_en = 1'b1;
        glb.div = 10'd32;
        glb.adc_lat = 12'd3;
        glb.pps_en = 1'b1;
      end
      ScLatency: begin
        glb.adc_en = 1'b1;
        glb.div = 10'd32;
        glb.adc_lat = 12'd0;
        clean_converter = 1'b1;
      end
      default: begin
        glb.adc_en = 1'b1;
        glb.div = 10'd32;
        glb.adc_lat = 12'd40;
        glb.pps_en = 1'b1;
        glb.pps_width = 24'd2;
        glb.pps_offset_ns = 32'd700000;
        glb.pps_offset_frac = 16'h1234;
      end
    endcase

    while (total < longint'(CYCLES)) begin
      compare();
      check_latency();
      if (SCENARIO == ScSkip) skip_window_check();
      if (SCENARIO == ScFineInc && cycle >= 40 && fine_start != 0) check_closed_form();

      clear_inputs();
      case (SCENARIO)
        ScRandom: begin
          if (chance(500)) begin
            random_command(1'b0);
          end
          if (glb.adc_en ? chance(30) : chance(3000)) begin
            glb.adc_en = !glb.adc_en;
            if (!glb.adc_en) pick_timing();
          end
          // adc_en cleared for a few cycles only, and DIV written while the divider runs
          if (toggle_left > 0) begin
            toggle_left--;
            if (toggle_left == 0) glb.adc_en = 1'b1;
          end else if (glb.adc_en && chance(3000)) begin
            glb.adc_en  = 1'b0;
            toggle_left = urand(12) + 1;
          end
          if (glb.adc_en && chance(100)) glb.div = 10'(chance(500000) ? 32 : urand(40) + 32);
          // a forward step of almost a second right after a wrap, with the largest increment,
          // which moves the time by more than two seconds' worth of nanoseconds in one update
          if (cycle % 100000 == 5000) begin
            cmd.inc_set = 1'b1;
            cmd.inc = 48'hFFFF_FFFF_FFFF;
          end
          if (cycle % 100000 == 5001) begin
            cmd.load = 1'b1;
            cmd.load_time = '{sec: 48'(rand64()), ns: 32'd999_900_000, frac: 16'(rand64())};
          end
          if (cycle % 100000 == 5003) begin
            cmd.step = 1'b1;
            cmd.step_val = 48'(NsPerSec * 65536 - 1);
          end
          if (cycle % 100000 == 5010) begin
            cmd.inc_set = 1'b1;
            cmd.inc = rand_inc();
          end
          if (chance(40)) glb.pps_en = !glb.pps_en;
          if (chance(100)) glb.pps_width = 24'(urand(12));
          if (chance(100)) begin
            glb.pps_offset_ns   = chance(900000) ? 32'(rand64() % NsPerSec) : 32'd0;
            glb.pps_offset_frac = 16'(rand64());
          end
        end
        ScPps: begin
          // load just before the edge, then poke the time around it
          if (cycle % 700 == 50) begin
            cmd.load = 1'b1;
            cmd.load_time.sec = 48'(rand64());
            begin
              longint unsigned lead_units;
              longint unsigned inc_now;
              longint unsigned edge_units;
              longint unsigned start_units;
              inc_now = longint'(stat.inc);
              lead_units = longint'(urand(200) + 30) * inc_now;
              edge_units = (longint'(glb.pps_offset_ns) << 32) |
                  (longint'(glb.pps_offset_frac) << 16);
              // place the start so the edge falls exactly on a cycle, or one LSB either side
              start_units = edge_units + (longint'(NsPerSec) << 32) - lead_units;
              case (urand(
                  3
              ))
                0: start_units = start_units;
                1: start_units = start_units + 65536;
                default: start_units = start_units - 65536;
              endcase
              cmd.load_time.ns   = 32'((start_units >> 32) % NsPerSec);
              cmd.load_time.frac = 16'(start_units >> 16);
            end
          end else if (cycle % 700 > 60 && chance(8000)) begin
            random_command(1'b1);
            cmd.load = 1'b0;
          end
          if (cycle % 700 == 0) begin
            glb.pps_offset_ns = chance(300000) ? 32'd0 : 32'(rand64() % NsPerSec);
            glb.pps_offset_frac = chance(300000) ? 16'd0 : 16'(rand64());
            glb.pps_width = 24'(urand(60));
          end
          if (cycle % 700 == 10 && chance(500000)) begin
            cmd = '0;
            cmd.inc_set = 1'b1;
            cmd.inc = chance(300000) ? 48'hFFFF_FFFF_FFFF : rand_inc();
          end
          if (chance(2000)) glb.pps_en = !glb.pps_en;
          if (!glb.pps_en && chance(20000)) glb.pps_en = 1'b1;
        end
        ScLatency: begin
          // converter latencies of zero, under one period and over two periods,
          // clean and with missing, extra and early valids
          if (cycle % 20000 == 10000) begin
            glb.adc_en = 1'b0;
          end
          if (cycle % 20000 == 15000) begin
            automatic int unsigned lats[6] = '{0, 10, 31, 70, 100, 4095};
            glb.adc_lat = 12'(lats[urand(6)]);
            glb.div = chance(700000) ? 10'd32 : 10'(urand(100) + 32);
            clean_converter = chance(500000);
            p_miss = clean_converter ? 0 : 30000;
            p_extra = clean_converter ? 0 : 2000;
            p_early = clean_converter ? 0 : 50000;
            strobe_ts_sec.delete();
            strobe_ts_ns.delete();
            strobe_ts_frac.delete();
            expect_out.delete();
          end
          if (cycle % 20000 == 15200) begin
            glb.adc_en = 1'b1;
          end
          if (chance(300)) begin
            cmd.step = 1'b1;
            cmd.step_val = 48'(longint'(urand(2000000)) - 1000000);
          end
        end
        ScSkip: skip_window_drive();
        default: begin
          if (cycle == 20) begin
            cmd.inc_set = 1'b1;
            cmd.inc = 48'h0003_2000_0000 + 48'h0000_0000_0007;
            fine_inc = 64'h0003_2000_0007;
          end
          if (cycle == 21) begin
            cmd.load = 1'b1;
            cmd.load_time = '0;
          end
          // loaded time shows at cycle 21 + 10 with the new increment running
          if (cycle == 30) fine_start = 64'(31);
        end
      endcase

      // reset in mid-traffic
      if (SCENARIO != ScFineInc && SCENARIO != ScSkip && chance(15) && cycle > 1000) begin
        do_reset(urand(4) + 1);
        continue;
      end

      drive_cycle();
      cycle++;
      total++;
      @(negedge clk);
    end

    // make sure the scenario did what it is for
    case (SCENARIO)
      ScRandom: begin
        if (samples_seen < 1000 || inserted_seen < 10 || frames_seen < 20 || steps_seen < 10 ||
            pps_edges < 3 || strobes_held < 100)
          fail($sformatf(
               {
                 "too little activity: %0d samples, %0d inserted, %0d frames, %0d steps, ",
                 "%0d edges, %0d strobes held back after adc_en was set"
               },
               samples_seen,
               inserted_seen,
               frames_seen,
               steps_seen,
               pps_edges,
               strobes_held
               ));
      end
      ScPps: begin
        if (pps_edges < 1000 || fine_zero < 50 || fine_top < 50)
          fail($sformatf(
               "only %0d PPS edges, %0d with code 0, %0d with code 31",
               pps_edges,
               fine_zero,
               fine_top
               ));
      end
      ScLatency: begin
        if (latency_checked < 1000 || inserted_seen < 10)
          fail($sformatf(
               "only %0d latencies checked, %0d zero fills", latency_checked, inserted_seen));
      end
      ScSkip: begin
        if (windows_checked < 2 * SkipCases)
          fail($sformatf("only %0d skip windows checked", windows_checked));
      end
      default: begin
        if (pps_edges < 1) fail("no PPS edge in the long run");
      end
    endcase
    $display("%s: %0d cycles, %0d samples (%0d inserted), %0d frame errors, %0d steps", NAME,
             total, samples_seen, inserted_seen, frames_seen, steps_seen);
    $display("%s: %0d PPS edges (%0d with code 0, %0d with code 31), %0d latencies checked", NAME,
             pps_edges, fine_zero, fine_top, latency_checked);
    $display("%s: %0d PPS skips by a jump, %0d by a dropped candidate", NAME, skips_jump,
             skips_drop);
    $display("%s: %0d strobe gaps checked, %0d held back to DIV after adc_en was set", NAME,
             spacing_checked, strobes_held);
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", NAME, errors);
      $fatal(1);
    end
  end

  // Watchdog
  longint wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > longint'(WatchdogCycles) * 4) begin
      $display("FAIL %s: watchdog", NAME);
      $fatal(1);
    end
  end

endmodule

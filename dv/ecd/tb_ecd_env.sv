// Testbench environment of bg_ecd: drivers, the model check of every record and update, the
// time-step bits and a cycle watchdog. Each test is a top module that drives this environment.
module tb_ecd_env #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_BUILD,
    parameter int unsigned WATCHDOG = 400000
);

  import bg_pkg::*;

  import tb_ecd_pkg::*;

  logic                 clk;
  logic                 rst_n;
  bg_grp_t              grp;
  logic                 grp_valid;
  logic                 grp_ready;
  bg_cfgbc_t            cfg;
  logic                 cfg_valid;
  logic                 cfg_ready;
  bg_glb_t              glb;
  bg_notch_dly_t        notch;
  logic          [47:0] inc;
  logic                 tb_event;
  bg_upd_t              upd;
  logic                 upd_valid;
  logic                 upd_ready;
  bg_rec_t              rec;
  logic                 rec_valid;

  bg_ecd #(
      .CFG(CFG)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .grp_i      (grp),
      .grp_valid_i(grp_valid),
      .grp_ready_o(grp_ready),
      .cfg_i      (cfg),
      .cfg_valid_i(cfg_valid),
      .cfg_ready_o(cfg_ready),
      .glb_i      (glb),
      .inc_i      (inc),
      .tb_event_i (tb_event),
      .upd_o      (upd),
      .upd_valid_o(upd_valid),
      .upd_ready_i(upd_ready),
      .rec_o      (rec),
      .rec_valid_o(rec_valid)
  );

  // Clock and watchdog
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  string test_name = "ecd";

  // Weights and levels as driven
  int w0_now[16];
  int w1_now[16];
  int upd_ready_pct = 100;
  int event_pct = 0;

  bg_glb_t glb_set;

  always_comb begin
    glb = glb_set;
    for (int j = 0; j < 16; j++) begin
      glb.ecd_w[0][j] = w0_now[j][15:0];
      glb.ecd_w[1][j] = w1_now[j][15:0];
    end
  end

  // Expected results
  item_t          pending          [ $];
  bg_upd_t        upd_expect       [ $];
  logic    [31:0] step_bits;
  int             records;
  int             updates;
  int             measured_records;
  int             slips;
  int             step_flags;
  int             notch_flags;
  int             ecd_clamped;
  int             toa_extreme;
  int             shift_seen       [ 7];
  bg_rec_t        last_rec         [32];
  longint         rec_cycle        [ $];
  longint         upd_cycle        [ $];
  longint         last_beat_cycle;
  longint         first_beat_cycle;

  function automatic void check_record();
    item_t           it;
    bit      [255:0] expect_rec;
    int              shift;
    bg_upd_t         expect_upd;
    if (pending.size() == 0) begin
      $display("ERROR %0d: record with no group pending", cycle);
      errors++;
      return;
    end
    it = pending.pop_front();
    shift = ecd_m_group(
        it.hdr.slot,
        it.hdr.seq,
        it.hdr.parity,
        it.hdr.start,
        it.hdr.coast,
        it.hdr.measured,
        it.hdr.blanked,
        it.hdr.lost,
        it.hdr.cancelled,
        it.hdr.late,
        it.hdr.lock,
        it.hdr.snr,
        longint'(it.hdr.g.n),
        it.hdr.g.frac,
        it.hdr.ts.sec[31:0],
        it.hdr.ts.ns,
        it.hdr.phase_err,
        longint'(it.hdr.phase_step),
        it.hdr.carrier_phase,
        it.hdr.sub,
        it.re,
        it.im,
        it.w0,
        it.w1,
        it.notch.phase_delay0,
        it.notch.phase_delay1,
        it.notch.group_delay0,
        it.notch.group_delay1,
        int'(CFG.notch_en),
        int'(it.hdr.adaptive),
        int'(it.hdr.fallback),
        int'(it.hdr.sig_switch),
        int'(it.hdr.switch_phase),
        int'(CFG.e_en),
        it.div,
        it.inc,
        expect_rec
    );
    shift_seen[ecd_m_last_shift()+3]++;
    expect_rec[34] = step_bits[it.hdr.slot];
    if (rec !== expect_rec) begin
      $display("ERROR %0d: record slot %0d seq %0d\n  got    %h\n  expect %h", cycle, it.hdr.slot,
               it.hdr.seq, rec, expect_rec);
      errors++;
    end
    records++;
    rec_cycle.push_back(cycle);
    if (!expect_rec[39]) measured_records++;
    if (shift != 0) slips++;
    if (expect_rec[34]) step_flags++;
    if (expect_rec[36]) notch_flags++;
    if (expect_rec[207:192] == 16'h7FFF || expect_rec[207:192] == 16'h8000) ecd_clamped++;
    if ($signed(
            expect_rec[191:160]
        ) > 32'sh4000_0000 || $signed(
            expect_rec[191:160]
        ) < -32'sh4000_0000) begin
      toa_extreme++;
    end
    last_rec[it.hdr.slot] = rec;
    expect_upd = '0;
    expect_upd.slot = it.hdr.slot;
    expect_upd.seq = it.hdr.seq;
    expect_upd.phase_step = it.hdr.phase_step;
    expect_upd.rate = it.hdr.rate;
    expect_upd.cycle_shift = 8'(shift);
    upd_expect.push_back(expect_upd);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_valid) begin
        check_record();
        step_bits[rec[12:8]] = 1'b0;
      end
      if (tb_event) step_bits = '1;
      if (upd_valid && upd_ready) begin
        if (upd_expect.size() == 0) begin
          $display("ERROR %0d: update with no record before it", cycle);
          errors++;
        end else begin
          bg_upd_t e;
          e = upd_expect.pop_front();
          if (upd !== e) begin
            $display("ERROR %0d: update got %h expect %h", cycle, upd, e);
            errors++;
          end
          updates++;
          upd_cycle.push_back(cycle);
        end
      end
    end
  end

  // Ready and event stimulus, changed at the falling edge
  always @(negedge clk) begin
    upd_ready <= ($urandom_range(99) < upd_ready_pct);
    tb_event  <= rst_n && ($urandom_range(999) < event_pct);
  end

  // Reset, mid-operation allowed: everything in flight is dropped by the unit and the model
  task automatic apply_reset(int cycles);
    #2;
    rst_n = 1'b0;
    grp_valid = 1'b0;
    cfg_valid = 1'b0;
    pending.delete();
    upd_expect.delete();
    step_bits = '0;
    ecd_m_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start(int seed);
    ecd_g_seed(seed);
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b1;
    #1;
    rst_n = 1'b0;
    grp = '0;
    grp_valid = 1'b0;
    cfg = '0;
    cfg_valid = 1'b0;
    glb_set = '0;
    glb_set.div = 10'd32;
    notch = '0;
    inc = BG_INC_RESET;
    step_bits = '0;
    for (int j = 0; j < 16; j++) begin
      w0_now[j] = 0;
      w1_now[j] = 0;
    end
    ecd_m_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic set_weights(int first, int last);
    ecd_g_weights(first, last, w0_now, w1_now);
  endtask

  task automatic write_cfg(int slot, int word, int data);
    @(negedge clk);
    cfg.slot  = 5'(slot);
    cfg.word  = 4'(word);
    cfg.data  = data;
    cfg.last  = (word == 15);
    cfg_valid = 1'b1;
    #1;
    while (!cfg_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    ecd_m_cfg(slot, word, data);
    @(negedge clk);
    cfg_valid = 1'b0;
  endtask

  // ECD_EXP with the SNR gate: expected ECD, threshold in 0.5 dB and gate bit
  task automatic set_gate(int slot, int expect_ecd, int smin, bit gate);
    write_cfg(slot, 14, (expect_ecd & 32'hFFFF) | ((smin & 32'hFF) << 16) | (int'(gate) << 24));
  endtask

  task automatic set_slot(int slot, int k, int en, int nw, int amin, int hyst, int expect_ecd);
    write_cfg(slot, 13, (hyst << 16) | (amin << 10) | (nw << 5) | (en << 4) | k);
    write_cfg(slot, 14, expect_ecd & 32'hFFFF);
    write_cfg(slot, 8, $urandom());
  endtask

  // One group: 16 beats with random gaps when gap_pct is non-zero
  task automatic send_group(item_t it, int gap_pct);
    bg_grp_t beat;
    it.w0 = w0_now;
    it.w1 = w1_now;
    it.notch = notch;
    it.hdr.notch = notch;
    it.div = int'(glb_set.div);
    it.inc = longint'(inc);
    pending.push_back(it);
    for (int p = 0; p < 16; p++) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < gap_pct) begin
        grp_valid = 1'b0;
        @(negedge clk);
      end
      beat = '0;
      beat.hdr = it.hdr;
      beat.point = 4'(p);
      beat.last = (p == 15);
      beat.c.re = it.re[p];
      beat.c.im = it.im[p];
      grp = beat;
      grp_valid = 1'b1;
      #1;
      while (!grp_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      if (p == 0) first_beat_cycle = cycle;
    end
    last_beat_cycle = cycle;
    @(negedge clk);
    grp_valid = 1'b0;
  endtask

  // Record fields
  function automatic int rec_ecd(int slot);
    return int'($signed(last_rec[slot][207:192]));
  endfunction

  function automatic int rec_cycle_field(int slot);
    return int'($signed(last_rec[slot][215:208]));
  endfunction

  function automatic bit rec_flag(int slot, int bit_index);
    return last_rec[slot][32+bit_index];
  endfunction

  // Part of a group, cut short (used across a reset)
  task automatic send_beats(item_t it, int first, int count);
    bg_grp_t beat;
    it.hdr.notch = notch;
    for (int p = first; p < first + count && p < 16; p++) begin
      @(negedge clk);
      beat = '0;
      beat.hdr = it.hdr;
      beat.point = 4'(p);
      beat.last = (p == 15);
      beat.c.re = it.re[p];
      beat.c.im = it.im[p];
      grp = beat;
      grp_valid = 1'b1;
      #1;
      while (!grp_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    grp_valid = 1'b0;
  endtask

  // A group item with random header and a measured pulse (or noise or coast)
  function automatic item_t make_item(int slot, int seq, bit start, bit coast, real amp, real tau,
                                      real noise);
    item_t it;
    real   theta;
    real   sub;
    it.hdr = '0;
    it.hdr.slot = 5'(slot);
    it.hdr.seq = 16'(seq);
    it.hdr.parity = seq[0];
    it.hdr.start = start;
    it.hdr.coast = coast;
    it.hdr.measured = coast ? 5'd0 : 5'($urandom_range(16, 1));
    it.hdr.blanked = 5'($urandom_range(3));
    it.hdr.lost = ($urandom_range(3) == 0) ? 5'($urandom_range(2, 1)) : 5'd0;
    it.hdr.cancelled = $urandom_range(1);
    it.hdr.late = ($urandom_range(7) == 0);
    it.hdr.g.n = {$urandom(), $urandom()};
    it.hdr.g.frac = $urandom();
    it.hdr.ts.sec = {16'($urandom()), $urandom()};
    it.hdr.ts.ns = $urandom_range(999_999_999);
    it.hdr.ts.frac = 16'($urandom());
    it.hdr.phase_err = coast ? 32'sd0 : $signed($urandom_range(32'h1000_0000)) - 32'sh0800_0000;
    it.hdr.phase_step = coast ? '0 : {{16{1'b0}}, $urandom()} - 48'h0000_8000_0000;
    it.hdr.rate = {16'($urandom()), $urandom()};
    it.hdr.env_err = $urandom();
    it.hdr.snr = 16'($urandom());
    it.hdr.lock = $urandom_range(1);
    it.hdr.lock_chg = $urandom_range(1);
    it.hdr.adaptive = $urandom_range(1);
    it.hdr.fallback = !it.hdr.adaptive && $urandom_range(3) == 0;
    theta = ecd_g_uniform();
    sub = ecd_g_uniform();
    if (coast) begin
      it.hdr.carrier_phase = $urandom();
      for (int j = 0; j < 16; j++) begin
        it.re[j] = 0;
        it.im[j] = 0;
      end
    end else begin
      // Measured angle of the tracking point, within a small error of the pulse's phase
      it.hdr.carrier_phase = 32'(longint'(theta * 4294967296.0)) + $urandom_range(32'h0200_0000) -
          32'h0100_0000;
      ecd_g_points(amp, tau, theta, sub, noise, it.re, it.im);
    end
    it.hdr.sub = 32'(longint'(sub * 4294967296.0));
    return it;
  endfunction

  // Wait until every group sent has given its record and update
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((pending.size() != 0 || upd_expect.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (pending.size() != 0 || upd_expect.size() != 0) begin
      $display("ERROR: %0d records and %0d updates missing after %0d cycles", pending.size(),
               upd_expect.size(), limit);
      errors++;
    end
  endtask

  task automatic finish(int min_records);
    if (records < min_records) begin
      $display("ERROR: only %0d records checked, %0d needed", records, min_records);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS %s (%0d records, %0d updates, %0d measured, %0d slips, %0d time steps)",
               test_name, records, updates, measured_records, slips, step_flags);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  endtask

endmodule

// Unit testbench of bg_corr against the C++ model in corr_model.cpp
module tb_corr #(
    parameter string TEST = "window",
    parameter string NAME = {"corr_", TEST},
    parameter int unsigned CANCEL_LAT = 2
);
  import bg_pkg::*;

`ifdef BG_BUILD_REDUCED
  localparam bg_cfg_t CFG = BG_CFG_REDUCED;
`else
  localparam bg_cfg_t CFG = BG_CFG_DEFAULT;
`endif

  // Model
  import "DPI-C" function void cm_reset_all();
  import "DPI-C" function void cm_tpl_write(
    int slot,
    int tap,
    int data
  );
  import "DPI-C" function int cm_tpl_read(
    int slot,
    int tap
  );
  import "DPI-C" function void cm_bb(
    longint m,
    int word0,
    int word1,
    int word2
  );
  import "DPI-C" function int cm_window(
    int chans,
    int slot,
    int neg,
    int m0_low,
    int ntaps,
    int cancel,
    int cslot
  );
  import "DPI-C" function longint cm_win(
    int loop,
    int point,
    int part
  );
  import "DPI-C" function void cm_acq_begin(
    int mode,
    int nbeats
  );
  import "DPI-C" function void cm_acq_coef(
    int k,
    int word
  );
  import "DPI-C" function void cm_acq_smp(int word);
  import "DPI-C" function int cm_acq_finish();
  import "DPI-C" function int cm_acq_count(int beat);
  import "DPI-C" function int cm_acq_last(int beat);
  import "DPI-C" function longint cm_acq_sum(
    int beat,
    int q,
    int part
  );

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned WaitBound = 300;
  // Channels per window and the cycles one 64-tap window may take in the worst burst
  localparam int unsigned Chans = CFG.e_en ? BG_CHANS : BG_LOOPS;
  localparam int unsigned WindowBudget = CFG.e_en ? 240 : 160;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;

  // DUT ports
  bg_bb_t bb;
  logic bb_valid;
  logic bb_ready;
  bg_job_t job;
  logic job_valid;
  logic job_ready;
  bg_corr_rsp_t rsp;
  logic rsp_valid;
  logic rsp_ready;
  bg_tpl_req_t tpl_req;
  logic tpl_req_valid;
  logic tpl_req_ready;
  bg_tpl_rsp_t tpl_rsp;
  logic tpl_rsp_valid;
  bg_acq_req_t acq_req;
  logic acq_req_valid;
  logic acq_req_ready;
  bg_acq_smp_t acq_smp;
  logic acq_smp_valid;
  logic acq_smp_ready;
  bg_acq_rsp_t acq_rsp;
  logic acq_rsp_valid;
  logic acq_rsp_ready;
  bg_corr_feed_t feed_out;
  logic feed_out_valid;
  bg_corr_feed_t feed_back;
  logic feed_back_valid;
  logic ctap_bank;
  logic [BG_TAP_W-1:0] ctap_addr;
  bg_cplx16_t [1:0] ctap;
  bg_err_t err;

  bg_corr #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bb_i           (bb),
      .bb_valid_i     (bb_valid),
      .bb_ready_o     (bb_ready),
      .job_i          (job),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .rsp_o          (rsp),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .tpl_req_i      (tpl_req),
      .tpl_req_valid_i(tpl_req_valid),
      .tpl_req_ready_o(tpl_req_ready),
      .tpl_rsp_o      (tpl_rsp),
      .tpl_rsp_valid_o(tpl_rsp_valid),
      .acq_req_i      (acq_req),
      .acq_req_valid_i(acq_req_valid),
      .acq_req_ready_o(acq_req_ready),
      .acq_smp_i      (acq_smp),
      .acq_smp_valid_i(acq_smp_valid),
      .acq_smp_ready_o(acq_smp_ready),
      .acq_rsp_o      (acq_rsp),
      .acq_rsp_valid_o(acq_rsp_valid),
      .acq_rsp_ready_i(acq_rsp_ready),
      .feed_o         (feed_out),
      .feed_valid_o   (feed_out_valid),
      .feed_i         (feed_back),
      .feed_valid_i   (feed_back_valid),
      .ctap_bank_i    (ctap_bank),
      .ctap_addr_i    (ctap_addr),
      .ctap_o         (ctap),
      .err_o          (err)
  );

  // The testbench drives inputs and looks at outputs on the falling edge. Outputs then hold
  // the values that the next rising edge takes, so a handshake is seen before it happens.
  // Reset as the last rising edge saw it; rst_n only changes on falling edges
  bit reset_at_edge = 1'b1;
  always @(posedge clk) reset_at_edge = !rst_n;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $display("FAIL %s: too many errors", NAME);
      $fatal(1);
    end
  endtask

  // Stand-in canceller with CANCEL_LAT cycles of latency: it XORs each sample with the two taps
  // read through the tap port and with the beat's channel number. With no latency it is a plain
  // wire.
  localparam bit Cancelling = CFG.cancel_en && (CANCEL_LAT > 0);

  if (CANCEL_LAT == 0) begin : g_wire
    assign feed_back = feed_out;
    assign feed_back_valid = feed_out_valid;
    assign ctap_bank = 1'b0;
    assign ctap_addr = '0;
  end else begin : g_cancel
    bg_corr_feed_t delay_q[CANCEL_LAT+1];
    logic delay_valid_q[CANCEL_LAT+1];

    assign delay_q[0] = feed_out;
    assign delay_valid_q[0] = feed_out_valid;

    for (genvar k = 1; k <= CANCEL_LAT; k++) begin : g_stage
      always_ff @(posedge clk) begin
        delay_valid_q[k] <= delay_valid_q[k-1] && rst_n;
        delay_q[k] <= delay_q[k-1];
      end
    end

    assign ctap_bank = delay_q[CANCEL_LAT-1].bank;
    assign ctap_addr = delay_q[CANCEL_LAT-1].index[BG_TAP_W-1:0];

    always_comb begin
      feed_back = delay_q[CANCEL_LAT];
      if (delay_q[CANCEL_LAT].cancel.en) begin
        feed_back.s.re = delay_q[CANCEL_LAT].s.re ^ ctap[0].re ^ ctap[1].im
                         ^ 16'(delay_q[CANCEL_LAT].chan);
        feed_back.s.im = delay_q[CANCEL_LAT].s.im ^ ctap[0].im ^ ctap[1].re;
      end
      feed_back_valid = delay_valid_q[CANCEL_LAT];
    end
  end

  // Baseband source
  longint next_m = 64'h0000_0000_FFFF_F000;
  int signed ring_fill = 0;
  longint newest_m = 0;
  int unsigned bb_period = 128;
  int unsigned bb_count = 0;
  bit bb_on = 1'b0;

  function automatic logic signed [15:0] rand_sample();
    int unsigned pick = $urandom_range(0, 15);
    if (pick == 0) return -16'sd32768;
    if (pick == 1) return 16'sd32767;
    return 16'($urandom);
  endfunction

  bit bb_take = 1'b0;

  always @(negedge clk) begin
    if (bb_take && !reset_at_edge) begin
      cm_bb(bb.m, bb.loop0, bb.loop1, bb.loop2);
      newest_m = bb.m;
      if (ring_fill < 256) ring_fill++;
      next_m++;
    end
    bb_valid = 1'b0;
    if (bb_on && rst_n) begin
      bb_count++;
      if (bb_count >= bb_period) begin
        bb_count = 0;
        bb.m = next_m;
        bb.loop0.re = rand_sample();
        bb.loop0.im = rand_sample();
        bb.loop1.re = rand_sample();
        bb.loop1.im = rand_sample();
        bb.loop2.re = rand_sample();
        bb.loop2.im = rand_sample();
        bb_valid = 1'b1;
      end
    end
    bb_take = bb_valid && bb_ready && rst_n;
  end

  function automatic int signed distance(logic [31:0] m0);
    return int'(newest_m[31:0] - m0);
  endfunction

  // Template host port
  int unsigned host_reads = 0;
  int unsigned host_expect[$];

  always @(negedge clk) begin
    if (tpl_rsp_valid) begin
      if (host_expect.size() == 0) begin
        fail("template read response without a read");
      end else begin
        int unsigned want;
        want = host_expect.pop_front();
        if (tpl_rsp.data !== want) begin
          fail($sformatf(
               "template read %08x, expected %08x (slot %0d tap %0d)",
               tpl_rsp.data,
               want,
               dut.u_tpl.u_ram.addr_i >> 6,
               dut.u_tpl.u_ram.addr_i & 63
               ));
        end
        host_reads++;
      end
    end
  end

  // Called on a falling edge with valid up, returns on the falling edge after the handshake
  task automatic wait_handshake(ref logic ready);
    bit taken;
    do begin
      taken = ready && rst_n;
      @(negedge clk);
      if (reset_at_edge) taken = 1'b0;
    end while (!taken);
  endtask

  task automatic host_access(bit write, int slot, int tap, logic [31:0] data);
    @(negedge clk);
    tpl_req.write = write;
    tpl_req.slot  = 5'(slot);
    tpl_req.tap   = 6'(tap);
    tpl_req.data  = data;
    tpl_req_valid = 1'b1;
    wait_handshake(tpl_req_ready);
    tpl_req_valid = 1'b0;
    if (write) cm_tpl_write(slot, tap, data);
    else host_expect.push_back(cm_tpl_read(slot, tap));
  endtask

  function automatic logic [15:0] rand_tap();
    int unsigned pick = $urandom_range(0, 15);
    if (pick == 0) return 16'h8000;
    if (pick == 1) return 16'h7fff;
    if (pick == 2) return 16'h8001;
    return 16'($urandom);
  endfunction

  task automatic write_templates();
    for (int slot = 0; slot < 32; slot++) begin
      for (int tap = 0; tap < 64; tap++) host_access(1'b1, slot, tap, {rand_tap(), rand_tap()});
    end
  endtask

  // Tracking jobs
  typedef struct {
    bg_job_t job;
    int signed distance;
    int signed fill;
    int unsigned cycle;
  } sent_t;

  sent_t sent[$];
  bit job_on = 1'b0;
  int unsigned job_mix = 0;
  int unsigned jobs_sent = 0;
  int unsigned job_gap = 0;
  int job_budget = -1;
  int unsigned results_ok = 0;
  int unsigned results_lost_ring = 0;
  int unsigned results_one = 0;
  int unsigned cancels_checked = 0;
  int unsigned waits_seen = 0;
  int unsigned c2_checked = 0;
  bit latency_checked = 1'b0;
  // corr_lone: tap count and cancel request of the next window, and the windows measured
  logic [6:0] lone_taps = '0;
  bit lone_cancel = 1'b0;
  int unsigned lone_checked = 0;

  function automatic bg_job_t make_job();
    bg_job_t value;
    int unsigned pick = $urandom_range(0, 99);
    int unsigned back;
    value = '0;
    value.kind = BG_JOB_WINDOW;
    value.slot = 5'($urandom);
    value.seq = 16'($urandom);
    value.parity = 1'($urandom);
    value.pulse = 4'($urandom);
    value.code_neg = 1'($urandom);
    value.ntaps = 7'($urandom_range(0, 70));
    if ($urandom_range(0, 2) == 0) value.ntaps = 7'd64;
    value.sub = $urandom;
    value.cancel.en = 1'($urandom);
    value.cancel.slot = 5'($urandom);
    value.cancel.offset = 16'($urandom);
    value.ts = {$urandom, $urandom, $urandom};
    back = $urandom_range(80, 140);
    if (job_mix == 3) begin
      value.ntaps = lone_taps;
      value.cancel.en = lone_cancel;
      back = 200;
    end else if (job_mix == 1) begin
      value.ntaps = 7'd64;
      value.cancel.en = 1'b0;
      back = 200;
    end else if (job_mix == 2) begin
      value.ntaps = 7'd64;
      value.cancel.en = 1'b1;
      back = 200;
    end else if (pick < 8) begin
      value.kind = bg_job_kind_e'($urandom_range(1, 3));
      value.lost = 1'($urandom);
    end else if (pick < 12) begin
      value.blank = 1'b1;
    end else if (pick < 15) begin
      value.lost = 1'b1;
    end else if (pick < 20) begin
      back = $urandom_range(253, 400);
    end else if (pick < 23) begin
      back = $urandom_range(240, 256);
    end else if (pick < 26) begin
      back = $urandom_range(0, 90);
    end
    value.m0 = newest_m[31:0] - 32'(back);
    return value;
  endfunction

  bit job_take = 1'b0;

  always @(negedge clk) begin
    if (job_take && !reset_at_edge) begin
      sent.push_back('{job, distance(job.m0), ring_fill, cycle});
      jobs_sent++;
      job_valid = 1'b0;
      job_gap   = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
    end
    if (!rst_n) begin
      job_valid = 1'b0;
    end else if (job_gap != 0) begin
      job_gap--;
    end else if (job_on && !job_valid && (ring_fill > 0) && (job_budget != 0)) begin
      job = make_job();
      job_valid = 1'b1;
      if (job_budget > 0) job_budget--;
    end
    job_take = job_valid && job_ready && rst_n;
    if (!rst_n) job_take = 1'b0;
  end

  // Result checking
  bit rsp_random = 1'b0;
  int unsigned rsp_ready_pct = 100;
  int unsigned point = 0;
  sent_t current;
  bit in_window = 1'b0;
  int unsigned last_ok_cycle = 0;
  int unsigned last_ok_taps = 0;
  bit measure_rate = 1'b0;
  int unsigned rate_checked = 0;
  int unsigned last_progress = 0;
  int unsigned err_slots[$];


  always @(negedge clk) begin
    if (rst_n && err.lost_window) err_slots.push_back(err.slot);
    if (rst_n && (err.late_update || err.queue_full || err.adc_frame))
      fail("unexpected error flag");
    if (rst_n && !err.lost_window && (err.slot != 0)) fail("error slot without a pulse");
  end

  function automatic int nt_of(bg_job_t value);
    return (value.ntaps == 0 || value.ntaps > 64) ? 64 : int'(value.ntaps);
  endfunction

  task automatic check_first(input bg_corr_rsp_t beat);
    bg_job_t want;
    bit ring_lost_must;
    bit ok_must;
    int signed now;
    if (sent.size() == 0) begin
      fail("result without a job");
      return;
    end
    current = sent.pop_front();
    want = current.job;
    if (beat.job !== want) begin
      fail($sformatf(
           "result job m0 %h slot %0d, expected m0 %h slot %0d (accepted at %0d, %0d queued)",
           beat.job.m0,
           beat.job.slot,
           want.m0,
           want.slot,
           current.cycle,
           sent.size()
           ));
    end
    if (want.kind != BG_JOB_WINDOW) begin
      if (beat.res != BG_RES_TOKEN) fail($sformatf("token gave res %0d", beat.res));
      results_one++;
      return;
    end
    if (want.lost) begin
      if (beat.res != BG_RES_LOST) fail("lost window not LOST");
      results_one++;
      return;
    end
    if (want.blank) begin
      if (beat.res != BG_RES_BLANK) fail("blank window not BLANK");
      results_one++;
      return;
    end
    now = distance(want.m0);
    if (current.distance < 14 + nt_of(want)) waits_seen++;
    if ((now < 14 + nt_of(want)) && (beat.res inside {BG_RES_OK, BG_RES_LOST})) begin
      fail($sformatf("window answered before its samples were written (D %0d)", now));
    end
    ring_lost_must = (current.distance >= 252) || (current.distance >= current.fill);
    ok_must = (now < 252) && (now < ring_fill);
    if (ring_lost_must && (beat.res != BG_RES_LOST)) begin
      fail($sformatf("overwritten window (D %0d) not LOST", current.distance));
    end
    if (ok_must && (beat.res != BG_RES_OK)) begin
      fail($sformatf("window with D %0d gave res %0d", now, beat.res));
    end
    if (beat.res == BG_RES_LOST) begin
      results_lost_ring++;
      results_one++;
      if (err_slots.size() == 0) fail("ring-lost window without an error pulse");
      else if (err_slots.pop_front() != want.slot) fail("error pulse names the wrong slot");
      return;
    end
    if (beat.res != BG_RES_OK) begin
      fail($sformatf("window gave res %0d", beat.res));
      return;
    end
    if (cm_window(
            Chans,
            want.slot,
            want.code_neg,
            want.m0,
            want.ntaps,
            Cancelling && want.cancel.en,
            want.cancel.slot
        ) == 0) begin
      fail("model has no samples for an OK window");
    end
    if (Cancelling && want.cancel.en) cancels_checked++;
    if (measure_rate && (last_ok_cycle != 0)) begin
      if (cycle - last_ok_cycle != Chans * (15 + last_ok_taps)) begin
        fail($sformatf(
             "window spacing %0d cycles, expected %0d",
             cycle - last_ok_cycle,
             Chans * (15 + last_ok_taps)
             ));
      end
      rate_checked++;
    end
    if (results_ok == 0) begin
      $display("first window: %0d taps, cancel %0d, first beat %0d cycles after acceptance", nt_of(
               want), Cancelling && want.cancel.en, cycle - current.cycle);
    end
    // The first window of corr_arb meets an idle unit: its latency is the section's figure, plus
    // the cancel taps' load and the hook's latency
    if ((TEST == "arb") && (results_ok == 0)) begin
      int unsigned nt = nt_of(want);
      int unsigned lat = CFG.e_en ? 4 * nt + 56 : 3 * nt + 41;
      if (CFG.cancel_en && want.cancel.en) lat += 64;
      if (CFG.cancel_en) lat += CANCEL_LAT;
      if (cycle - current.cycle != lat) begin
        fail($sformatf("first window latency %0d cycles, expected %0d", cycle - current.cycle, lat
             ));
      end
      latency_checked = 1'b1;
    end
    // corr_lone sends every window alone on an idle unit
    if (TEST == "lone") begin
      int unsigned nt = nt_of(want);
      int unsigned lat = CFG.e_en ? 4 * nt + 56 : 3 * nt + 41;
      if (CFG.cancel_en && want.cancel.en) lat += 64;
      if (CFG.cancel_en) lat += CANCEL_LAT;
      $display("lone window: NTAPS %0d (%0d taps), cancel %0d, latency %0d cycles, expected %0d",
               want.ntaps, nt, want.cancel.en, cycle - current.cycle, lat);
      if (cycle - current.cycle != lat) begin
        fail($sformatf(
             "lone window of NTAPS %0d, cancel %0d: latency %0d cycles, expected %0d",
             want.ntaps,
             want.cancel.en,
             cycle - current.cycle,
             lat
             ));
      end
      lone_checked++;
    end
    last_ok_cycle = cycle;
    last_ok_taps  = nt_of(want);
    results_ok++;
    in_window = 1'b1;
  endtask

  task automatic check_point(input bg_corr_rsp_t beat);
    if (beat.job !== current.job) fail("job changed within a window");
    if (beat.res != BG_RES_OK) fail("res changed within a window");
    if (beat.point != 4'(point)) fail($sformatf("point %0d, expected %0d", beat.point, point));
    if (beat.last != (point == 15)) fail("last flag wrong");
    if (beat.c0.re != cm_win(
            0, point, 0
        ) || beat.c0.im != cm_win(
            0, point, 1
        ) || beat.c1.re != cm_win(
            1, point, 0
        ) || beat.c1.im != cm_win(
            1, point, 1
        )) begin
      fail($sformatf(
           "point %0d: c0 (%0d,%0d) c1 (%0d,%0d), expected c0 (%0d,%0d) c1 (%0d,%0d)",
           point,
           beat.c0.re,
           beat.c0.im,
           beat.c1.re,
           beat.c1.im,
           cm_win(
               0, point, 0
           ),
           cm_win(
               0, point, 1
           ),
           cm_win(
               1, point, 0
           ),
           cm_win(
               1, point, 1
           )
           ));
    end
    if (CFG.e_en) begin
      if (beat.c2.re != cm_win(2, point, 0) || beat.c2.im != cm_win(2, point, 1)) begin
        fail($sformatf(
             "point %0d: c2 (%0d,%0d), expected (%0d,%0d)",
             point,
             beat.c2.re,
             beat.c2.im,
             cm_win(
                 2, point, 0
             ),
             cm_win(
                 2, point, 1
             )
             ));
      end
      c2_checked++;
    end else if (beat.c2 != '0) begin
      fail("c2 not zero without the E channel");
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    rsp_ready = rsp_random ? ($urandom_range(1, 100) <= rsp_ready_pct) : 1'b1;
    if (rst_n && rsp_valid && rsp_ready) begin
      last_progress = cycle;
      if (!in_window) begin
        check_first(rsp);
        point = 0;
        if (in_window) begin
          check_point(rsp);
          point = 1;
        end else begin
          if (rsp.point != 0 || !rsp.last || rsp.c0 != '0 || rsp.c1 != '0 || rsp.c2 != '0) begin
            fail("one-beat result fields wrong");
          end
        end
      end else begin
        check_point(rsp);
        point++;
        if (point == 16) in_window = 1'b0;
      end
    end
  end

  // Acquisition source and checking
  bit acq_on = 1'b0;
  bit acq_gapless = 1'b0;
  bit acq_rsp_random = 1'b0;
  int unsigned acq_chunks = 0;
  int unsigned acq_beats_checked = 0;
  int unsigned acq_expect_beats[$];
  int unsigned acq_expect_base = 0;
  bg_acq_rsp_t acq_expect[$];

  function automatic logic [31:0] rand_word();
    return {rand_sample(), rand_sample()};
  endfunction

  task automatic acq_chunk(int fixed_beats = -1);
    bg_acq_req_t header;
    bg_cplx40_t [3:0] sums;
    int unsigned beats;
    int unsigned mode;
    int unsigned per_beat;
    int count;
    mode = $urandom_range(0, 3);
    per_beat = (mode == 0) ? 1 : (mode == 1) ? 2 : 4;
    case ($urandom_range(
        0, 5
    ))
      0: beats = $urandom_range(0, 17);
      1: beats = 256;
      default: beats = $urandom_range(18, 256);
    endcase
    if (fixed_beats >= 0) begin
      beats = fixed_beats;
      mode = 0;
      per_beat = 1;
    end
    header = '0;
    header.mode = bg_acq_mode_e'(mode);
    header.nbeats = 16'(beats);
    cm_acq_begin(mode == 3 ? 2 : mode, beats);
    for (int k = 0; k < 16; k++) begin
      header.coef[k] = rand_word();
      cm_acq_coef(k, header.coef[k]);
    end
    @(negedge clk);
    acq_req = header;
    acq_req_valid = 1'b1;
    wait_handshake(acq_req_ready);
    acq_req_valid = 1'b0;
    for (int b = 0; b < beats; b++) begin
      bg_acq_smp_t beat;
      beat = '0;
      for (int q = 0; q < 4; q++) beat.smp[q] = rand_word();
      for (int q = 0; q < per_beat; q++) cm_acq_smp(beat.smp[q]);
      beat.last = (b == beats - 1);
      if (!acq_gapless) begin
        acq_smp_valid = 1'b0;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      acq_smp = beat;
      acq_smp_valid = 1'b1;
      wait_handshake(acq_smp_ready);
    end
    acq_smp_valid = 1'b0;
    count = cm_acq_finish();
    for (int b = 0; b < count; b++) begin
      bg_acq_rsp_t want;
      want = '0;
      want.count = 3'(cm_acq_count(b));
      want.last = (cm_acq_last(b) != 0);
      for (int q = 0; q < 4; q++) begin
        sums[q] = {40'(cm_acq_sum(b, q, 0)), 40'(cm_acq_sum(b, q, 1))};
      end
      want.sum = sums;
      acq_expect.push_back(want);
    end
    acq_chunks++;
  endtask


  // Responses may arrive before the chunk's expected list is complete, so compare late
  bg_acq_rsp_t acq_seen[$];

  always @(negedge clk) begin
    acq_rsp_ready = acq_rsp_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    if (rst_n && acq_rsp_valid && acq_rsp_ready) begin
      acq_seen.push_back(acq_rsp);
      last_progress = cycle;
    end
    while (acq_seen.size() > 0 && acq_expect.size() > 0) begin
      bg_acq_rsp_t got;
      bg_acq_rsp_t want;
      got  = acq_seen.pop_front();
      want = acq_expect.pop_front();
      if (got !== want) begin
        fail($sformatf("acquisition beat %0d: got %h, expected %h", acq_beats_checked, got, want));
      end
      acq_beats_checked++;
    end
  end

  // Waiting bound of a ready tracking job behind acquisition
  bit check_wait = 1'b0;
  int unsigned wait_run = 0;
  int unsigned wait_max = 0;

  always @(negedge clk) begin
    if (rst_n && dut.track_ready && dut.acq_active) begin
      wait_run++;
      if (wait_run > wait_max) wait_max = wait_run;
      if (check_wait && wait_run >= WaitBound) fail("tracking job waited 300 cycles");
    end else begin
      wait_run = 0;
    end
  end

  // Hook must be silent without the canceller
  always @(negedge clk) begin
    if (!CFG.cancel_en && (feed_out_valid || ctap != '0)) fail("hook active in the reduced build");
  end

  // Watchdog
  always @(negedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog at cycle %0d", NAME, cycle);
      $fatal(1);
    end
    if (sent.size() == 0 && acq_expect.size() == 0 && !job_valid && !acq_req_valid
        && !acq_smp_valid && !tpl_req_valid) begin
      last_progress = cycle;
    end
    if (cycle - last_progress > StallLimit) begin
      $display("FAIL %s: no result for %0d cycles (%0d jobs outstanding)", NAME, StallLimit,
               sent.size());
      $fatal(1);
    end
  end

  task automatic drain();
    int unsigned start = cycle;
    while ((sent.size() != 0 || job_valid || in_window || acq_expect.size() != 0
            || acq_seen.size() != 0) && (cycle - start < 100_000)) begin
      @(negedge clk);
    end
    if (sent.size() != 0 || acq_expect.size() != 0) fail("results missing at drain");
  endtask

  task automatic apply_reset(int unsigned cycles);
    $display("reset at cycle %0d for %0d", cycle, cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    sent.delete();
    acq_expect.delete();
    acq_seen.delete();
    err_slots.delete();
    in_window = 1'b0;
    ring_fill = 0;
    last_ok_cycle = 0;
    rst_n = 1'b1;
  endtask

  // Sequence
  initial begin
    bb = '0;
    bb_valid = 1'b0;
    job = '0;
    job_valid = 1'b0;
    tpl_req = '0;
    tpl_req_valid = 1'b0;
    acq_req = '0;
    acq_req_valid = 1'b0;
    acq_smp = '0;
    acq_smp_valid = 1'b0;
    #1 rst_n = 1'b0;
    cm_reset_all();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    write_templates();
    for (int i = 0; i < 40; i++)
    host_access(1'b0, $urandom_range(0, 31), $urandom_range(0, 63), '0);
    bb_on = 1'b1;
    wait (ring_fill >= 256);

    case (TEST)
      "window": begin
        // Random windows and one-beat jobs, results back-pressured, host reads in between
        job_on = 1'b1;
        rsp_random = 1'b1;
        rsp_ready_pct = 60;
        repeat (60) begin
          repeat ($urandom_range(100, 2000)) @(negedge clk);
          host_access(1'b0, $urandom_range(0, 31), $urandom_range(0, 63), '0);
        end
        rsp_ready_pct = 95;
        // A three-channel window reads its oldest sample up to 159 cycles after the ring check,
        // so the fast phase writes no faster than one beat per 64 cycles there (DIV 32 gives 128)
        bb_period = CFG.e_en ? 64 : 32;
        repeat (20000) @(negedge clk);
        job_on = 1'b0;
        drain();
        if (results_ok < 100 || results_one < 20 || results_lost_ring < 5 || waits_seen < 3) begin
          fail($sformatf(
               "too little coverage: ok %0d one-beat %0d ring-lost %0d waits %0d",
               results_ok,
               results_one,
               results_lost_ring,
               waits_seen
               ));
        end
        if (Cancelling && cancels_checked < 20) fail("too few cancelled windows");
      end
      "acq": begin
        // Every mode with random lengths, gaps and response stalls, then with tracking traffic
        acq_rsp_random = 1'b1;
        repeat (40) acq_chunk();
        drain();
        job_on = 1'b1;
        acq_rsp_random = 1'b0;
        repeat (30) acq_chunk();
        repeat (3000) @(negedge clk);
        job_on = 1'b0;
        drain();
        if (acq_beats_checked < 3000 || results_ok < 10) begin
          fail($sformatf(
               "too little coverage: %0d sum beats, %0d windows", acq_beats_checked, results_ok));
        end
      end
      "arb": begin
        // Back-to-back windows, alone and then against gapless chunks; wait bound and rate
        job_mix = CFG.cancel_en ? 2 : 1;
        measure_rate = 1'b1;
        job_on = 1'b1;
        repeat (6000) @(negedge clk);
        job_on = 1'b0;
        drain();
        measure_rate = 1'b0;
        if (rate_checked < 20) fail($sformatf("only %0d window spacings measured", rate_checked));
        if (!latency_checked) fail("latency of the first window not measured");
        job_mix = 0;
        check_wait = 1'b1;
        acq_gapless = 1'b1;
        job_on = 1'b1;
        repeat (40) acq_chunk();
        job_on = 1'b0;
        drain();
        if (wait_max < 100)
          fail($sformatf("arbitration hardly exercised (longest wait %0d)", wait_max));
        $display("longest tracking wait behind acquisition: %0d cycles", wait_max);

        // Worst burst: 32 windows of 64 taps arrive just after a 256-beat chunk has started
        // and must all be answered within 32 windows of 160 cycles (240 with the E channel)
        // and 300 more
        job_mix = CFG.cancel_en ? 2 : 1;
        fork
          acq_chunk(256);
          begin
            int unsigned burst_start;
            wait (dut.acq_active);
            burst_start = cycle;
            job_budget  = 32;
            job_on      = 1'b1;
            wait (job_budget == 0);
            job_on = 1'b0;
            drain();
            $display("burst of 32 windows answered in %0d cycles", cycle - burst_start);
            if (cycle - burst_start > 32 * WindowBudget + 300) begin
              fail($sformatf("burst took longer than 32 x %0d + 300", WindowBudget));
            end
          end
        join
        job_budget = -1;
      end
      "lone": begin
        // One window at a time on an idle unit, over tap counts at and around the edges of the
        // field's meaning (0 and above 64 read as 64) and, with the canceller, with and without
        // a cancel request
        int unsigned want_checked = 0;
        logic [6:0] taps[] = '{
            7'd0,
            7'd1,
            7'd2,
            7'd7,
            7'd12,
            7'd13,
            7'd34,
            7'd35,
            7'd48,
            7'd63,
            7'd64,
            7'd65,
            7'd70,
            7'd127
        };
        job_mix = 3;
        foreach (taps[i]) begin
          for (int c = 0; c <= int'(CFG.cancel_en); c++) begin
            lone_taps = taps[i];
            lone_cancel = c[0];
            job_budget = 1;
            job_on = 1'b1;
            wait (job_budget == 0);
            job_on = 1'b0;
            drain();
            repeat (40) @(negedge clk);
            want_checked++;
          end
        end
        job_budget = -1;
        job_mix = 0;
        if (lone_checked != want_checked) begin
          fail($sformatf("%0d lone windows measured of %0d sent", lone_checked, want_checked));
        end
      end
      "reset": begin
        // Resets in the middle of windows and chunks, then old windows must come back LOST
        job_on = 1'b1;
        rsp_random = 1'b1;
        rsp_ready_pct = 80;
        for (int round = 0; round < 6; round++) begin
          fork
            begin
              repeat (3) acq_chunk();
            end
            begin
              repeat ($urandom_range(200, 3000)) @(negedge clk);
            end
          join_any
          apply_reset($urandom_range(1, 4));
          disable fork;
          acq_req_valid = 1'b0;
          acq_smp_valid = 1'b0;
          tpl_req_valid = 1'b0;
          repeat ($urandom_range(0, 300)) @(negedge clk);
        end
        wait (ring_fill >= 256);
        repeat (3000) @(negedge clk);
        job_on = 1'b0;
        drain();
        if (results_lost_ring < 3 || results_ok < 20) begin
          fail($sformatf("too little coverage: ok %0d ring-lost %0d", results_ok, results_lost_ring
               ));
        end
      end
      default: fail("unknown test");
    endcase

    if (host_expect.size() != 0) fail("template read without response");
    if (err_slots.size() != 0) fail("error pulse without a lost result");
    if (CFG.e_en && (results_ok != 0) && (c2_checked != 16 * results_ok)) begin
      fail($sformatf("c2 checked on %0d beats of %0d windows", c2_checked, results_ok));
    end
    $display(
        "ok %0d one-beat %0d ring-lost %0d cancelled %0d waits %0d sum beats %0d host reads %0d c2 %0d",
        results_ok, results_one, results_lost_ring, cancels_checked, waits_seen, acq_beats_checked,
        host_reads, c2_checked);
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule

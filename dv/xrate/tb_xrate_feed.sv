// Testbench of bg_xrate's canceller on the sample feed: random windows of beats of every channel
// with and without cancel requests, a tap memory behind the tap port, and a model of the subtraction written from
// the interface specification (cross-rate blanking and cancelling, subtraction)
module tb_xrate_feed #(
    parameter string NAME = "xrate_feed"
);
  import bg_pkg::*;

  localparam bg_cfg_t CFG = BG_CFG_BUILD;
  localparam bit CancelBuilt = CFG.cancel_en;
  localparam int unsigned Latency = CancelBuilt ? 5 : 0;
  localparam int unsigned Windows = 600;
  localparam int unsigned Chans = CFG.e_en ? BG_CHANS : BG_LOOPS;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned changed = 0;
  int unsigned saturated = 0;
  int unsigned changed_e = 0;

  always @(posedge clk) cycle <= cycle + 1;

  bg_glb_t glb;
  bg_job_t job_out;
  logic job_out_valid;
  logic job_in_ready;
  bg_corr_feed_t feed_in;
  logic feed_in_valid;
  bg_corr_feed_t feed_out;
  logic feed_out_valid;
  logic ctap_bank;
  logic [BG_TAP_W-1:0] ctap_addr;
  bg_cplx16_t [1:0] ctap;
  logic cfg_ready;
  logic xint_ready;
  logic amp_ready;
  logic gate_valid;

  bg_xrate #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .glb_i       (glb),
      .cfg_valid_i (1'b0),
      .cfg_ready_o (cfg_ready),
      .cfg_i       ('0),
      .xint_valid_i(1'b0),
      .xint_ready_o(xint_ready),
      .xint_i      ('0),
      .amp_valid_i (1'b0),
      .amp_ready_o (amp_ready),
      .amp_i       ('0),
      .job_valid_i (1'b0),
      .job_ready_o (job_in_ready),
      .job_i       ('0),
      .job_valid_o (job_out_valid),
      .job_ready_i (1'b1),
      .job_o       (job_out),
      .feed_valid_i(feed_in_valid),
      .feed_i      (feed_in),
      .feed_valid_o(feed_out_valid),
      .feed_o      (feed_out),
      .ctap_bank_o (ctap_bank),
      .ctap_addr_o (ctap_addr),
      .ctap_i      (ctap),
      .gate_o      (),
      .gate_valid_o(gate_valid)
  );

  // Tap memory of the two cancel-tap banks, read one cycle after the address
  bg_cplx16_t taps[2][64];

  always @(posedge clk) begin
    ctap[0] <= taps[ctap_bank][ctap_addr];
    ctap[1] <= (ctap_addr == 6'd63) ? '0 : taps[ctap_bank][ctap_addr+1];
  end

  function automatic int clamp(longint value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return int'(value);
  endfunction

  function automatic longint round15(longint value);
    longint shifted = value + (1 << 14);
    // floor division by 2^15
    return (shifted >= 0) ? (shifted / 32768) : -((-shifted + 32767) / 32768);
  endfunction

  // Expected beat after the canceller
  function automatic bg_corr_feed_t model_beat(bg_corr_feed_t beat);
    bg_corr_feed_t out = beat;
    int j;
    longint tre;
    longint tim;
    longint are;
    longint aim;
    longint rre;
    longint rim;
    if (!CancelBuilt || !beat.cancel.en) return out;
    j = int'(beat.index) - int'($signed(beat.cancel.offset));
    if (j < 0 || j > 63) return out;
    tre = taps[beat.bank][j].re;
    tim = taps[beat.bank][j].im;
    if (beat.cancel.code_neg) begin
      tre = -tre;
      tim = -tim;
    end
    case (beat.chan)
      2'd1: begin
        are = beat.cancel.amp1.re;
        aim = beat.cancel.amp1.im;
      end
      2'd2: begin
        are = beat.cancel.amp2.re;
        aim = beat.cancel.amp2.im;
      end
      default: begin
        are = beat.cancel.amp0.re;
        aim = beat.cancel.amp0.im;
      end
    endcase
    rre = round15(are * tre - aim * tim);
    rim = round15(are * tim + aim * tre);
    out.s.re = 16'(clamp(longint'(beat.s.re) - rre, -32768, 32767));
    out.s.im = 16'(clamp(longint'(beat.s.im) - rim, -32768, 32767));
    if (out.s != beat.s) changed++;
    if (out.s != beat.s && beat.chan == 2'd2) changed_e++;
    if (out.s.re == -32768 || out.s.re == 32767 || out.s.im == -32768 || out.s.im == 32767)
      saturated++;
    return out;
  endfunction

  typedef struct {
    bg_corr_feed_t beat;
    int unsigned   due;
  } pending_t;

  pending_t expected[$];

  always @(posedge clk) begin
    if (rst_n && feed_in_valid) begin
      pending_t p;
      p.beat = model_beat(feed_in);
      p.due  = cycle + Latency;
      expected.push_back(p);
    end
    // in the same process, because without the canceller a beat leaves in the cycle it arrives
    if (rst_n && feed_out_valid) begin
      if (expected.size() == 0) begin
        $error("%s: beat out with none expected", NAME);
        errors++;
      end else begin
        automatic pending_t p = expected.pop_front();
        checked++;
        if (feed_out !== p.beat || cycle != p.due) begin
          errors++;
          if (errors < 20)
            $error(
                "%s: beat chan %0d index %0d: s %0d,%0d want %0d,%0d, cycle %0d want %0d",
                NAME,
                p.beat.chan,
                p.beat.index,
                $signed(
                    feed_out.s.re
                ),
                $signed(
                    feed_out.s.im
                ),
                $signed(
                    p.beat.s.re
                ),
                $signed(
                    p.beat.s.im
                ),
                cycle,
                p.due
            );
        end
      end
    end
  end

  // No interval comes in, so no gate beat goes out
  always @(posedge clk) begin
    if (rst_n && gate_valid) begin
      $error("%s: gate beat with no interval in", NAME);
      errors++;
    end
  end

  // Tap port is quiet without the canceller
  always @(posedge clk) begin
    if (!CancelBuilt && (ctap_bank !== 1'b0 || ctap_addr !== '0)) begin
      $error("%s: tap address driven in the reduced build", NAME);
      errors++;
    end
  end

  function automatic logic signed [15:0] random16(int extreme_percent);
    if ($urandom_range(99) < extreme_percent)
      return ($urandom_range(1) == 0) ? 16'sd32767 : -16'sd32767;
    return 16'($urandom_range(65535));
  endfunction

  task automatic fill_bank(int bank);
    for (int j = 0; j < 64; j++) begin
      taps[bank][j].re = random16(10);
      taps[bank][j].im = random16(10);
      if (taps[bank][j].re == -16'sd32768) taps[bank][j].re = -16'sd32767;
      if (taps[bank][j].im == -16'sd32768) taps[bank][j].im = -16'sd32767;
    end
  endtask

  task automatic send_window(int bank);
    bg_cancel_t cancel;
    int ntaps = $urandom_range(1, 64);
    int last = 14 + ntaps;
    bit mark = ($urandom_range(9) == 0);
    cancel = '0;
    if ($urandom_range(9) != 0) begin
      cancel.en = 1;
      cancel.slot = 5'($urandom);
      cancel.code_neg = 1'($urandom);
      cancel.offset = 16'($urandom_range(250) - 100);
      if ($urandom_range(19) == 0) cancel.offset = 16'($urandom);
      cancel.amp0.re = random16(15);
      cancel.amp0.im = random16(15);
      cancel.amp1.re = random16(15);
      cancel.amp1.im = random16(15);
      cancel.amp2.re = random16(15);
      cancel.amp2.im = random16(15);
      if ($urandom_range(3) == 0) begin
        cancel.amp0.re = cancel.amp0.re >>> 6;
        cancel.amp0.im = cancel.amp0.im >>> 6;
        cancel.amp1.re = cancel.amp1.re >>> 6;
        cancel.amp1.im = cancel.amp1.im >>> 6;
        cancel.amp2.re = cancel.amp2.re >>> 6;
        cancel.amp2.im = cancel.amp2.im >>> 6;
      end
    end
    if (mark) begin
      @(negedge clk);
      feed_in_valid = 1;
      feed_in = '0;
      feed_in.tag = 4'b1100;
      @(negedge clk);
      feed_in_valid = 0;
      return;
    end
    for (int chan = 0; chan < Chans; chan++) begin
      for (int index = 0; index <= last; index++) begin
        @(negedge clk);
        feed_in_valid = 1;
        feed_in.tag = {1'b0, index == last, 2'($urandom)};
        feed_in.chan = BG_CHAN_W'(chan);
        feed_in.index = 7'(index);
        feed_in.bank = 1'(bank);
        feed_in.cancel = cancel;
        feed_in.s.re = random16(5);
        feed_in.s.im = random16(5);
        if ($urandom_range(15) == 0) begin
          @(negedge clk);
          feed_in_valid = 0;
        end
      end
    end
    @(negedge clk);
    feed_in_valid = 0;
  endtask

  initial begin
    glb = '0;
    feed_in_valid = 0;
    feed_in = '0;
    fill_bank(0);
    fill_bank(1);
    #1 rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);
    for (int w = 0; w < Windows; w++) begin
      int bank = w % 2;
      send_window(bank);
      // the other bank is refilled while this one is in use, as the correlator's loader does
      repeat (Latency + 1) @(negedge clk);
      if (w % 4 == 3) fill_bank(1 - bank);
    end
    // reset with beats in flight, then traffic again
    fork
      send_window(0);
      begin
        repeat (20) @(negedge clk);
        rst_n = 0;
      end
    join_any
    disable fork;
    feed_in_valid = 0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1;
    for (int w = 0; w < 20; w++) begin
      send_window(w % 2);
      repeat (Latency + 1) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d beats never came back", NAME, expected.size());
      errors++;
    end
    if (CancelBuilt && (changed < 1000 || saturated < 20)) begin
      $error("%s: too few changed (%0d) or saturated (%0d) samples", NAME, changed, saturated);
      errors++;
    end
    if (CancelBuilt && CFG.e_en && changed_e < 300) begin
      $error("%s: too few changed E channel samples (%0d)", NAME, changed_e);
      errors++;
    end
    if (job_out_valid) begin
      $error("%s: a job came out with none in", NAME);
      errors++;
    end
    $display("%s: %0d beats checked, %0d changed (%0d of the E channel), %0d saturated", NAME,
             checked, changed, changed_e, saturated);
    if (errors == 0 && checked > 1000) $display("PASS %s", NAME);
    else $display("FAIL %s errors %0d", NAME, errors);
    $finish;
  end

endmodule

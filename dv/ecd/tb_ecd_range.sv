// Reading range of the two-pass fit and cycle correction of slots started a cycle off: noise-free
// delays over plus or minus 1.5 cycles, a slot one cycle early and one cycle late, a coast group
// and a time-base step after the correction, and a start bit that clears both
module tb_ecd_range;

  tb_ecd_env #(.WATCHDOG(400000)) env ();

  localparam int Slot = 5;
  localparam int Hyst = 3000;
  localparam int EmptySlot = Slot + 3;
  // ETOA - CTOA per sample of delay, 2^-8 ns, at a sample period of 1,000 ns
  localparam real ToaPerSample = 256000.0;

  int shifted;
  int seq;

  task automatic group(int slot, bit start, bit coast, real tau, real noise);
    tb_ecd_pkg::item_t it;
    it = env.make_item(slot, ++seq, start, coast, 1.0e7, tau - 10.0 * shifted, noise);
    it.hdr.phase_err = 0;
    it.hdr.phase_step = '0;
    env.send_group(it, 0);
    env.drain(2000);
  endtask

  // Delay read from the record: the envelope TOA less the carrier TOA
  function automatic real read_delay(int slot);
    longint ctoa;
    longint etoa;
    ctoa = longint'($signed(env.last_rec[slot][159:128]));
    etoa = longint'($signed(env.last_rec[slot][191:160]));
    return real'(etoa - ctoa) / ToaPerSample;
  endfunction

  // The testbench pulse has a kink where it starts, and the alignment interpolates linearly
  // between points, so the far ends read up to half a sample short; the readings must still
  // rise with the delay.
  task automatic sweep();
    real worst;
    real previous;
    worst = 0.0;
    previous = -100.0;
    // K 0, decisions off: every group is read alone
    env.set_slot(Slot + 1, 0, 0, 8, 0, Hyst, 0);
    for (int i = 0; i <= 60; i++) begin
      real tau;
      real got;
      tau = -15.0 + 0.5 * i;
      group(Slot + 1, 1, 0, tau, 0.0);
      got = read_delay(Slot + 1);
      if (env.rec_flag(Slot + 1, 7)) begin
        $display("ERROR: delay %f samples gave no measurement", tau);
        env.errors++;
      end else if (got - tau > 0.6 || got - tau < -0.6 || got <= previous) begin
        $display("ERROR: delay %f samples read as %f", tau, got);
        env.errors++;
      end
      previous = got;
      if (got - tau > worst) worst = got - tau;
      if (tau - got > worst) worst = tau - got;
    end
    $display("reading range: worst error %f samples over -15 to +15", worst);
  endtask

  // A slot started `cycles` carrier cycles off: the pulse lies 10 * cycles samples after the
  // tracking point. K 2 settles at the fourth counted group, which must shift by exactly
  // `cycles`; nothing may shift after it.
  task automatic cycle_off(int cycles);
    int slip_group;
    shifted = 0;
    slip_group = -1;
    env.set_slot(Slot, 2, 1, 8, 0, Hyst, 0);
    for (int g = 0; g < 16; g++) begin
      group(Slot, g == 0, 0, 10.0 * cycles + 0.3, 5.0e4);
      $display("start %0d cycles: group %0d ECD %0d cycle %0d measured %f", cycles, g, env.rec_ecd(
               Slot), env.rec_cycle_field(Slot), read_delay(Slot));
      if (env.rec_flag(Slot, 1)) begin
        if (slip_group >= 0) begin
          $display("ERROR: start %0d cycles: second slip at group %0d", cycles, g);
          env.errors++;
        end
        slip_group = g;
        shifted = env.rec_cycle_field(Slot);
      end
    end
    if (slip_group != 3 || env.rec_cycle_field(Slot) != cycles) begin
      $display("ERROR: start %0d cycles: slip at group %0d, cycle field %0d", cycles, slip_group,
               env.rec_cycle_field(Slot));
      env.errors++;
    end
    // Filter moved with the slip: it now reads the residual 0.3 samples, within 0.3
    if (env.rec_ecd(Slot) < 0 || env.rec_ecd(Slot) > 2400) begin
      $display("ERROR: start %0d cycles: ECD %0d after the correction", cycles, env.rec_ecd(Slot));
      env.errors++;
    end
  endtask

  // Coast group, time-base step and start bit on the corrected slot
  task automatic after_correction(int cycles);
    int ecd_held;
    ecd_held = env.rec_ecd(Slot);
    group(Slot, 0, 1, 10.0 * cycles + 0.3, 0.0);
    if (env.rec_ecd(
            Slot
        ) != ecd_held || env.rec_cycle_field(
            Slot
        ) != cycles || !env.rec_flag(
            Slot, 7
        ) || env.rec_flag(
            Slot, 1
        )) begin
      $display("ERROR: coast group changed the corrected slot");
      env.errors++;
    end
    // A time-base step between groups: flagged, and the loops in sample units go on
    env.event_pct = 1000;
    repeat (3) @(negedge env.clk);
    env.event_pct = 0;
    repeat (2) @(negedge env.clk);
    group(Slot, 0, 0, 10.0 * cycles + 0.3, 5.0e4);
    if (!env.rec_flag(
            Slot, 2
        ) || env.rec_flag(
            Slot, 1
        ) || env.rec_cycle_field(
            Slot
        ) != cycles || env.rec_ecd(
            Slot
        ) < 0 || env.rec_ecd(
            Slot
        ) > 2400) begin
      $display("ERROR: time-base step: flag %0d slip %0d cycle %0d ECD %0d", env.rec_flag(Slot, 2),
               env.rec_flag(Slot, 1), env.rec_cycle_field(Slot), env.rec_ecd(Slot));
      env.errors++;
    end
    group(Slot, 0, 0, 10.0 * cycles + 0.3, 5.0e4);
    if (env.rec_flag(Slot, 2)) begin
      $display("ERROR: time-step flag repeated without a new step");
      env.errors++;
    end
    // A start bit clears the cycle and loads the filter from this group alone
    shifted = 0;
    group(Slot, 1, 0, 0.3, 0.0);
    if (env.rec_cycle_field(
            Slot
        ) != 0 || !env.rec_flag(
            Slot, 8
        ) || env.rec_flag(
            Slot, 1
        ) || env.rec_ecd(
            Slot
        ) < 0 || env.rec_ecd(
            Slot
        ) > 2400) begin
      $display("ERROR: start bit: cycle %0d ECD %0d", env.rec_cycle_field(Slot), env.rec_ecd(Slot));
      env.errors++;
    end
  endtask

  // SNR gate: groups whose header SNR (-9.6 dB, about what noise alone reads) lies below SMIN
  // (-3 dB) never count, so the filter and the cycle stay; without the gate the same groups count
  task automatic snr_gate();
    tb_ecd_pkg::item_t it;
    int counted;
    env.set_slot(Slot + 2, 0, 1, 8, 0, Hyst, 0);
    env.set_gate(Slot + 2, 0, -6, 1);
    shifted = 0;
    it = env.make_item(Slot + 2, ++seq, 1, 0, 1.0e7, 0.3, 0.0);
    it.hdr.measured = 5'd8;
    it.hdr.snr = 16'sd768;
    env.send_group(it, 0);
    env.drain(2000);
    if (env.rec_flag(Slot + 2, 7)) begin
      $display("ERROR: SNR gate: a group at +3 dB did not count");
      env.errors++;
    end
    // Exactly on the threshold counts, one step below does not
    for (int below = 0; below <= 1; below++) begin
      it = env.make_item(Slot + 2, ++seq, 0, 0, 1.0e7, 0.3, 0.0);
      it.hdr.snr = -16'sd768 - 16'(below);
      env.send_group(it, 0);
      env.drain(2000);
      if (env.rec_flag(Slot + 2, 7) != below[0]) begin
        $display("ERROR: SNR gate: header SNR %0d counted %0d", it.hdr.snr, !env.rec_flag(Slot + 2,
                                                                                          7));
        env.errors++;
      end
    end
    for (int gate = 1; gate >= 0; gate--) begin
      env.set_gate(Slot + 2, 0, -6, gate[0]);
      counted = 0;
      for (int g = 0; g < 12; g++) begin
        it = env.make_item(Slot + 2, ++seq, 0, 0, 1.0e7, 10.3, 1.0e5);
        it.hdr.snr = -16'sd2458;
        env.send_group(it, 0);
        env.drain(2000);
        if (!env.rec_flag(Slot + 2, 7)) counted++;
        if (gate == 1 && (env.rec_flag(Slot + 2, 1) || env.rec_cycle_field(Slot + 2) != 0)) begin
          $display("ERROR: SNR gate: a group below the threshold moved the cycle");
          env.errors++;
        end
      end
      if (counted != ((gate == 1) ? 0 : 12)) begin
        $display("ERROR: SNR gate %0d: %0d of 12 groups below the threshold counted", gate,
                 counted);
        env.errors++;
      end
    end
  endtask

  // One group of the empty-estimate sequence: the header reads 0 dB, which passes SMIN -6
  task automatic gate_group(int slot, bit start, bit coast, int measured, bit counts);
    tb_ecd_pkg::item_t it;
    it = env.make_item(slot, ++seq, start, 0, 1.0e7, 0.3, 0.0);
    it.hdr.coast = coast;
    it.hdr.measured = 5'(measured);
    it.hdr.snr = 16'sd0;
    env.send_group(it, 0);
    env.drain(2000);
    if (env.rec_flag(slot, 7) == counts) begin
      $display("ERROR: empty SNR: start %0d coast %0d %0d pulses counted %0d, expected %0d", start,
               coast, measured, !env.rec_flag(slot, 7), counts);
      env.errors++;
    end
  endtask

  // The gate holds a slot until bg_track's SNR estimate has a value: groups of one pulse and
  // coast groups leave it empty, the first group of two pulses fills it and counts; a start bit
  // and a reset empty it again, and with SG 0 nothing waits
  task automatic snr_empty();
    env.set_slot(EmptySlot, 0, 1, 8, 0, Hyst, 0);
    env.set_gate(EmptySlot, 0, -6, 1);
    gate_group(EmptySlot, 1, 0, 1, 0);
    gate_group(EmptySlot, 0, 1, 5, 0);
    gate_group(EmptySlot, 0, 0, 1, 0);
    gate_group(EmptySlot, 0, 0, 2, 1);
    gate_group(EmptySlot, 0, 0, 1, 1);
    gate_group(EmptySlot, 0, 1, 0, 0);
    gate_group(EmptySlot, 0, 0, 1, 1);
    // A start group of two pulses fills its own estimate
    gate_group(EmptySlot, 1, 0, 2, 1);
    gate_group(EmptySlot, 1, 0, 1, 0);
    gate_group(EmptySlot, 0, 0, 16, 1);
    // Reset clears every slot's estimate; the settings stay
    env.apply_reset(3);
    gate_group(EmptySlot, 0, 0, 1, 0);
    gate_group(EmptySlot, 0, 0, 3, 1);
    env.apply_reset(2);
    gate_group(EmptySlot, 0, 0, 2, 1);
    env.set_gate(EmptySlot, 0, -6, 0);
    gate_group(EmptySlot, 1, 0, 1, 1);
    gate_group(EmptySlot, 0, 1, 4, 0);
  endtask

  initial begin
    env.test_name = "ecd_range";
    env.start(6);
    env.set_weights(3, 12);
    env.glb_set.div = 10'd32;
    env.inc = 48'h001F_4000_0000;
    seq = 0;
    shifted = 0;
    sweep();
    // One cycle early (the pulse comes a cycle after the tracked carrier) and one cycle late
    cycle_off(1);
    after_correction(1);
    cycle_off(-1);
    after_correction(-1);
    snr_gate();
    snr_empty();
    env.finish(61 + 2 * 20 + 27 + 15);
  end

endmodule

// An ECD drifting across the hysteresis band: exactly one slip, the cycle moves by one, the
// filter moves with it; coast groups then hold the state and a start bit clears it. A signature
// switch of 60 degrees moves the filter in its own record, with no ramp after it and no slip.
module tb_ecd_slip;

  tb_ecd_env #(.WATCHDOG(200000)) env ();

  localparam int Slot = 3;

  int shifted;
  int slip_group;
  int ecd_before;
  int ecd_slip;
  int ecd_pre_slip;
  int cycle_now;

  task automatic one_group(int seq, bit start, bit coast, real tau);
    tb_ecd_pkg::item_t it;
    it = env.make_item(Slot, seq, start, coast, 1.0e7, tau - 10.0 * shifted, 2.0e4);
    it.hdr.phase_err = 0;
    env.send_group(it, 0);
    env.drain(2000);
  endtask

  task automatic replay(tb_ecd_pkg::item_t it, int en, int hyst, int expect_ecd, int shift);
    env.set_slot(Slot + 1, 0, en, 8, 0, hyst, expect_ecd);
    it.hdr.seq = it.hdr.seq + 16'd1;
    env.send_group(it, 0);
    env.drain(2000);
    if (int'($signed(env.last_rec[Slot+1][215:208])) != shift) begin
      $display("ERROR: distance edge: hysteresis %0d expected %0d gave %0d cycles, not %0d", hyst,
               expect_ecd, $signed(env.last_rec[Slot+1][215:208]), shift);
      env.errors++;
    end
  endtask

  task automatic measure(real tau, output tb_ecd_pkg::item_t it, output int f);
    it = env.make_item(Slot + 1, 100, 1, 0, 1.0e7, tau, 0.0);
    it.hdr.phase_err = 0;
    env.set_slot(Slot + 1, 0, 0, 8, 0, 0, 0);
    env.send_group(it, 0);
    env.drain(2000);
    f = env.rec_ecd(Slot + 1);
    if (f <= -32768 || f >= 32767) begin
      $display("ERROR: pulse at %f samples read as %0d", tau, f);
      env.errors++;
    end
  endtask

  task automatic edges();
    tb_ecd_pkg::item_t it;
    int f;
    // Early pulse: on the lower band edge (no shift) and one unit beyond it, then the rounding
    // between one and two cycles at d = -60,000. The pulse reads near -30,000, so that every
    // expected ECD below fits its 16 bits.
    measure(-7.5, it, f);
    replay(it, 1, 1000, f + 21000, 0);
    replay(it, 1, 1000, f + 21001, -1);
    replay(it, 1, 0, f + 60000, -1);
    replay(it, 1, 0, f + 60001, -2);
    // Disabled decisions never shift
    replay(it, 0, 0, f + 60001, 0);
    // Late pulse: the upper band edge and the rounding at d = +60,000
    measure(7.5, it, f);
    replay(it, 1, 1000, f - 21000, 0);
    replay(it, 1, 1000, f - 21001, 1);
    replay(it, 1, 0, f - 60000, 2);
    replay(it, 1, 0, f - 59999, 1);
  endtask

  // A steady pulse, then a switch whose step of -10,923 (2^-16 turns) moves G 1.667 samples later,
  // so the later groups see the pulse that much earlier. The filter must take the step of 6,667
  // units at once; the fit reads the two delays about 300 units apart from the exact step, so the
  // later records may move by 500 at most, where a filter without the shift would ramp by 6,667.
  // The record checks against the model run in every group as well. Without the E channel the
  // switch bit of the header is ignored: no flag, no step, and the later records ramp.
  task automatic switch_step();
    localparam int SwSlot = Slot + 2;
    localparam int Phase = -10923;
    tb_ecd_pkg::item_t it;
    int ecd_settled;
    int ecd_moved;
    int step_units;
    env.set_slot(SwSlot, 2, 1, 8, 10, 4000, 0);
    for (int g = 0; g < 12; g++) begin
      it = env.make_item(SwSlot, g, g == 0, 0, 1.0e7, 2.0, 0.0);
      it.hdr.phase_err = 0;
      env.send_group(it, 0);
      env.drain(2000);
    end
    ecd_settled = env.rec_ecd(SwSlot);
    it = env.make_item(SwSlot, 12, 0, 0, 1.0e7, 2.0, 0.0);
    it.hdr.phase_err = 0;
    it.hdr.sig_switch = 1'b1;
    it.hdr.switch_phase = 16'(Phase);
    it.hdr.phase_step = -48'sd655360 * Phase;
    env.send_group(it, 0);
    env.drain(2000);
    ecd_moved  = env.rec_ecd(SwSlot);
    step_units = env.CFG.e_en ? (625 * Phase) / 1024 : 0;
    if (env.rec_flag(
            SwSlot, 12
        ) != env.CFG.e_en || env.rec_flag(
            SwSlot, 1
        ) || ecd_moved - ecd_settled < step_units - 50 ||
            ecd_moved - ecd_settled > step_units + 50) begin
      $display("ERROR: switch moved the ECD from %0d to %0d, expected a step of %0d with its flag",
               ecd_settled, ecd_moved, step_units);
      env.errors++;
    end
    for (int g = 13; g < 25; g++) begin
      it = env.make_item(SwSlot, g, 0, 0, 1.0e7, 2.0 + 10.0 * Phase / 65536.0, 0.0);
      it.hdr.phase_err = 0;
      env.send_group(it, 0);
      env.drain(2000);
      if (env.CFG.e_en && (env.rec_flag(
              SwSlot, 12
          ) || env.rec_flag(
              SwSlot, 1
          ) || env.rec_ecd(
              SwSlot
          ) - ecd_moved > 500 || env.rec_ecd(
              SwSlot
          ) - ecd_moved < -500)) begin
        $display("ERROR: group %0d after the switch: ECD %0d, %0d at the switch", g, env.rec_ecd(
                 SwSlot), ecd_moved);
        env.errors++;
      end
    end
    $display("switch: ECD %0d -> %0d, then %0d", ecd_settled, ecd_moved, env.rec_ecd(SwSlot));
  endtask

  initial begin
    env.test_name = "ecd_slip";
    env.start(2);
    env.set_weights(3, 12);
    // K 2 (4 groups), EN, equal loops, AMIN 10, hysteresis 4,000, expected ECD 0
    env.set_slot(Slot, 2, 1, 8, 10, 4000, 0);
    shifted = 0;
    slip_group = -1;
    for (int g = 0; g < 70; g++) begin
      real tau;
      tau = -1.0 + 0.2 * g;
      ecd_before = env.rec_ecd(Slot);
      one_group(g, g == 0, 0, tau);
      if (env.rec_flag(Slot, 1)) begin
        if (slip_group >= 0) begin
          $display("ERROR: second slip at group %0d", g);
          env.errors++;
        end
        slip_group = g;
        ecd_slip = env.rec_ecd(Slot);
        ecd_pre_slip = ecd_before;
        shifted += 1;
        // The filter moved by one cycle in the slip's own record
        if (ecd_slip > ecd_before - 30000 || ecd_slip < ecd_before - 40000 - 8000) begin
          $display("ERROR: filter not moved with the slip: %0d then %0d", ecd_before, ecd_slip);
          env.errors++;
        end
        // The filtered ECD crossed the band in this group and not before. The two-pass fit reads
        // the delay within a few percent, and the 4-group filter lags the ramp by about 0.6
        // samples, so the crossing of 6 samples comes between 6 and 8.
        if (ecd_slip + 40000 <= 24000 || ecd_before > 24000 || tau < 6.0 || tau > 8.0) begin
          $display("ERROR: slip at pulse delay %f samples", tau);
          env.errors++;
        end
      end
      cycle_now = env.rec_cycle_field(Slot);
      if (cycle_now != shifted) begin
        $display("ERROR: cycle field %0d after %0d shifts", cycle_now, shifted);
        env.errors++;
      end
    end
    if (slip_group < 0) begin
      $display("ERROR: no slip");
      env.errors++;
    end
    // After the slip the ECD follows the pulse delay less one cycle (12.8 - 10 samples), less
    // the filter's lag of about 0.6 samples
    if (env.rec_ecd(Slot) < 8000 || env.rec_ecd(Slot) > 11200 + 400) begin
      $display("ERROR: final ECD %0d, expected between 8000 and 11600", env.rec_ecd(Slot));
      env.errors++;
    end
    // Coast groups hold the filter and the cycle
    ecd_before = env.rec_ecd(Slot);
    for (int g = 70; g < 75; g++) begin
      one_group(g, 0, 1, 0.0);
      if (env.rec_ecd(
              Slot
          ) != ecd_before || env.rec_cycle_field(
              Slot
          ) != 1 || !env.rec_flag(
              Slot, 7
          ) || env.rec_flag(
              Slot, 1
          )) begin
        $display("ERROR: coast group changed the state");
        env.errors++;
      end
    end
    // A start bit clears the cycle and restarts the filter
    one_group(75, 1, 0, 10.0);
    if (env.rec_cycle_field(Slot) != 0 || !env.rec_flag(Slot, 8)) begin
      $display("ERROR: start bit did not clear the cycle");
      env.errors++;
    end
    // Band and rounding edges: the same group replayed with the expected ECD placed so that
    // the distance sits exactly on the hysteresis band and on a half-cycle rounding step
    edges();
    switch_step();
    $display("slip at group %0d, ECD %0d -> %0d", slip_group, ecd_pre_slip, ecd_slip);
    env.finish(112);
  end

endmodule

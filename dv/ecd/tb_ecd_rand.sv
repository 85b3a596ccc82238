// Random groups over all slots: pulses, noise, coast and start bits, random settings, levels,
// weights, update backpressure and time-base events
module tb_ecd_rand;

  tb_ecd_env #(.WATCHDOG(600000)) env ();

  task automatic random_slots();
    for (int s = 0; s < 32; s++) begin
      env.set_slot(s, $urandom_range(10), $urandom_range(1), $urandom_range(20), $urandom_range(24),
                   $urandom_range(8000), int'($urandom_range(60000)) - 30000);
      // SNR gate on about half the slots, random threshold and upper bits
      if ($urandom_range(1) == 1) begin
        env.write_cfg(s, 14, int'($urandom_range(60000)) - 30000 & 32'hFFFF | $urandom_range(255
                      ) << 16 | 1 << 24 | $urandom_range(127) << 25);
      end
    end
  endtask

  task automatic random_levels(int round);
    env.notch = '0;
    if (round % 2 == 1) begin
      env.notch.phase_delay0 = $urandom_range(200000) - 100000;
      env.notch.phase_delay1 = $urandom_range(200000) - 100000;
      env.notch.group_delay0 = $urandom_range(2000000) - 500000;
      env.notch.group_delay1 = $urandom_range(2000000) - 500000;
    end
    if (round % 5 == 4 || round == 3) begin
      env.notch.group_delay0 = 32'sh7FFF_FFFF;
      env.notch.phase_delay0 = 32'sh8000_0000;
      env.notch.group_delay1 = 32'sh8000_0000;
    end
    env.glb_set.div = 10'($urandom_range(1023, 32));
    env.inc = 48'h0003_2000_0000 + 48'($urandom_range(2000)) - 48'd1000;
    if (round == 3) env.inc = 48'hFFFF_FFFF_FFFF;
    if (round % 3 == 2) begin
      for (int j = 0; j < 16; j++) begin
        env.w0_now[j] = int'($urandom_range(65535)) - 32768;
        env.w1_now[j] = int'($urandom_range(65535)) - 32768;
      end
    end else begin
      env.set_weights($urandom_range(3, 0), $urandom_range(10, 7));
    end
  endtask

  int seq[32];
  bit seen[32];
  bit notch_short;

  initial begin
    env.test_name = "ecd_rand";
    env.start(1);
    random_slots();
    env.set_weights(1, 8);
    env.event_pct = 1;
    for (int round = 0; round < 8; round++) begin
      env.upd_ready_pct = (round % 4 == 1) ? 20 : ((round % 4 == 3) ? 100 : 70);
      for (int g = 0; g < 120; g++) begin
        int slot;
        int kind;
        bit start;
        real amp;
        tb_ecd_pkg::item_t it;
        slot  = $urandom_range(31);
        kind  = $urandom_range(99);
        start = !seen[slot] || ($urandom_range(29) == 0);
        if ($urandom_range(9) == 0) start = 0;
        seen[slot] = 1;
        seq[slot]++;
        amp = 2.0 ** (16 + 8 * tb_ecd_pkg::ecd_g_uniform());
        if (kind < 65) begin
          it = env.make_item(
              slot,
              seq[slot],
              start,
              0,
              amp,
              32.0 * tb_ecd_pkg::ecd_g_uniform() - 16.0,
              amp * 0.2 * tb_ecd_pkg::ecd_g_uniform()
          );
        end else if (kind < 75) begin
          it = env.make_item(slot, seq[slot], start, 0, 0.0, 0.0, amp * 0.1);
        end else if (kind < 85) begin
          it = env.make_item(slot, seq[slot], start, 0, amp, 0.0, 0.0);
          for (int j = 0; j < 16; j++) begin
            it.re[j] = int'($urandom_range(32'h7FFF_FFFF)) - 32'h4000_0000;
            it.im[j] = int'($urandom_range(32'h7FFF_FFFF)) - 32'h4000_0000;
          end
        end else if (kind < 95) begin
          it = env.make_item(slot, seq[slot], start, 1, 0.0, 0.0, 0.0);
        end else begin
          // Coast with points: the tracking point interpolated to exactly zero
          it = env.make_item(slot, seq[slot], start, 0, amp, 0.0, amp * 0.01);
          it.hdr.coast = 1'b1;
        end
        // Signature switches of every size, the extremes included
        if (!start && $urandom_range(7) == 0) begin
          it.hdr.sig_switch = 1'b1;
          case ($urandom_range(
              3
          ))
            0: it.hdr.switch_phase = 16'sh8000;
            1: it.hdr.switch_phase = 16'sh7FFF;
            default: it.hdr.switch_phase = 16'($urandom());
          endcase
        end
        env.send_group(it, (round % 2 == 0) ? 0 : 15);
      end
      env.drain(20000);
      random_levels(round);
      if (round == 5) random_slots();
    end
    // Groups that land every rounding step exactly on its half-way point
    env.glb_set.div = 10'd32;
    env.inc = 48'h0004_0000_0000;
    env.notch = '0;
    env.set_weights(1, 8);
    for (int g = 0; g < 60; g++) begin
      tb_ecd_pkg::item_t it;
      int slot;
      slot = $urandom_range(31);
      it = env.make_item(slot, ++seq[slot], 0, 0, 1.0e6, 0.5, 1.0e3);
      it.hdr.carrier_phase = $urandom_range(32'h007F_FFFF);
      it.hdr.sub = {16'h8000, 16'($urandom())};
      it.hdr.g.frac = {16'($urandom()), 16'h8000};
      it.hdr.phase_err = 32'sd16384 * (2 * ($urandom_range(4000)) + 1 - 4000);
      for (int j = 0; j < 16; j++) begin
        it.re[j] = 16384 + 32768 * (int'($urandom_range(60)) - 30 + 4 * j);
      end
      env.send_group(it, 0);
    end
    env.drain(5000);
    // First delays exactly half a point from a whole point (and one beyond the clamp): with
    // only point 8 weighted, 32 and v, the first quotient is 8192 v
    for (int v = -7; v <= 7; v += 2) begin
      tb_ecd_pkg::item_t it;
      for (int j = 0; j < 16; j++) begin
        env.w0_now[j] = 0;
        env.w1_now[j] = 0;
      end
      env.w0_now[8] = 32;
      env.w1_now[8] = v;
      it = env.make_item(v + 8, ++seq[v+8], 0, 0, 1.0e6, 0.0, 0.0);
      env.send_group(it, 0);
      // the second pass reads the weights again, so they change only with no group in flight
      env.drain(2000);
    end
    env.drain(5000);
    env.set_weights(1, 8);
    // Slots whose SNR estimate is still empty: start bits, groups of one to three pulses, coast
    // groups and header SNRs about the threshold, in every order
    for (int s = 0; s < 32; s++) begin
      env.set_slot(s, 2, 1, 8, 0, 3000, 0);
      env.set_gate(s, 0, -6, 1);
    end
    for (int g = 0; g < 200; g++) begin
      tb_ecd_pkg::item_t it;
      int slot;
      int kind;
      slot = $urandom_range(31);
      kind = $urandom_range(9);
      it = env.make_item(
          slot,
          ++seq[slot],
          $urandom_range(
              3
          ) == 0,
          kind == 0,
          1.0e6,
          6.0 * tb_ecd_pkg::ecd_g_uniform() - 3.0,
          1.0e4
      );
      if (kind != 0) begin
        it.hdr.coast = (kind == 1);
        it.hdr.measured = 5'($urandom_range(3, 1));
      end
      it.hdr.snr = ($urandom_range(2) == 0) ? 16'sd0 : 16'(int'($urandom_range(40)) - 788);
      env.send_group(it, 10);
    end
    env.drain(5000);
    // A long update stall with groups still arriving: admission must stop, nothing is lost
    env.upd_ready_pct = 0;
    fork
      begin
        for (int g = 0; g < 12; g++) begin
          tb_ecd_pkg::item_t it;
          it = env.make_item(g, ++seq[g], 0, 0, 1.0e6, 1.0, 1.0e4);
          env.send_group(it, 0);
        end
      end
      begin
        int blocked;
        blocked = 0;
        repeat (2000) begin
          @(negedge env.clk);
          if (env.grp_valid && !env.grp_ready) blocked++;
        end
        if (blocked < 1000 || env.records < 8) begin
          $display("ERROR: stalled updates did not hold the input (%0d blocked cycles)", blocked);
          env.errors++;
        end
        env.upd_ready_pct = 100;
      end
    join
    env.drain(5000);
    // Only the notch delays carry the envelope TOA to its extremes, so the reduced build has none
    if (env.CFG.notch_en) begin
      notch_short = env.notch_flags < 50 || env.toa_extreme < 1;
    end else begin
      notch_short = env.notch_flags != 0 || env.toa_extreme != 0;
    end
    if (env.measured_records < 300 || env.slips < 5 || env.step_flags < 10 || notch_short ||
        env.ecd_clamped < 1) begin
      $display(
          "ERROR: coverage measured %0d slips %0d steps %0d notch %0d clamp %0d extreme TOA %0d",
          env.measured_records, env.slips, env.step_flags, env.notch_flags, env.ecd_clamped,
          env.toa_extreme);
      env.errors++;
    end
    $display("groups held for an empty SNR estimate: %0d", tb_ecd_pkg::ecd_m_snr_waits());
    if (tb_ecd_pkg::ecd_m_snr_waits() < 5) begin
      $display("ERROR: coverage: only %0d groups met the gate with an empty SNR estimate",
               tb_ecd_pkg::ecd_m_snr_waits());
      env.errors++;
    end
    for (int p = 0; p < 7; p++) begin
      if (env.shift_seen[p] < 5) begin
        $display("ERROR: coverage: second-pass shift %0d in only %0d groups", p - 3,
                 env.shift_seen[p]);
        env.errors++;
      end
    end
    env.finish(1000);
  end

endmodule

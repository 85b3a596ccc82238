// Reset in mid-group and with groups in flight: the rest of a cut group is dropped, slots start
// over, settings survive, and the unit goes on exactly as the model
module tb_ecd_reset;

  tb_ecd_env #(.WATCHDOG(300000)) env ();

  int seq[32];

  initial begin
    env.test_name = "ecd_reset";
    env.start(4);
    env.set_weights(1, 8);
    env.event_pct = 2;
    env.upd_ready_pct = 60;
    for (int s = 0; s < 32; s++) begin
      env.set_slot(s, $urandom_range(4), 1, 8, 8, 2000, int'($urandom_range(40000)) - 20000);
    end
    for (int round = 0; round < 24; round++) begin
      tb_ecd_pkg::item_t it;
      int cut;
      for (int g = 0; g < 8; g++) begin
        int slot;
        slot = $urandom_range(7);
        it = env.make_item(
            slot,
            ++seq[slot],
            $urandom_range(
                5
            ) == 0,
            $urandom_range(
                5
            ) == 0,
            1.0e6,
            6.0 * tb_ecd_pkg::ecd_g_uniform() - 3.0,
            2.0e4
        );
        env.send_group(it, 10);
      end
      it = env.make_item(round % 8, ++seq[round%8], 0, 0, 1.0e6, 0.0, 1.0e4);
      if (round % 2 == 0) begin
        // Reset inside a group, then the group's remaining beats arrive and must be dropped
        cut = $urandom_range(14, 1);
        env.pending.push_back(it);
        env.send_beats(it, 0, cut);
        env.apply_reset($urandom_range(3, 1));
        env.send_beats(it, cut, 16 - cut);
      end else begin
        // Reset while groups are in flight inside the unit
        repeat ($urandom_range(60)) @(negedge env.clk);
        env.apply_reset($urandom_range(3, 1));
      end
      repeat ($urandom_range(5)) @(negedge env.clk);
    end
    for (int g = 0; g < 40; g++) begin
      tb_ecd_pkg::item_t it;
      int slot;
      slot = $urandom_range(7);
      it   = env.make_item(slot, ++seq[slot], 0, 0, 1.0e6, 1.0, 1.0e4);
      env.send_group(it, 0);
    end
    env.upd_ready_pct = 100;
    env.drain(5000);
    // Every record is checked; the floor only catches a run that checks too few
    env.finish(120);
  end

endmodule

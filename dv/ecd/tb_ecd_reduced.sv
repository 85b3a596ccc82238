// Reduced build: the notch delays are ignored and the notch flag stays clear
module tb_ecd_reduced;

  tb_ecd_env #(.WATCHDOG(200000)) env ();

  int seq[32];

  initial begin
    env.test_name = "ecd_reduced";
    if (env.CFG.notch_en) begin
      $display("FAIL ecd_reduced: built without BG_BUILD_REDUCED");
      $fatal(1, "wrong build");
    end
    env.start(6);
    env.set_weights(1, 8);
    env.upd_ready_pct = 80;
    env.notch.phase_delay0 = 1234;
    env.notch.phase_delay1 = -4321;
    env.notch.group_delay0 = 70000;
    env.notch.group_delay1 = -50000;
    for (int s = 0; s < 32; s++) begin
      env.set_slot(s, $urandom_range(6), 1, $urandom_range(16), 4, 1000, int'($urandom_range(40000
                   )) - 20000);
    end
    for (int g = 0; g < 200; g++) begin
      tb_ecd_pkg::item_t it;
      int slot;
      slot = $urandom_range(31);
      it = env.make_item(
          slot,
          ++seq[slot],
          seq[slot] == 1,
          $urandom_range(
              9
          ) == 0,
          1.0e6,
          6.0 * tb_ecd_pkg::ecd_g_uniform() - 3.0,
          3.0e4
      );
      env.send_group(it, 5);
    end
    env.drain(5000);
    if (env.notch_flags != 0) begin
      $display("ERROR: notch flag set in the reduced build");
      env.errors++;
    end
    env.finish(200);
  end

endmodule

// Throughput: the groups of 32 slots back to back, then one group alone for the latency
module tb_ecd_burst;

  tb_ecd_env #(.WATCHDOG(100000)) env ();

  localparam int Latency = 83;
  localparam int Interval = 23;

  longint start_cycle;
  longint span;

  initial begin
    tb_ecd_pkg::item_t it;
    env.test_name = "ecd_burst";
    env.start(5);
    env.set_weights(3, 12);
    for (int s = 0; s < 32; s++) begin
      env.set_slot(s, 3, 1, 8, 8, 4000, 0);
    end
    // Latency of one group into an idle unit
    it = env.make_item(0, 1, 1, 0, 1.0e6, 0.0, 1.0e4);
    env.send_group(it, 0);
    env.drain(1000);
    if (env.upd_cycle[0] - env.last_beat_cycle != Latency) begin
      $display("ERROR: latency %0d cycles, specified %0d", env.upd_cycle[0] - env.last_beat_cycle,
               Latency);
      env.errors++;
    end
    // 32 groups that end together, sent as fast as the unit takes them
    env.upd_cycle.delete();
    for (int s = 0; s < 32; s++) begin
      it = env.make_item(s, 2, 1, 0, 1.0e6, 0.5, 1.0e4);
      env.send_group(it, 0);
      if (s == 0) start_cycle = env.first_beat_cycle;
    end
    env.drain(5000);
    span = env.upd_cycle[31] - start_cycle;
    $display("32 groups: first beat to last update %0d cycles", span);
    if (span > 32 * Interval + Latency + 16) begin
      $display("ERROR: 32 groups took %0d cycles, limit %0d", span, 32 * Interval + Latency + 16);
      env.errors++;
    end
    for (int s = 1; s < 32; s++) begin
      if (env.upd_cycle[s] - env.upd_cycle[s-1] > Interval) begin
        $display("ERROR: updates %0d and %0d are %0d cycles apart", s - 1, s,
                 env.upd_cycle[s] - env.upd_cycle[s-1]);
        env.errors++;
      end
    end
    env.finish(33);
  end

endmodule

// Notch correction: the envelope is moved by the loop-weighted group delay, the carrier TOA is
// not, and the notch flag follows the delays; the reduced build ignores the delays
module tb_ecd_notch;

  tb_ecd_env #(.WATCHDOG(200000)) env ();

  localparam int Slot = 9;

  int ecd_plain;
  int ecd_notch;
  int ctoa_plain;
  int ctoa_notch;
  int seq;

  task automatic pair(int nw, int pd0, int pd1, int gd0, int gd1);
    tb_ecd_pkg::item_t it;
    longint lag;
    int expect_shift;
    int nw_used;
    // K 0: the record's ECD is this group's measurement
    env.set_slot(Slot, 0, 0, nw, 0, 0, 0);
    it = env.make_item(Slot, seq++, 1, 0, 1.0e7, 0.5, 0.0);
    env.notch = '0;
    env.send_group(it, 0);
    env.drain(2000);
    ecd_plain  = env.rec_ecd(Slot);
    ctoa_plain = int'($signed(env.last_rec[Slot][159:128]));
    if (env.rec_flag(Slot, 4)) begin
      $display("ERROR: notch flag without delays");
      env.errors++;
    end
    env.notch.phase_delay0 = pd0;
    env.notch.phase_delay1 = pd1;
    env.notch.group_delay0 = gd0;
    env.notch.group_delay1 = gd1;
    it.hdr.seq = 16'(seq++);
    env.send_group(it, 0);
    env.drain(2000);
    ecd_notch = env.rec_ecd(Slot);
    ctoa_notch = int'($signed(env.last_rec[Slot][159:128]));
    nw_used = (nw > 16) ? 16 : nw;
    lag = env.CFG.notch_en ? (longint'(nw_used) * gd0 + longint'(16 - nw_used) * gd1) / 16 : 0;
    expect_shift = int'(-lag * 4000 / 65536);
    if (ctoa_notch != ctoa_plain) begin
      $display("ERROR: carrier TOA moved by the notch: %0d -> %0d", ctoa_plain, ctoa_notch);
      env.errors++;
    end
    if (ecd_notch - ecd_plain > expect_shift + 2 || ecd_notch - ecd_plain < expect_shift - 2) begin
      $display("ERROR: NW %0d: ECD moved by %0d, expected %0d", nw, ecd_notch - ecd_plain,
               expect_shift);
      env.errors++;
    end
    if (env.rec_flag(Slot, 4) != env.CFG.notch_en) begin
      $display("ERROR: notch flag %0d with notch_en %0d", env.rec_flag(Slot, 4), env.CFG.notch_en);
      env.errors++;
    end
    env.notch = '0;
  endtask

  initial begin
    env.test_name = "ecd_notch";
    env.start(3);
    env.set_weights(1, 8);
    seq = 0;
    // Loop 0 only, loop 1 only, equal, and a weight above 16 acting as 16
    pair(16, 1000, -2000, 30000, 5000);
    pair(0, 1000, -2000, 30000, 5000);
    pair(8, 1000, -2000, 30000, 5000);
    pair(24, -7000, 0, 9000, 0);
    pair(5, 0, 0, -20000, 40000);
    // A phase delay alone counts as active but leaves the envelope where it is
    pair(8, 6553, 6553, 0, 0);
    env.finish(12);
  end

endmodule

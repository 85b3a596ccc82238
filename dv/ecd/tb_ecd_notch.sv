// Notch correction: the ECD and the envelope TOA move by the notch share of the loop-weighted
// group delay, the carrier TOA does not, and the notch flag follows the delays; the reduced build
// ignores the delays
module tb_ecd_notch;

  tb_ecd_env #(.WATCHDOG(400000)) env ();

  localparam int Slot = 9;

  int ecd_plain;
  int ecd_notch;
  int ctoa_plain;
  int ctoa_notch;
  int etoa_plain;
  int etoa_notch;
  int seq;

  task automatic pair(int nw, int share, int pd0, int pd1, int gd0, int gd1);
    tb_ecd_pkg::item_t it;
    longint weighted;
    longint correction;
    longint period;
    int expect_ecd;
    int expect_etoa;
    int nw_used;
    // K 0: the record's ECD is this group's measurement
    env.set_slot(Slot, 0, 0, nw, 0, 0, 0);
    env.write_cfg(Slot, 14, (share & 32'h7F) << 25);
    it = env.make_item(Slot, seq++, 1, 0, 1.0e7, 0.5, 0.0);
    env.notch = '0;
    env.send_group(it, 0);
    env.drain(2000);
    ecd_plain  = env.rec_ecd(Slot);
    ctoa_plain = int'($signed(env.last_rec[Slot][159:128]));
    etoa_plain = int'($signed(env.last_rec[Slot][191:160]));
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
    etoa_notch = int'($signed(env.last_rec[Slot][191:160]));

    // Share in 1/32 of the weighted delay, both in 2^-16 samples
    nw_used = (nw > 16) ? 16 : nw;
    weighted = longint'(nw_used) * gd0 + longint'(16 - nw_used) * gd1;
    correction = env.CFG.notch_en ? (longint'(share) * weighted) >>> 9 : 0;
    period = (longint'(env.glb_set.div) * longint'(env.inc)) >>> 16;
    expect_ecd = int'(-correction * 4000 / 65536);
    expect_etoa = int'(-correction * period / 64'sd16777216);
    if (ctoa_notch != ctoa_plain) begin
      $display("ERROR: carrier TOA moved by the notch: %0d -> %0d", ctoa_plain, ctoa_notch);
      env.errors++;
    end
    if (ecd_notch - ecd_plain > expect_ecd + 2 || ecd_notch - ecd_plain < expect_ecd - 2) begin
      $display("ERROR: NW %0d NS %0d: ECD moved by %0d, expected %0d", nw, share,
               ecd_notch - ecd_plain, expect_ecd);
      env.errors++;
    end
    if (etoa_notch - etoa_plain > expect_etoa + 2 || etoa_notch - etoa_plain < expect_etoa - 2) begin
      $display("ERROR: NW %0d NS %0d: envelope TOA moved by %0d, expected %0d", nw, share,
               etoa_notch - etoa_plain, expect_etoa);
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
    // The whole weighted delay: loop 0 only, loop 1 only, equal, and a weight above 16 acting as 16
    pair(16, 32, 1000, -2000, 30000, 5000);
    pair(0, 32, 1000, -2000, 30000, 5000);
    pair(8, 32, 1000, -2000, 30000, 5000);
    pair(24, 32, -7000, 0, 9000, 0);
    pair(5, 32, 0, 0, -20000, 40000);
    // Shares: none, a small one, the extremes and an odd weight
    pair(8, 0, 1000, -2000, 600000, 600000);
    pair(8, 7, 1000, -2000, 607784, 607784);
    pair(16, -64, 0, 0, 30000, 5000);
    pair(0, 63, 0, 0, 30000, 5000);
    pair(5, -11, 0, 0, -20000, 40000);
    pair(11, 21, 0, 0, 123457, -65537);
    // A phase delay alone counts as active but leaves the envelope where it is
    pair(8, 32, 6553, 6553, 0, 0);
    pair(8, 7, 6553, 6553, 0, 0);
    env.finish(26);
  end

endmodule

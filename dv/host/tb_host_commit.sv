// Commit protocol test of bg_host with a model scheduler and a model template RAM: shadow words,
// pending commits, refusals (the start-lead review case included), the broadcast, template access
// with enabled slots refused, and slot status from group records
`timescale 1ns / 1ps

module tb_host_commit;

  localparam string TestName = "host_commit";
  localparam bg_pkg::bg_cfg_t TbCfg = bg_pkg::BG_CFG_DEFAULT;
  localparam longint unsigned WatchdogCycles = 600_000;
  localparam int unsigned Slots = 32;

  `include "tb_host_common.svh"

  // Software accesses that race with commits wait for the scheduler and the other way round
  semaphore lock = new(1);

  // Sample ticks
  logic [63:0] tick_n = 64'h0000_0123_4567_0000;
  logic [63:0] last_tick_n = '0;
  bit ticks_on = 1'b1;
  int tick_period = 40;

  always @(posedge clk) begin
    if (tick_valid) last_tick_n <= tick.n;
  end

  initial begin
    forever begin
      @(posedge clk);
      tick_valid <= 1'b0;
      if (rst_n && ticks_on && (cycle % longint'(tick_period)) == 0) begin
        tick_n = tick_n + 1;
        tick.n <= tick_n;
        tick_valid <= 1'b1;
      end
    end
  end

  // Model scheduler: grants pending slots, checks the broadcast and the answer
  bit sched_on = 1'b1;
  int grants_done = 0;
  int accepted_count = 0;
  int refused_count = 0;
  int stray_grants = 0;
  int reset_during_commit = 0;
  int cfgbc_stall_pct = 30;
  int commit_stall_pct = 30;

  task automatic run_grant(input int slot);
    logic [63:0] n_at_grant;
    logic [31:0] beats[$];
    logic [31:0] exts[$];
    int exp_result;
    grant.slot <= 5'(slot);
    grant.enabled <= slot_enabled[slot];
    grant_valid <= 1'b1;
    do @(posedge clk); while (!(grant_valid && grant_ready));
    n_at_grant = last_tick_n;
    grant_valid <= 1'b0;
    grant <= bg_grant_t'($urandom);
    // Collect beats until the answer
    forever begin
      cfgbc_ready  <= ($urandom_range(0, 99) >= cfgbc_stall_pct);
      commit_ready <= ($urandom_range(0, 99) >= commit_stall_pct);
      @(posedge clk);
      if (!rst_n) begin
        // A reset abandons the commit; the block forgets it
        grant_valid  <= 1'b0;
        cfgbc_ready  <= 1'b1;
        commit_ready <= 1'b1;
        reset_during_commit++;
        return;
      end
      if (cfgbc_valid && cfgbc_ready) begin
        if (cfgbc.slot != 5'(slot))
          fail($sformatf("beat for slot %0d during slot %0d", cfgbc.slot, slot));
        if (cfgbc.word != 4'(beats.size())) fail("beat out of order");
        if (cfgbc.last != (beats.size() == 15)) fail("last flag");
        beats.push_back(cfgbc.data);
        exts.push_back(cfgbc.ext);
      end
      if (commit_valid && commit_ready) break;
    end
    cfgbc_ready  <= 1'b1;
    commit_ready <= 1'b1;
    exp_result = hm_commit(slot, longint'(n_at_grant));
    if (commit.slot != 5'(slot)) fail("answer for the wrong slot");
    if (exp_result == 1) begin
      accepted_count++;
      if (!commit.accepted) fail($sformatf("slot %0d commit refused, expected accepted", slot));
      if (beats.size() != 16) fail($sformatf("slot %0d: %0d beats", slot, beats.size()));
      foreach (beats[w]) begin
        if (exts[w] != 32'(hm_weight2(slot))) begin
          fail($sformatf("slot %0d beat %0d: ext 0x%08h, expected WEIGHT2 0x%08h", slot, w, exts[w],
                         hm_weight2(slot)));
        end
        if (beats[w] != 32'(hm_shadow(slot, w))) begin
          fail($sformatf(
               "slot %0d word %0d: 0x%08h, expected 0x%08h", slot, w, beats[w], hm_shadow(slot, w)
               ));
        end
      end
    end else begin
      if (exp_result == 0) refused_count++;
      else stray_grants++;
      if (commit.accepted)
        fail($sformatf("slot %0d commit accepted, expected %0d", slot, exp_result));
      if (beats.size() != 0) fail("beats for a refused commit");
    end
    grants_done++;
  endtask

  initial begin
    @(posedge clk);
    wait (rst_n);
    forever begin
      int slot;
      repeat ($urandom_range(1, 30)) @(posedge clk);
      if (!sched_on) continue;
      lock.get(1);
      @(posedge clk);
      if (commit_pending != 0 || $urandom_range(0, 9) == 0) begin
        do
        slot = $urandom_range(0, Slots - 1);
        while (commit_pending != 0 && !commit_pending[slot] && $urandom_range(
            0, 9
        ) != 0);
        run_grant(slot);
      end
      lock.put(1);
    end
  end

  // Model template RAM of the correlator
  logic [31:0] tpl_mem[Slots*64];
  logic [31:0] tpl_exp[Slots*64];
  int tpl_reads_waiting = 0;

  initial begin
    foreach (tpl_mem[i]) tpl_mem[i] = 32'($urandom);
    foreach (tpl_exp[i]) tpl_exp[i] = tpl_mem[i];
  end

  initial begin
    forever begin
      tpl_req_ready <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (tpl_req_valid && tpl_req_ready) begin
        int index;
        index = int'(tpl_req.slot) * 64 + int'(tpl_req.tap);
        if (tpl_req.write) begin
          tpl_mem[index] = tpl_req.data;
        end else begin
          tpl_req_ready <= 1'b0;
          repeat ($urandom_range(0, 4)) @(posedge clk);
          tpl_rsp.data  <= tpl_mem[index];
          tpl_rsp_valid <= 1'b1;
          @(posedge clk);
          tpl_rsp_valid <= 1'b0;
          tpl_rsp <= bg_tpl_rsp_t'($urandom);
        end
      end
    end
  end

  function automatic logic [15:0] sat16(logic [15:0] v);
    return (v == 16'h8000) ? 16'h8001 : v;
  endfunction

  task automatic template_write(input int slot, input int tap, input logic [31:0] data);
    logic [1:0] resp;
    bit enabled;
    lock.get(1);
    enabled = hm_enabled() >> slot & 1;
    axil_write(16'h4000 + 16'(256 * slot + 4 * tap), data, 4'hF, resp);
    lock.put(1);
    if (enabled) begin
      if (resp != 2'b10) fail($sformatf("template write to enabled slot %0d not refused", slot));
    end else begin
      if (resp != 2'b00) fail($sformatf("template write to slot %0d refused", slot));
      tpl_exp[slot*64+tap] = {sat16(data[31:16]), sat16(data[15:0])};
    end
  endtask

  task automatic template_check(input int slot, input int tap);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(16'h4000 + 16'(256 * slot + 4 * tap), data, resp);
    if (resp != 2'b00 || data != tpl_exp[slot*64+tap]) begin
      fail($sformatf(
           "template [%0d][%0d] read 0x%08h resp %0d, expected 0x%08h",
           slot,
           tap,
           data,
           resp,
           tpl_exp[slot*64+tap]
           ));
    end
    if (tpl_mem[slot*64+tap] != tpl_exp[slot*64+tap]) fail("template RAM holds the wrong word");
  endtask

  // Shadow settings
  function automatic logic [31:0] legal_word(int word, logic [63:0] start, bit enable, bit restart);
    int pulses;
    int spacing;
    unique case (word)
      0: return {11'b0, 5'($urandom_range(1, 16)), 8'($urandom), 5'b0, 1'b0, restart, enable};
      1: return start[31:0];
      2: return start[63:32];
      4: return {8'($urandom), 24'($urandom_range(16 * 65535 + 2000, 24'hFF_FFFF))};
      6: return {16'($urandom), 16'(4 * $urandom_range(80, 16383))};
      8: return {17'($urandom), 7'($urandom_range(0, 64)), 8'($urandom)};
      default: return $urandom;
    endcase
  endfunction

  task automatic locked_write(input logic [15:0] addr, input logic [31:0] data);
    lock.get(1);
    check_write(addr, data);
    lock.put(1);
  endtask

  task automatic locked_read(input logic [15:0] addr);
    lock.get(1);
    check_read(addr);
    lock.put(1);
  endtask

  task automatic write_slot(input int slot, input logic [31:0] words[16]);
    for (int w = 0; w < 16; w++) locked_write(16'h1000 + 16'(64 * slot + 4 * w), words[w]);
    locked_write(16'h3000 + 16'(4 * slot), $urandom);
  endtask

  task automatic wait_commits_done();
    int guard;
    guard = 0;
    while (hm_pending() != 0 || commit_pending != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("commit never answered");
        break;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  // One directed commit of slot s with the given words; returns after its answer
  task automatic directed_commit(input int slot, input logic [31:0] words[16]);
    write_slot(slot, words);
    locked_write(16'h1800, 32'(1) << slot);
    wait_commits_done();
    locked_read(16'h1804);
    locked_read(16'h0218);
    locked_read(16'h0200);
  endtask

  // Group record with random contents
  task automatic send_group_record(input int slot, input bit lock_flag, input bit slip_flag);
    bg_rec_t r;
    r = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r[7:0] = 8'h01;
    r[12:8] = 5'(slot);
    r[32] = lock_flag;
    r[33] = slip_flag;
    rec <= r;
    rec_valid <= 1'b1;
    @(posedge clk);
    rec_valid <= 1'b0;
    hm_group_record(slot, int'(lock_flag), int'(slip_flag), int'(r[31:16]), int'(r[215:208]),
                    int'(r[239:224]), int'(r[207:192]), int'(r[159:128]), int'(r[191:160]),
                    int'(r[95:64]));
  endtask

  initial begin
    logic [31:0] words [16];
    logic [63:0] start;
    logic [31:0] data;

    do_reset(8);
    repeat (3) @(posedge clk);
    locked_write(16'h0204, 32'h7FF);

    // Shadow words of every slot, then read back while commits may run
    for (int s = 0; s < Slots; s++) begin
      for (int w = 0; w < 16; w++) words[w] = $urandom;
      write_slot(s, words);
    end
    for (int k = 0; k < 200; k++) begin
      check_read(16'h1000 + 16'(4 * $urandom_range(0, Slots * 16 - 1)));
    end

    // Templates of disabled slots, with the most negative value among them
    for (int k = 0; k < 100; k++) begin
      logic [31:0] d;
      d = $urandom;
      if ($urandom_range(0, 3) == 0) d[15:0] = 16'h8000;
      if ($urandom_range(0, 3) == 0) d[31:16] = 16'h8000;
      template_write($urandom_range(0, Slots - 1), $urandom_range(0, 63), d);
    end
    for (int k = 0; k < 100; k++)
    template_check($urandom_range(0, Slots - 1), $urandom_range(0, 63));

    // Review case: enabling commits with the start in the past, too close or too far ahead
    ticks_on = 1'b0;
    repeat (50) @(posedge clk);
    for (int w = 0; w < 16; w++) words[w] = legal_word(w, 0, 1'b1, 1'b0);
    start = last_tick_n - 64'd5;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    start = last_tick_n + 64'd2000 - 64'd1;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    start = last_tick_n + 64'd1073741825;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    start = last_tick_n + 64'h8000_0000_0000_0000;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    if ((hm_enabled() >> 3) & 1) fail("model enabled slot 3 with an illegal start");
    if (refused_count != 4) fail($sformatf("%0d refusals of illegal starts", refused_count));
    // Exactly START_LEAD ahead and exactly 2^30 ahead are accepted
    start = last_tick_n + 64'd2000;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    start = last_tick_n + 64'd1073741824;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(4, words);
    // A programmed lead
    locked_write(16'h0034, 32'd12345);
    start = last_tick_n + 64'd12344;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(5, words);
    start = last_tick_n + 64'd12345;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(5, words);
    locked_write(16'h0034, 32'd2000);
    // Enabled slot: a plain commit is not checked for its start, a restart is
    start = last_tick_n - 64'd100;
    words[1] = start[31:0];
    words[2] = start[63:32];
    directed_commit(3, words);
    words[0][1] = 1'b1;
    directed_commit(3, words);
    words[0][1] = 1'b0;
    // Limits on pulses, spacing, GRI and taps
    begin
      logic [31:0] base[16];
      for (int w = 0; w < 16; w++) base[w] = legal_word(w, 0, 1'b0, 1'b0);
      base[0][20:16] = 5'd0;
      directed_commit(7, base);
      base[0][20:16] = 5'd17;
      directed_commit(7, base);
      base[0][20:16] = 5'd16;
      base[6][15:0]  = 16'd319;
      directed_commit(7, base);
      base[6][15:0] = 16'd320;
      base[4][23:0] = 24'(15 * 320 + 2000 - 1);
      directed_commit(7, base);
      base[4][23:0] = 24'(15 * 320 + 2000);
      directed_commit(7, base);
      base[8][14:8] = 7'd65;
      directed_commit(7, base);
      base[8][14:8] = 7'd64;
      directed_commit(7, base);
      base[8][14:8]  = 7'd0;
      base[0][20:16] = 5'd1;
      base[6][15:0]  = 16'hFFFC;
      base[4][23:0]  = 24'd2000;
      directed_commit(7, base);
    end
    // Disabling an enabled slot
    for (int w = 0; w < 16; w++) words[w] = legal_word(w, 0, 1'b0, 1'b0);
    directed_commit(4, words);
    for (int a = 16'h0200; a <= 16'h021C; a += 4) locked_read(16'(a));
    ticks_on = 1'b1;

    // Template writes to an enabled slot are refused and leave the template alone
    for (int k = 0; k < 40; k++) begin
      int s;
      s = ($urandom_range(0, 1)) ? 3 : $urandom_range(0, Slots - 1);
      template_write(s, $urandom_range(0, 63), $urandom);
      template_check(s, $urandom_range(0, 63));
    end

    // Random traffic: shadow writes, commit requests, reads, templates and records
    tick_period = 37;
    for (int k = 0; k < 4000; k++) begin
      int s;
      int choice;
      s = $urandom_range(0, Slots - 1);
      choice = $urandom_range(0, 99);
      if (choice < 35) begin
        int w;
        logic [31:0] d;
        w = $urandom_range(0, 15);
        if ($urandom_range(0, 1)) begin
          start = last_tick_n + 64'($urandom_range(1900, 2300));
          d = legal_word(w, start, $urandom_range(0, 3) != 0, $urandom_range(0, 5) == 0);
        end else begin
          d = $urandom;
        end
        locked_write(16'h1000 + 16'(64 * s + 4 * w), d);
      end else if (choice < 44) begin
        // E channel weight, refused like the shadow words while pending
        locked_write(16'h3000 + 16'(4 * s), $urandom);
        if ($urandom_range(0, 1)) check_read(16'h3000 + 16'(4 * s));
      end else if (choice < 50) begin
        locked_write(16'h1800, $urandom & $urandom);
      end else if (choice < 65) begin
        check_read(16'h1000 + 16'(64 * s + 4 * $urandom_range(0, 15)));
      end else if (choice < 75) begin
        locked_read(16'h1800 + 16'(4 * $urandom_range(0, 1)));
        locked_read(16'h0218);
      end else if (choice < 82) begin
        template_write(s, $urandom_range(0, 63), $urandom);
      end else if (choice < 88) begin
        template_check(s, $urandom_range(0, 63));
      end else if (choice < 94) begin
        send_group_record(s, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
        repeat (3) @(posedge clk);
        for (int w = 0; w < 8; w++) locked_read(16'h2000 + 16'(32 * s + 4 * w));
      end else if (choice < 97) begin
        locked_write(16'h020C, $urandom);
        locked_write(16'h0214, $urandom);
        locked_read(16'h0200);
        locked_read(16'h0208);
        locked_read(16'h0210);
        locked_read(16'h021C);
      end else begin
        locked_write(16'h0208 + 16'(8 * $urandom_range(0, 2)), $urandom);
        locked_write(16'h0200, $urandom);
      end
      if (k % 500 == 499) begin
        cfgbc_stall_pct  = $urandom_range(0, 80);
        commit_stall_pct = $urandom_range(0, 80);
      end
    end
    wait_commits_done();

    // Reset in the middle of a broadcast: nothing is enabled or pending afterwards, the shadow
    // words stay, and the next commit works
    for (int w = 0; w < 16; w++) words[w] = legal_word(w, 0, 1'b0, 1'b0);
    write_slot(9, words);
    cfgbc_stall_pct = 60;
    locked_write(16'h1800, 32'(1) << 9);
    do @(posedge clk); while (!(cfgbc_valid && cfgbc.word == 4'd5));
    rst_n <= 1'b0;
    @(posedge clk);
    if (cfgbc_valid || commit_valid || grant_ready) fail("commit outputs in reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    hm_reset();
    @(posedge clk);
    if (reset_during_commit != 1) fail("reset did not meet the broadcast");
    locked_write(16'h0204, 32'h7FF);
    for (int a = 16'h0200; a <= 16'h021C; a += 4) locked_read(16'(a));
    locked_read(16'h1800);
    locked_read(16'h1804);
    for (int w = 0; w < 16; w++) check_read(16'h1000 + 16'(64 * 9 + 4 * w));
    start = last_tick_n + 64'd5000;
    for (int w = 0; w < 16; w++) words[w] = legal_word(w, start, 1'b1, 1'b0);
    directed_commit(9, words);
    if (!slot_enabled[9]) fail("slot 9 not enabled after reset and commit");
    wait_commits_done();
    sched_on = 1'b0;
    repeat (40) @(posedge clk);
    for (int a = 16'h0200; a <= 16'h021C; a += 4) check_read(16'(a));
    check_read(16'h1800);
    check_read(16'h1804);
    for (int s = 0; s < Slots; s++) begin
      for (int w = 0; w < 6; w++) check_read(16'h2000 + 16'(32 * s + 4 * w));
    end
    repeat (3) @(posedge clk);
    if (irq_o != ((hm_irq_status() & hm_irq_enable()) != 0)) fail("irq_o");
    if (slot_enabled != 32'(hm_enabled())) fail("enabled slots differ from the model");
    $display("%s: %0d grants, %0d accepted, %0d refused, %0d without a pending commit", TestName,
             grants_done, accepted_count, refused_count, stray_grants);
    if (accepted_count < 50 || refused_count < 50) fail("too few commits of each outcome");
    finish_test();
  end

endmodule

// Acquisition registers, the settings and status ports, PPS skip and acquisition interrupts, and
// every handoff outcome of bg_host: host refusals, refusal by the acquisition unit, the handoff's
// commit, and a handoff meeting shadow writes, commit requests, a second handoff and a reset
`timescale 1ns / 1ps

module tb_host_acq #(
    parameter bit REDUCED = 1'b0
);

  localparam string TestName = REDUCED ? "host_acq_reduced" : "host_acq";
  localparam bg_pkg::bg_cfg_t TbCfg = REDUCED ? bg_pkg::BG_CFG_REDUCED : bg_pkg::BG_CFG_DEFAULT;
  localparam longint unsigned WatchdogCycles = 400_000;

  `include "tb_host_common.svh"

  localparam logic [15:0] AddrAcqCtrl = 16'h0400;
  localparam logic [15:0] AddrHandoff = 16'h0520;
  localparam logic [15:0] AddrHandoffLead = 16'h0524;
  localparam logic [15:0] AddrHandoffStatus = 16'h0528;
  localparam logic [15:0] AddrCommit = 16'h1800;
  localparam logic [15:0] AddrEnabled = 16'h1804;
  localparam logic [15:0] AddrIrqStatus = 16'h0200;

  function automatic logic [15:0] shadow_addr(int slot, int word);
    return 16'h1000 + 16'(64 * slot) + 16'(4 * word);
  endfunction

  // Acquisition strobes: each write with a bit set gives exactly one cycle on its strobe
  int start_seen = 0;
  int stop_seen = 0;
  int rearm_seen = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      start_seen += int'(acq_cfg.start);
      stop_seen += int'(acq_cfg.stop);
      rearm_seen += int'(acq_cfg.rearm);
    end
  end

  // Settings port against the registers, as the acquisition register table maps them
  task automatic check_acq_cfg();
    int v;
    int r;
    bg_acq_mode_e mode;
    r = hm_read(16'h400, v);
    mode = (v[9:8] == 2'd3) ? BG_ACQ_SUM4 : bg_acq_mode_e'(v[9:8]);
    if (acq_cfg.mode != mode)
      fail($sformatf("acq mode %0d for taps field %0d", acq_cfg.mode, v[9:8]));
    r = hm_read(16'h404, v);
    if (acq_cfg.gri != 24'(v)) fail("acq gri");
    r = hm_read(16'h408, v);
    if (acq_cfg.gri_frac != 32'(v)) fail("acq gri_frac");
    r = hm_read(16'h40C, v);
    if (acq_cfg.folds != 7'(v)) fail("acq folds");
    r = hm_read(16'h410, v);
    if (acq_cfg.code_ma != v[15:0] || acq_cfg.code_mb != v[31:16]) fail("acq master codes");
    r = hm_read(16'h414, v);
    if (acq_cfg.code_sa != v[15:0] || acq_cfg.code_sb != v[31:16]) fail("acq secondary codes");
    r = hm_read(16'h41C, v);
    if (acq_cfg.pulses != v[4:0] || acq_cfg.spacing != v[31:16]) fail("acq pulses and spacing");
    for (int j = 0; j < 16; j++) begin
      r = hm_read(16'h440 + 16'(4 * j), v);
      if (acq_cfg.taps[j] != 32'(v)) fail($sformatf("acq tap %0d", j));
    end
    if (acq_cfg.start || acq_cfg.stop || acq_cfg.rearm) fail("acquisition strobe held high");
  endtask

  task automatic sweep_acq();
    for (int a = 16'h400; a < 16'h600; a += 4) check_read(16'(a));
  endtask

  // Random acquisition status and peak table
  task automatic random_acq_stat();
    bg_acq_stat_t s;
    s = '0;
    s.busy = 1'($urandom);
    s.done = 1'($urandom);
    s.err_depth = 1'($urandom);
    s.pass = 16'($urandom);
    s.peak_pass = 16'($urandom);
    s.peak_gri = 24'($urandom);
    s.peak_gri_frac = $urandom;
    s.peak_origin = {$urandom, $urandom};
    for (int i = 0; i < BG_PEAKS; i++) begin
      s.peaks[i].valid = 1'($urandom);
      s.peaks[i].code_set = 1'($urandom);
      s.peaks[i].offset = 18'($urandom);
      s.peaks[i].energy = {$urandom, $urandom};
    end
    acq_stat <= s;
    @(posedge clk);
    hm_acq_status(int'(s.busy), int'(s.done), int'(s.err_depth), int'(s.pass));
    hm_acq_table(int'(s.peak_pass), int'(s.peak_gri), int'(s.peak_gri_frac),
                 longint'(s.peak_origin));
    for (int i = 0; i < BG_PEAKS; i++) begin
      hm_acq_peak(i, int'(s.peaks[i].valid), int'(s.peaks[i].code_set), int'(s.peaks[i].offset),
                  longint'(s.peaks[i].energy));
    end
  endtask

  // A legal slot setting: 8 pulses 1,000 samples apart, GRI 100,000, 16 taps. Every word is
  // written, because the shadow RAM is not cleared by reset.
  task automatic configure_slot(int slot);
    check_write(shadow_addr(slot, 0), 32'h0008_0000 | (32'(slot) << 8));
    for (int w = 1; w < 4; w++) check_write(shadow_addr(slot, w), $urandom);
    check_write(shadow_addr(slot, 7), $urandom);
    check_write(shadow_addr(slot, 4), 32'd100_000);
    check_write(shadow_addr(slot, 5), $urandom);
    check_write(shadow_addr(slot, 6), 32'd1000);
    check_write(shadow_addr(slot, 8), 32'h0000_1010);
    for (int w = 9; w < 16; w++) check_write(shadow_addr(slot, w), $urandom);
  endtask

  task automatic check_slot(int slot);
    for (int w = 0; w < 16; w++) check_read(shadow_addr(slot, w));
    check_slot_regs();
  endtask

  task automatic check_slot_regs();
    check_read(AddrCommit);
    check_read(AddrEnabled);
    check_read(AddrHandoffStatus);
    check_read(AddrIrqStatus);
  endtask

  // The unit's side of a handoff request: accepted after a random delay, fields as written
  task automatic take_request(int lag);
    int req;
    int lead;
    repeat (lag) @(posedge clk);
    hreq_ready <= 1'b1;
    do @(posedge clk); while (!(hreq_valid && hreq_ready));
    hreq_ready <= 1'b0;
    req = hm_handoff_request();
    void'(hm_read(16'h524, lead));
    if (hreq.pass != req[15:0] || hreq.peak != req[18:16] || hreq.slot != req[28:24]
        || hreq.lead != 24'(lead))
      fail($sformatf(
           "handoff request pass %0d peak %0d slot %0d lead %0d, written 0x%08h lead %0d",
           hreq.pass,
           hreq.peak,
           hreq.slot,
           hreq.lead,
           req,
           lead
           ));
  endtask

  task automatic answer(bit ok, longint start, int frac, int code, int lag);
    int wait_cycles;
    repeat (lag) @(posedge clk);
    hrsp_valid <= 1'b1;
    hrsp.slot <= hreq.slot;
    hrsp.ok <= ok;
    hrsp.start <= '{n: 64'(start), frac: 32'(frac)};
    hrsp.code_a <= code[15:0];
    hrsp.code_b <= code[31:16];
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!(hrsp_valid && hrsp_ready));
    if (wait_cycles > 2) fail($sformatf("handoff answer waited %0d cycles", wait_cycles));
    hrsp_valid <= 1'b0;
    hm_handoff_answer(int'(ok), start, frac, code);
  endtask

  // Busy ends once the shadow words are written and the commit is requested
  task automatic wait_handoff_idle();
    logic [31:0] st;
    int guard;
    guard = 0;
    do begin
      reg_read(AddrHandoffStatus, st);
      guard++;
    end while (st[0] && guard < 100);
    if (st[0]) fail("handoff stays busy");
  endtask

  // Grant a pending slot as the scheduler does and check the commit's answer against the model
  task automatic grant_slot(int slot, longint n);
    int exp;
    tick.n <= 64'(n);
    tick_valid <= 1'b1;
    @(posedge clk);
    tick_valid <= 1'b0;
    grant_valid <= 1'b1;
    grant.slot <= 5'(slot);
    grant.enabled <= slot_enabled[slot];
    do @(posedge clk); while (!(grant_valid && grant_ready));
    grant_valid <= 1'b0;
    do @(posedge clk); while (!(commit_valid && commit_ready));
    exp = hm_commit(slot, n);
    if (commit.slot != 5'(slot) || int'(commit.accepted) != (exp == 1))
      fail($sformatf("commit of slot %0d answered %0d, model %0d", slot, commit.accepted, exp));
  endtask

  // Broadcast beats of the slot must carry the shadow as the model holds it
  int bc_errors = 0;
  int bc_beats = 0;
  always @(posedge clk) begin
    if (rst_n && cfgbc_valid && cfgbc_ready) begin
      bc_beats++;
      if (cfgbc.data != 32'(hm_shadow(int'(cfgbc.slot), int'(cfgbc.word)))) begin
        bc_errors++;
        fail($sformatf(
             "broadcast slot %0d word %0d: 0x%08h, model 0x%08h",
             cfgbc.slot,
             cfgbc.word,
             cfgbc.data,
             hm_shadow(
                 int'(cfgbc.slot), int'(cfgbc.word)
             )
             ));
      end
    end
  end

  int refused_seen = 0;
  int committed_seen = 0;

  initial begin
    logic [1:0] resp;
    logic [31:0] data;
    longint n;

    // A write to the block in the first cycle after reset
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= AddrHandoffLead;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'd3000;
    s_axil_wstrb   <= 4'hF;
    repeat (5) @(posedge clk);
    if (s_axil_awready || s_axil_wready || hrsp_ready) fail("ready during reset");
    rst_n <= 1'b1;
    hm_reset();
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready)) fail("write not accepted in the first cycle");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    if (s_axil_bresp != 2'(hm_write(AddrHandoffLead, 32'd3000, 4'hF))) fail("first write response");
    @(posedge clk);
    s_axil_bready <= 1'b0;
    check_read(AddrHandoffLead);

    // Register map of the block, reset values and random data
    sweep_acq();
    check_acq_cfg();
    repeat (3) begin
      for (int a = 16'h400; a < 16'h600; a += 4) begin
        if (16'(a) != AddrHandoff && 16'(a) != AddrAcqCtrl) check_write(16'(a), $urandom);
      end
      random_acq_stat();
      sweep_acq();
      check_acq_cfg();
    end

    // START, STOP and REARM: one strobe per set bit, the template length stays
    for (int k = 0; k < 8; k++) begin
      int s0, s1, s2;
      s0   = start_seen;
      s1   = stop_seen;
      s2   = rearm_seen;
      data = {$urandom} & 32'hFFFF_FCF8 | 32'(k) | (32'($urandom_range(0, 3)) << 8);
      check_write(AddrAcqCtrl, data);
      repeat (3) @(posedge clk);
      if (start_seen - s0 != int'(data[0]) || stop_seen - s1 != int'(data[1])
          || rearm_seen - s2 != int'(data[2]))
        fail($sformatf(
             "ACQ_CTRL 0x%08h gave %0d, %0d, %0d strobes",
             data,
             start_seen - s0,
             stop_seen - s1,
             rearm_seen - s2
             ));
      check_read(AddrAcqCtrl);
      check_acq_cfg();
    end

    // Interrupt causes of the acquisition unit and the PPS skip, and the skip counter
    check_write(16'h0204, 32'h1FFF);
    check_write(AddrIrqStatus, 32'h1FFF);
    check_read(AddrIrqStatus);
    acq_stat.done_evt <= 1'b1;
    @(posedge clk);
    acq_stat.done_evt <= 1'b0;
    hm_acq_event(1, 0);
    check_read(AddrIrqStatus);
    acq_stat.refused_evt <= 1'b1;
    @(posedge clk);
    acq_stat.refused_evt <= 1'b0;
    hm_acq_event(0, 1);
    check_read(AddrIrqStatus);
    repeat (3) begin
      int count;
      count = $urandom_range(1, 5);
      repeat (count) begin
        tbase_err.pps_skip <= 1'b1;
        @(posedge clk);
        tbase_err.pps_skip <= 1'b0;
        @(posedge clk);
        hm_pps_skip(1);
      end
      check_read(16'h0160);
      check_read(AddrIrqStatus);
      check_write(AddrIrqStatus, 32'h0000_0820);
      check_read(AddrIrqStatus);
    end
    check_write(16'h0160, 32'h0);
    check_read(16'h0160);
    check_write(AddrIrqStatus, 32'h1FFF);

    // Word 15 keeps its canceller fields only in a build with the canceller
    check_write(shadow_addr(30, 15), 32'hFFFF_FFFF);
    check_read(shadow_addr(30, 15));
    check_write(16'h0038, 32'hFFFF_FFFF);
    check_read(16'h0038);
    if (glb.cancel_en != CFG.cancel_en || glb.xrate_guard != 16'hFFFF) fail("glb XRATE_CTRL");
    check_write(16'h0038, 32'h0);

    // Handoff to a slot with no shadow written: refused by the host, nothing sent
    check_write(AddrHandoff, 32'h0300_0005);
    repeat (5) @(posedge clk);
    if (hreq_valid) fail("request sent for a refused handoff");
    check_slot_regs();
    refused_seen++;

    // Accepted handoff: start, code and enable land in the shadow and the commit follows
    configure_slot(3);
    check_write(AddrIrqStatus, 32'h1FFF);
    n = 64'd1_000_000;
    check_write(AddrHandoff, 32'h0325_1234);
    fork
      take_request($urandom_range(0, 6));
    join
    check_read(AddrHandoffStatus);
    answer(1'b1, n + 5000, int'($urandom), int'($urandom), $urandom_range(0, 6));
    // With the shadow RAM free the pending bit is set at the eighth edge after the answer. A
    // value read just after an edge is the one registered at the edge before.
    begin
      int edges;
      edges = 0;
      while (!commit_pending[3] && edges < 20) begin
        @(posedge clk);
        edges++;
      end
      if (edges - 1 != 8)
        fail($sformatf("handoff commit request set %0d edges after the answer", edges - 1));
    end
    wait_handoff_idle();
    check_slot(3);
    grant_slot(3, n);
    check_slot(3);
    committed_seen++;

    // Enabled slot: refused
    check_write(AddrHandoff, 32'h0300_0001);
    repeat (5) @(posedge clk);
    if (hreq_valid) fail("request sent for an enabled slot");
    check_slot(3);
    refused_seen++;

    // Refusal by the acquisition unit: shadow untouched, no commit
    configure_slot(7);
    check_write(AddrHandoff, 32'h0700_0002);
    take_request($urandom_range(0, 3));
    answer(1'b0, 0, 0, 0, $urandom_range(0, 3));
    wait_handoff_idle();
    check_slot(7);
    refused_seen++;

    // A software commit accepted first wins; the handoff is refused
    check_write(AddrCommit, 32'h0000_0080);
    check_write(AddrHandoff, 32'h0700_0003);
    repeat (5) @(posedge clk);
    if (hreq_valid) fail("request sent for a slot with a commit pending");
    check_slot(7);
    grant_slot(7, n);
    refused_seen++;

    // The handoff accepted first wins: shadow writes and commit requests of the slot are refused
    // while it runs, other slots are served, and a second handoff is refused
    configure_slot(9);
    configure_slot(10);
    check_write(AddrHandoff, 32'h0900_0004);
    take_request($urandom_range(0, 3));
    check_write(shadow_addr(9, 1), $urandom);
    check_write(shadow_addr(9, 7), $urandom);
    check_read(shadow_addr(9, 4));
    check_write(shadow_addr(10, 1), $urandom);
    check_write(AddrCommit, 32'h0000_0600);
    check_write(AddrCommit, 32'h0000_0200);
    check_write(AddrCommit, 32'h0000_0400);
    check_read(AddrCommit);
    check_write(AddrHandoff, 32'h0A00_0005);
    check_read(AddrHandoffStatus);
    if (hreq_valid) fail("second handoff sent while one is busy");
    answer(1'b1, n + 3000, int'($urandom), int'($urandom), $urandom_range(0, 3));
    wait_handoff_idle();
    check_slot(9);
    check_write(shadow_addr(9, 1), $urandom);
    check_write(AddrCommit, 32'h0000_0200);
    check_read(AddrCommit);
    grant_slot(9, n);
    grant_slot(10, n);
    check_slot(9);
    check_slot(10);
    refused_seen += 3;
    committed_seen++;

    // Handoff answer while the commit engine reads another slot's shadow
    configure_slot(12);
    configure_slot(13);
    check_write(AddrCommit, 32'h0000_2000);
    check_write(AddrHandoff, 32'h0C00_0006);
    take_request(0);
    fork
      answer(1'b1, n + 2500, int'($urandom), int'($urandom), 0);
      grant_slot(13, n);
    join
    wait_handoff_idle();
    check_slot(12);
    check_slot(13);
    grant_slot(12, n);
    check_slot(12);
    committed_seen++;

    // Reset while a handoff waits for its answer: everything returns to reset values
    configure_slot(20);
    check_write(AddrHandoff, 32'h1400_0007);
    take_request(0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    if (hreq_valid || hrsp_ready) fail("handoff handshake live in reset");
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    hm_reset();
    @(posedge clk);
    sweep_acq();
    check_slot(20);
    // After reset the shadow holds its old words but counts as not configured until written
    check_write(AddrHandoff, 32'h1400_0008);
    repeat (5) @(posedge clk);
    if (hreq_valid) fail("handoff accepted for a slot not written since reset");
    check_read(AddrHandoffStatus);
    configure_slot(20);
    check_write(AddrHandoff, 32'h1400_0009);
    take_request(1);
    answer(1'b1, n + 4000, int'($urandom), int'($urandom), 1);
    wait_handoff_idle();
    check_slot(20);
    grant_slot(20, n);
    check_slot(20);
    committed_seen++;

    if (bc_beats < 16 * committed_seen)
      fail($sformatf("only %0d broadcast beats for %0d handoff commits", bc_beats, committed_seen));
    $display("%s: %0d handoffs committed, %0d refusals, %0d broadcast beats", TestName,
             committed_seen, refused_seen, bc_beats);
    finish_test();
  end

endmodule

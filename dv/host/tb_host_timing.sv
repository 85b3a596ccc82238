// Cycle timing of a disabled slot's commit and of the handoff engine, with the scheduler and the
// acquisition unit stood in by their specified handshakes, and HANDOFF_STATUS while a second
// handoff is refused
`timescale 1ns / 1ps

module tb_host_timing #(
    parameter bit REDUCED = 1'b0
);

  localparam string TestName = REDUCED ? "host_timing_reduced" : "host_timing";
  localparam bg_pkg::bg_cfg_t TbCfg = REDUCED ? bg_pkg::BG_CFG_REDUCED : bg_pkg::BG_CFG_DEFAULT;
  localparam longint unsigned WatchdogCycles = 200_000;

  `include "tb_host_common.svh"

  localparam logic [15:0] AddrHandoff = 16'h0520;
  localparam logic [15:0] AddrHandoffStatus = 16'h0528;
  localparam logic [15:0] AddrCommit = 16'h1800;
  localparam logic [15:0] AddrEnabled = 16'h1804;
  localparam logic [15:0] AddrStartLead = 16'h0034;

  // Figures of the unit section: SLOT_COMMIT performed at k + 3 with the slot block idle, bvalid
  // one cycle later, the answer 36 (accepted) or 20 (refused) cycles after the grant handshake,
  // the handoff's commit request 8 cycles after the answer
  localparam int CommitLatency = 36;
  localparam int RefusedLatency = 20;
  localparam int HandoffTail = 8;

  function automatic logic [15:0] shadow_addr(int slot, int word);
    return 16'h1000 + 16'(64 * slot) + 16'(4 * word);
  endfunction

  // Edge numbers of the handshakes. The monitors write them after the edge, so a task reads them
  // one edge later; the bus tasks keep their own.
  longint unsigned aw_edge;
  longint unsigned b_edge;
  longint unsigned ar_edge;
  longint unsigned grant_edge;
  longint unsigned answer_edge;
  longint unsigned hreq_edge;
  longint unsigned hrsp_edge;

  always @(posedge clk) begin
    if (grant_valid && grant_ready) grant_edge <= cycle;
    if (commit_valid && commit_ready) answer_edge <= cycle;
    if (hreq_valid && hreq_ready) hreq_edge <= cycle;
    if (hrsp_valid && hrsp_ready) hrsp_edge <= cycle;
  end

  // Edge at which a register output first shows a new value: the monitor sees it one edge later
  longint unsigned pending_set_edge[32];
  longint unsigned pending_clear_edge[32];
  longint unsigned enabled_edge[32];
  logic [31:0] pending_last = '0;
  logic [31:0] enabled_last = '0;

  always @(posedge clk) begin
    for (int s = 0; s < 32; s++) begin
      if (commit_pending[s] && !pending_last[s]) pending_set_edge[s] <= cycle - 1;
      if (!commit_pending[s] && pending_last[s]) pending_clear_edge[s] <= cycle - 1;
      if (slot_enabled[s] != enabled_last[s]) enabled_edge[s] <= cycle - 1;
    end
    pending_last <= commit_pending;
    enabled_last <= slot_enabled;
  end

  // Scheduler stand-in: a pending slot is granted in the cycle after its bit rises, one grant
  // outstanding until its answer, answers and beats always taken
  bit sched_on = 1'b0;
  bit grant_out = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (commit_valid && commit_ready) begin
        // The bit clears at this edge, so look again at the next one
        grant_out = 1'b0;
      end else if (grant_valid && grant_ready) begin
        grant_valid <= 1'b0;
        grant_out = 1'b1;
      end else if (sched_on && !grant_valid && !grant_out && commit_pending != 0) begin
        for (int s = 0; s < 32; s++) begin
          if (commit_pending[s]) begin
            grant.slot <= 5'(s);
            grant.enabled <= slot_enabled[s];
            grant_valid <= 1'b1;
            break;
          end
        end
      end
    end
  end

  // Acquisition stand-in: takes a request at once and answers a set number of edges after it, 60
  // for an accepted command as bg_acq does
  int answer_lag = 60;
  bit answer_ok = 1'b1;

  initial begin
    hreq_ready <= 1'b0;
    forever begin
      @(posedge clk);
      hreq_ready <= rst_n;
      if (hreq_valid && hreq_ready) begin
        hreq_ready <= 1'b0;
        repeat (answer_lag - 1) @(posedge clk);
        hrsp.slot <= hreq.slot;
        hrsp.ok <= answer_ok;
        hrsp.start <= '{n: tick.n + 64'd5000, frac: 32'h8000_0000};
        hrsp.code_a <= 16'h00A5;
        hrsp.code_b <= 16'h005A;
        hrsp_valid <= 1'b1;
        do @(posedge clk); while (!(hrsp_valid && hrsp_ready));
        hrsp_valid <= 1'b0;
      end
    end
  end

  // Bus accesses with AW and W together; bready and rready stay high for the whole test
  task automatic timed_write(input logic [15:0] addr, input logic [31:0] data,
                             output logic [1:0] resp);
    bus_lock.get(1);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    do @(posedge clk); while (!(s_axil_awvalid && s_axil_awready));
    aw_edge = cycle;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
    b_edge = cycle;
    resp   = s_axil_bresp;
    bus_lock.put(1);
  endtask

  task automatic timed_read(input logic [15:0] addr, output logic [31:0] data);
    bus_lock.get(1);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
    ar_edge = cycle;
    s_axil_arvalid <= 1'b0;
    do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("read 0x%04h answered SLVERR", addr));
    bus_lock.put(1);
  endtask

  // A slot setting that every check accepts, disabled or enabling with a start far ahead
  task automatic configure_slot(int slot, bit enable);
    logic [ 1:0] resp;
    logic [63:0] start;
    start = tick.n + 64'd100_000;
    timed_write(shadow_addr(slot, 0), 32'h0008_0000 | 32'(enable), resp);
    timed_write(shadow_addr(slot, 1), start[31:0], resp);
    timed_write(shadow_addr(slot, 2), start[63:32], resp);
    timed_write(shadow_addr(slot, 4), 32'd100_000, resp);
    timed_write(shadow_addr(slot, 6), 32'd1000, resp);
    timed_write(shadow_addr(slot, 8), 32'h0000_1010, resp);
    if (resp != 2'b00) fail($sformatf("shadow of slot %0d refused", slot));
  endtask

  // Disabled slot commit: pending bit cleared exactly CommitLatency edges after the write's B
  // handshake (bready high), SLOT_ENABLED at the same edge, and a shadow write answered SLVERR
  // exactly while the bit is set
  task automatic commit_latency(int slot, bit enable, bit legal);
    logic [1:0] resp;
    longint unsigned b_commit;
    int latency;
    logic [31:0] data;
    configure_slot(slot, enable);
    if (!legal) timed_write(shadow_addr(slot, 6), 32'd100, resp);
    timed_write(AddrCommit, 32'(1) << slot, resp);
    b_commit = b_edge;
    @(posedge clk);
    if (resp != 2'b00) fail("SLOT_COMMIT refused");
    if (pending_set_edge[slot] != b_commit - 2)
      fail($sformatf(
           "slot %0d pending set %0d edges after the B handshake",
           slot,
           longint'(pending_set_edge[slot]) - longint'(b_commit)
           ));
    // Shadow writes back to back until one is taken; each is performed three edges after its
    // AW handshake, one edge before its own B handshake
    forever begin
      timed_write(shadow_addr(slot, 9), 32'(aw_edge), resp);
      if (resp == 2'b00) break;
      if (b_edge - b_commit > 200) begin
        fail("shadow write refused for 200 cycles");
        break;
      end
    end
    @(posedge clk);
    latency = (legal ? CommitLatency : RefusedLatency);
    if (pending_clear_edge[slot] - b_commit != longint'(latency))
      fail($sformatf(
           "slot %0d (%s) pending cleared %0d edges after the B handshake, expected %0d",
           slot,
           legal ? "accepted" : "refused",
           pending_clear_edge[slot] - b_commit,
           latency
           ));
    if (answer_edge != pending_clear_edge[slot])
      fail("pending bit not cleared at the answer handshake");
    if (grant_edge != b_commit) fail("stand-in grant not at the B handshake");
    if (aw_edge + 3 <= pending_clear_edge[slot])
      fail($sformatf("shadow write performed at edge %0d after the clear was taken", aw_edge + 3));
    if (aw_edge + 3 > pending_clear_edge[slot] + 8)
      fail("no shadow write tried within 8 cycles before the clear");
    if (legal && enable) begin
      if (!slot_enabled[slot] || enabled_edge[slot] != pending_clear_edge[slot])
        fail("SLOT_ENABLED not set at the answer");
      timed_read(AddrEnabled, data);
      if (!data[slot]) fail("SLOT_ENABLED reads 0 after the answer");
    end
    timed_read(AddrCommit, data);
    if (data[slot]) fail("SLOT_COMMIT pending after the answer");
  endtask

  // Two HANDOFF writes back to back, the second refused while the first runs
  task automatic handoff_pair(int first, int second, bit ok, int lag);
    logic [1:0] resp;
    logic [31:0] status;
    longint unsigned b_first;
    longint unsigned end_edge;
    logic [31:0] busy_status;
    logic [31:0] end_status;
    answer_ok  = ok;
    answer_lag = lag;
    timed_write(AddrHandoff, 32'(first) << 24, resp);
    b_first = b_edge;
    @(posedge clk);
    if (resp != 2'b00) fail("HANDOFF answered SLVERR");
    if (hreq_edge != b_first - 1)
      fail($sformatf("request taken %0d edges after the B handshake", hreq_edge - b_first));
    timed_write(AddrHandoff, 32'(second) << 24, resp);
    busy_status = (32'(second) << 8) | 32'h3;
    end_status = ok ? ((32'(first) << 8) | 32'h4) : ((32'(first) << 8) | 32'hA);
    // The stand-in answers exactly lag edges after the request, so the end edge is known ahead;
    // a read performed at or before it shows the refused second write with busy
    end_edge = hreq_edge + longint'(lag) + longint'(ok ? HandoffTail : 0);
    if (aw_edge + 2 >= end_edge) fail("second HANDOFF not performed while the first is busy");
    timed_read(AddrHandoffStatus, status);
    if (ar_edge + 2 <= end_edge) begin
      if (status != busy_status)
        fail($sformatf("HANDOFF_STATUS 0x%03h while busy, expected 0x%03h", status, busy_status));
    end else if (status != end_status) begin
      fail($sformatf("HANDOFF_STATUS 0x%03h after the end, expected 0x%03h", status, end_status));
    end
    // Poll until busy falls; every read shows the refused second one or the first one's end
    do begin
      timed_read(AddrHandoffStatus, status);
      if (status != busy_status && status != end_status)
        fail($sformatf("HANDOFF_STATUS 0x%03h while polling", status));
    end while (status[0]);
    if (status != end_status)
      fail($sformatf("HANDOFF_STATUS 0x%03h after the end, expected 0x%03h", status, end_status));
    @(posedge clk);
    // The read is performed two edges after its AR handshake and shows the state before that edge
    if (end_edge != hrsp_edge + longint'(ok ? HandoffTail : 0))
      fail("answer not at the expected edge");
    if (!(ar_edge + 2 > end_edge && ar_edge + 2 <= end_edge + 6))
      fail($sformatf(
           "busy fell after the read performed at edge %0d, answer at %0d", ar_edge + 2, hrsp_edge
           ));
    if (ok) begin
      if (pending_set_edge[first] != end_edge)
        fail($sformatf(
             "handoff commit request at %0d edges after the answer",
             longint'(pending_set_edge[first]) - longint'(hrsp_edge)
             ));
      if (hrsp_edge - hreq_edge != longint'(lag)) fail("stand-in answer lag");
      // With bg_acq's 60 edges (1 without a division) the handoff ends 67 (8) edges after the
      // write's B handshake
      if ((lag == 60 && pending_set_edge[first] - b_first != 67)
          || (lag == 1 && pending_set_edge[first] - b_first != 8))
        fail($sformatf(
             "handoff ended %0d edges after the B handshake", pending_set_edge[first] - b_first));
    end
    if (commit_pending[second]) fail("refused handoff left a pending bit");
  endtask

  // A HANDOFF write performed within a few edges of the busy handoff's end: before the end edge
  // it is refused and the end replaces its status, at the end edge it is refused and its status
  // stays, after it the write starts a new handoff
  task automatic handoff_meets_end(int first, int second, int offset);
    logic [1:0] resp;
    logic [31:0] status;
    longint unsigned end_edge;
    longint unsigned perform_edge;
    longint unsigned target;
    answer_ok  = 1'b1;
    answer_lag = 20;
    timed_write(AddrHandoff, 32'(first) << 24, resp);
    @(posedge clk);
    // Answer at hreq + 20, end 8 edges later; the write is performed 2 edges after AW
    end_edge = hreq_edge + 20 + HandoffTail;
    target   = end_edge + longint'(offset) - 2;
    while (cycle + 1 < target) @(posedge clk);
    timed_write(AddrHandoff, 32'(second) << 24, resp);
    perform_edge = aw_edge + 2;
    if (perform_edge != end_edge + longint'(offset))
      fail($sformatf(
           "second write performed at end %0d", longint'(perform_edge) - longint'(end_edge)));
    timed_read(AddrHandoffStatus, status);
    if (offset < 0) begin
      // Refused while busy, then the first one's end replaces the status
      if (status != ((32'(first) << 8) | 32'h4))
        fail($sformatf("HANDOFF_STATUS 0x%03h for a write at end %0d", status, offset));
    end else if (offset == 0) begin
      // Refused at the end edge: the write's status wins over the first one's outcome
      if (status != ((32'(second) << 8) | 32'h2))
        fail($sformatf("HANDOFF_STATUS 0x%03h for a write at the end edge", status));
    end else begin
      if (status != ((32'(second) << 8) | 32'h1))
        fail($sformatf("HANDOFF_STATUS 0x%03h for a write at end +%0d", status, offset));
      do timed_read(AddrHandoffStatus, status); while (status[0]);
      if (status != ((32'(second) << 8) | 32'h4))
        fail($sformatf("second handoff ended 0x%03h", status));
    end
    if (!commit_pending[first] && !slot_enabled[first]) fail("first handoff left no commit");
  endtask

  // The commit engine reading another slot's shadow around the answer delays the handoff's end
  // by at most the 16 cycles of that read
  int max_delay = 0;

  task automatic handoff_meets_commit(int slot, int other, int offset);
    logic [1:0] resp;
    logic [31:0] status;
    longint unsigned target;
    longint unsigned delay;
    answer_ok  = 1'b1;
    answer_lag = 30;
    timed_write(AddrHandoff, 32'(slot) << 24, resp);
    @(posedge clk);
    // SLOT_COMMIT performed at AW + 3, granted two edges later, its read 16 cycles from there
    target = hreq_edge + 30 + longint'(offset) - 6;
    while (cycle + 1 < target) @(posedge clk);
    timed_write(AddrCommit, 32'(1) << other, resp);
    do timed_read(AddrHandoffStatus, status); while (status[0]);
    repeat (2) @(posedge clk);
    delay = pending_set_edge[slot] - hrsp_edge;
    if (delay < HandoffTail || delay > HandoffTail + 16)
      fail($sformatf("handoff ended %0d edges after the answer (commit offset %0d)", delay, offset
           ));
    if (int'(delay) > max_delay) max_delay = int'(delay);
    if (status != ((32'(slot) << 8) | 32'h4)) fail($sformatf("HANDOFF_STATUS 0x%03h", status));
  endtask

  // Settle every pending commit and free the slots
  task automatic drain_commits();
    int guard;
    guard = 0;
    while (commit_pending != 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (commit_pending != 0) fail("commits still pending");
  endtask

  initial begin
    logic [1:0] resp;
    tick.n = 64'h0000_0042_0000_0000;
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    do_reset(5);
    repeat (3) @(posedge clk);
    tick_valid <= 1'b1;
    @(posedge clk);
    tick_valid <= 1'b0;
    sched_on = 1'b1;

    // Commit of a disabled slot, enabling, disabling and refused
    commit_latency(8, 1'b1, 1'b1);
    commit_latency(9, 1'b0, 1'b1);
    commit_latency(10, 1'b1, 1'b0);
    commit_latency(11, 1'b0, 1'b0);

    // Second HANDOFF while the first is busy, several answer lags, both outcomes
    configure_slot(4, 1'b0);
    configure_slot(6, 1'b0);
    handoff_pair(4, 6, 1'b1, 60);
    drain_commits();
    configure_slot(12, 1'b0);
    handoff_pair(12, 6, 1'b1, 3);
    drain_commits();
    // bg_acq answers at once when no division is needed
    configure_slot(18, 1'b0);
    handoff_pair(18, 6, 1'b1, 1);
    drain_commits();
    configure_slot(13, 1'b0);
    handoff_pair(13, 6, 1'b0, 40);

    // A second HANDOFF performed around the first one's end
    for (int offset = -2; offset <= 2; offset++) begin
      configure_slot(14, 1'b0);
      configure_slot(15, 1'b0);
      handoff_meets_end(14, 15, offset);
      drain_commits();
      // Free both slots for the next round
      configure_slot(14, 1'b0);
      configure_slot(15, 1'b0);
      timed_write(AddrCommit, 32'h0000_C000, resp);
      drain_commits();
    end

    // Handoff answer meeting the commit engine's shadow read
    for (int offset = -20; offset <= 10; offset += 2) begin
      configure_slot(16, 1'b0);
      configure_slot(17, 1'b0);
      handoff_meets_commit(16, 17, offset);
      drain_commits();
      configure_slot(16, 1'b0);
      timed_write(AddrCommit, 32'h0001_0000, resp);
      drain_commits();
    end
    if (max_delay <= HandoffTail) fail("no handoff met a commit engine read");
    $display("%s: longest handoff end %0d edges after the answer", TestName, max_delay);

    finish_test();
  end

endmodule

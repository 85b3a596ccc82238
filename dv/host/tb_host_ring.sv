// Ring writer test of bg_host against a memory model with random AW, W and B stalls and error
// responses: exact drop counts, no partial record below RING_WR, in-order advance, re-arm, a long
// AWREADY stall under continuous records, reset in mid-burst, the dropped-record flag, and the
// order of group and pulse records: a record accepted earlier on either port is written first
`timescale 1ns / 1ps

module tb_host_ring;

  localparam string TestName = "host_ring";
  localparam bg_pkg::bg_cfg_t TbCfg = bg_pkg::BG_CFG_DEFAULT;
  localparam longint unsigned WatchdogCycles = 900_000;
  localparam int unsigned FlagBit = 41;

  `include "tb_host_common.svh"

  // Memory model, one 64-bit word per address / 8
  logic [63:0] mem[longint unsigned];
  longint unsigned ring_base = 0;
  int ring_size = 1;

  // Slave behaviour
  int aw_stall_pct = 0;
  int w_stall_pct = 0;
  int b_delay_max = 0;
  int err_pct = 0;
  bit aw_hold = 1'b0;
  int fail_burst = -1;
  int bursts_seen = 0;

  typedef struct {
    longint unsigned addr;
    bit err;
  } burst_t;
  typedef struct {
    longint unsigned addr;
    bit err;
    longint unsigned due;
  } resp_t;

  burst_t aw_q[$];
  logic [63:0] w_q[$];
  resp_t b_q[$];
  int beat_index = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      beat_index = 0;
      m_axi_bvalid  <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
    end else begin
      // Address channel
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        if (m_axi_awlen != 8'd3 || m_axi_awsize != 3'd3 || m_axi_awburst != 2'b01
            || m_axi_awcache != 4'b0011 || m_axi_awprot != 3'd0 || m_axi_awid != 4'd0) begin
          fail("burst attributes");
        end
        if (m_axi_awaddr[4:0] != '0) fail("unaligned burst");
        if (longint'(m_axi_awaddr) < ring_base
            || longint'(m_axi_awaddr) >= ring_base + 32 * (longint'(1) << ring_size)) begin
          fail($sformatf("burst at 0x%0h outside the ring", m_axi_awaddr));
        end
        b.addr = longint'(m_axi_awaddr);
        b.err  = (bursts_seen == fail_burst) || ($urandom_range(0, 99) < err_pct);
        bursts_seen++;
        aw_q.push_back(b);
      end
      // Data channel
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != 8'hFF) fail("write strobes");
        w_q.push_back(m_axi_wdata);
      end
      // Beats go to memory as soon as their burst address is known. A burst that will get an
      // error response leaves garbage, in order with the other writes as AXI keeps them.
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        logic [63:0] beat;
        beat = w_q.pop_front();
        if (aw_q[0].err) beat = {$urandom, $urandom};
        mem[(aw_q[0].addr>>3)+longint'(beat_index)] = beat;
        beat_index++;
        if (beat_index == 4) begin
          resp_t r;
          beat_index = 0;
          r.addr = aw_q[0].addr;
          r.err = aw_q[0].err;
          r.due = cycle + longint'($urandom_range(0, b_delay_max));
          b_q.push_back(r);
          void'(aw_q.pop_front());
        end
      end
      // Responses in order
      if (m_axi_bvalid && m_axi_bready) begin
        resp_t r;
        r = b_q.pop_front();
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_q.size() > 0 && b_q[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_q[0].err ? 2'b10 : 2'b00;
      end
      m_axi_awready <= !aw_hold && ($urandom_range(0, 99) >= aw_stall_pct);
      m_axi_wready  <= ($urandom_range(0, 99) >= w_stall_pct);
    end
  end

  // W beats must end with wlast on the fourth
  int w_beat_count = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_count <= 0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wlast != (w_beat_count == 3)) fail("wlast");
      w_beat_count <= (w_beat_count + 1) % 4;
    end
  end

  // Records are never back-pressured
  always @(posedge clk) begin
    if (rst_n && (!rec_ready || !pulse_rec_ready)) fail("record port not ready");
  end

  // Record producers. The identity sits in beat 3 [63:32]: bit 31 port, bits 30:0 serial.
  bg_rec_t sent[int unsigned];
  longint unsigned sent_cycle[int unsigned];
  int unsigned next_serial[2] = '{0, 0};
  int sent_count = 0;
  int gap_min = 40;
  int gap_max = 60;
  bit send_on[2] = '{1'b0, 1'b0};

  function automatic bg_rec_t make_record(int port, int unsigned serial);
    bg_rec_t r;
    r = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r[7:0] = port ? 8'h02 : 8'h01;
    r[FlagBit] = 1'b0;
    r[255:224] = {port[0], serial[30:0]};
    return r;
  endfunction

  // A record is offered for one cycle; with burst_pct the next one follows in the next cycle
  int burst_pct = 0;

  task automatic offer(input int port);
    bg_rec_t r;
    r = make_record(port, next_serial[port]);
    sent[r[255:224]] = r;
    sent_cycle[r[255:224]] = cycle + 1;
    next_serial[port]++;
    sent_count++;
    if (port == 0) begin
      rec <= r;
      rec_valid <= 1'b1;
    end else begin
      pulse_rec <= r;
      pulse_rec_valid <= 1'b1;
    end
    @(posedge clk);
  endtask

  task automatic producer(input int port);
    forever begin
      @(posedge clk);
      if (port == 0) rec_valid <= 1'b0;
      else pulse_rec_valid <= 1'b0;
      if (rst_n && send_on[port]) begin
        offer(port);
        while (rst_n && send_on[port] && $urandom_range(0, 99) < burst_pct) offer(port);
        if (port == 0) rec_valid <= 1'b0;
        else pulse_rec_valid <= 1'b0;
        repeat ($urandom_range(gap_min, gap_max) - 1) @(posedge clk);
      end
    end
  endtask

  initial producer(0);
  initial producer(1);

  task automatic send_n(input int port, input int count);
    int target;
    target = sent_count + count;
    send_on[port] = 1'b1;
    while (sent_count < target) @(posedge clk);
    send_on[port] = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Software consumer
  bit consume_on = 1'b0;
  int consume_lag_max = 50;
  int unsigned sw_rd = 0;
  int consumed = 0;
  bit flags[$];
  int unsigned ids[$];
  longint last_serial[2] = '{-1, -1};
  longint unsigned last_cycle = 0;
  int cross_checked = 0;

  task automatic consume_once();
    logic [31:0] wr;
    int unsigned upto;
    reg_read(16'h0310, wr);
    upto = wr;
    if (wr - sw_rd > (32'd1 << ring_size)) fail("RING_WR ahead of the ring");
    if ($urandom_range(0, 3) == 0 && wr != sw_rd) upto = sw_rd + $urandom_range(1, wr - sw_rd);
    while (sw_rd != upto) begin
      bg_rec_t r;
      longint unsigned addr;
      int unsigned id;
      int port;
      addr = ring_base + 32 * longint'(sw_rd % (32'd1 << ring_size));
      for (int k = 0; k < 4; k++) begin
        if (!mem.exists((addr >> 3) + longint'(k))) begin
          fail($sformatf("record %0d not in memory", sw_rd));
          r[64*k+:64] = '0;
        end else begin
          r[64*k+:64] = mem[(addr>>3)+longint'(k)];
        end
      end
      id   = r[255:224];
      port = id[31];
      if (!sent.exists(id)) begin
        fail($sformatf("record %0d: unknown or partial contents", sw_rd));
      end else begin
        bg_rec_t expected;
        expected = sent[id];
        expected[FlagBit] = r[FlagBit];
        if (r != expected)
          fail($sformatf("record %0d differs from what was sent: xor %h", sw_rd, r ^ expected));
        if (longint'(id[30:0]) <= last_serial[port]) fail("records out of order or repeated");
        last_serial[port] = longint'(id[30:0]);
        // Records accepted in one cycle on both ports may go either way
        if (sent_cycle[id] < last_cycle)
          fail($sformatf(
               "record %0d accepted in cycle %0d went after one accepted in cycle %0d",
               sw_rd,
               sent_cycle[id],
               last_cycle
               ));
        last_cycle = sent_cycle[id];
        cross_checked++;
        sent.delete(id);
        sent_cycle.delete(id);
      end
      flags.push_back(r[FlagBit]);
      ids.push_back(id);
      sw_rd++;
      consumed++;
    end
    reg_write(16'h0314, sw_rd);
  endtask

  bit consumer_busy = 1'b0;
  initial begin
    forever begin
      @(posedge clk);
      if (consume_on && rst_n) begin
        consumer_busy = 1'b1;
        consume_once();
        consumer_busy = 1'b0;
        repeat ($urandom_range(0, consume_lag_max)) @(posedge clk);
      end
    end
  end

  task automatic stop_consumer();
    consume_on = 1'b0;
    while (consumer_busy) @(posedge clk);
  endtask

  // Counters, cleared at the start of each phase
  int phase_sent;
  int phase_consumed;

  task automatic phase_start();
    reg_write(16'h031C, 0);
    reg_write(16'h0320, 0);
    reg_write(16'h0324, 0);
    phase_sent = sent_count;
    phase_consumed = consumed;
    flags.delete();
    ids.delete();
  endtask

  task automatic drain();
    logic [31:0] status;
    int guard;
    guard = 0;
    do begin
      repeat (100) @(posedge clk);
      reg_read(16'h0328, status);
      guard++;
      if (guard > 500) begin
        fail("ring never drained");
        break;
      end
    end while (status[4:2] != 0);
    repeat (100) @(posedge clk);
  endtask

  task automatic phase_check(input string name, input int exp_full, input int exp_ovf,
                             input int exp_err, input int discarded = 0);
    logic [31:0] full;
    logic [31:0] ovf;
    logic [31:0] err;
    int written;
    int sent_here;
    drain();
    stop_consumer();
    consume_once();
    reg_read(16'h031C, full);
    reg_read(16'h0320, ovf);
    reg_read(16'h0324, err);
    written   = consumed - phase_consumed;
    sent_here = sent_count - phase_sent;
    $display("%s phase %s: sent %0d written %0d full %0d ovf %0d err %0d", TestName, name,
             sent_here, written, full, ovf, err);
    if (sent_here != written + int'(full) + int'(ovf) + int'(err) + discarded) begin
      fail($sformatf("phase %s: records unaccounted for", name));
    end
    if (exp_full >= 0 && int'(full) != exp_full) fail($sformatf("phase %s: full drops", name));
    if (exp_ovf >= 0 && int'(ovf) != exp_ovf) fail($sformatf("phase %s: overflow drops", name));
    if (exp_err >= 0 && int'(err) != exp_err) fail($sformatf("phase %s: error drops", name));
  endtask

  // Flag of every written record of one port equals "a record of this port was lost before it".
  // The first record of a phase may carry a mark from a loss at the end of the phase before.
  task automatic check_flags_exact(input string name, input bit skip_first = 1'b0);
    longint prev;
    prev = -1;
    foreach (ids[i]) begin
      longint serial;
      bit gap;
      serial = longint'(ids[i][30:0]);
      gap = (prev >= 0) ? (serial != prev + 1) : 1'b0;
      if (flags[i] != gap && !(skip_first && i == 0)) begin
        fail($sformatf(
             "phase %s: record serial %0d flag %0b, expected %0b", name, serial, flags[i], gap));
      end
      prev = serial;
    end
  endtask

  task automatic configure(input int size, input bit fresh);
    logic [31:0] wr;
    reg_write(16'h030C, 0);
    drain();
    ring_base = {8'($urandom), 32'($urandom)} & ~longint'(31);
    ring_size = size;
    reg_write(16'h0300, ring_base[31:0]);
    reg_write(16'h0304, 32'(ring_base[39:32]));
    reg_write(16'h0308, size);
    reg_read(16'h0310, wr);
    if (fresh) begin
      sw_rd = wr;
      reg_write(16'h0314, sw_rd);
    end
    mem.delete();
    reg_write(16'h030C, 1);
  endtask

  task automatic expect_status(input logic [31:0] mask, input logic [31:0] value);
    logic [31:0] status;
    reg_read(16'h0328, status);
    if ((status & mask) != value) fail($sformatf("RING_STATUS 0x%0h", status));
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] wr_before;
    int sent_during;
    bit rearm_on;

    do_reset(8);
    repeat (3) @(posedge clk);
    reg_write(16'h0204, 32'h7FF);

    // Clean traffic: every record written, none marked
    configure(4, 1);
    phase_start();
    consume_on = 1'b1;
    send_n(0, 100);
    phase_check("clean", 0, 0, 0);
    check_flags_exact("clean");

    // Random stalls on every channel, both ports, slow consumer
    configure(5, 1);
    phase_start();
    aw_stall_pct = 40;
    w_stall_pct = 40;
    b_delay_max = 30;
    gap_min = 2;
    gap_max = 25;
    consume_on = 1'b1;
    consume_lag_max = 300;
    fork
      send_n(0, 1500);
      begin
        repeat (50) @(posedge clk);
        send_on[1] = 1'b1;
      end
    join
    send_on[1] = 1'b0;
    phase_check("stalls", -1, -1, 0);

    // Pulse records shortly ahead of group records, the order bg_ppm and bg_ecd keep, then both
    // ports back to back so that the input registers meet every cycle
    configure(6, 1);
    phase_start();
    aw_stall_pct = 20;
    w_stall_pct = 20;
    b_delay_max = 10;
    consume_lag_max = 20;
    consume_on = 1'b1;
    repeat (200) begin
      send_on[1] = 1'b1;
      gap_min = 1;
      gap_max = 1;
      repeat ($urandom_range(0, 3)) @(posedge clk);
      send_on[1] = 1'b0;
      repeat ($urandom_range(30, 40)) @(posedge clk);
      send_n(0, 1);
    end
    gap_min = 1;
    gap_max = 3;
    burst_pct = 70;
    send_on[1] = 1'b1;
    send_n(0, 400);
    send_on[1] = 1'b0;
    burst_pct  = 0;
    phase_check("interleaved", -1, -1, 0);
    if (cross_checked < 1000) fail($sformatf("only %0d records checked for order", cross_checked));

    // Full ring: nothing consumed, then consumption resumes
    aw_stall_pct = 0;
    w_stall_pct = 0;
    b_delay_max = 0;
    gap_min = 40;
    gap_max = 60;
    consume_lag_max = 50;
    configure(3, 1);
    reg_write(16'h0318, 8);
    reg_write(16'h0200, 32'h7FF);
    reg_read(16'h0200, data);
    if (data[2]) fail("RING_THRESH raised by an empty ring");
    phase_start();
    last_serial = '{-1, -1};
    send_n(0, 20);
    repeat (50) @(posedge clk);
    reg_read(16'h0200, data);
    if (!data[2] || !data[4]) fail("RING_THRESH or RING_OVF not raised by a full ring");
    if (!irq_o) fail("irq_o low with enabled causes");
    consume_on = 1'b1;
    repeat (400) @(posedge clk);
    send_n(0, 5);
    phase_check("full", 12, 0, 0);
    check_flags_exact("full", 1'b1);
    reg_write(16'h0318, 0);
    reg_write(16'h0200, 32'h7FF);
    reg_read(16'h0200, data);
    if (data[2]) fail("RING_THRESH still raised with the threshold off");

    // Error response on one burst with slow traffic, then re-arm
    configure(4, 1);
    phase_start();
    last_serial = '{-1, -1};
    consume_on  = 1'b1;
    fail_burst  = bursts_seen + 10;
    send_n(0, 30);
    expect_status(32'h3, 32'h2);
    reg_read(16'h0200, data);
    if (!data[3]) fail("RING_ERR not raised");
    reg_read(16'h0310, wr_before);
    reg_write(16'h030C, 1);
    expect_status(32'h3, 32'h1);
    send_n(0, 10);
    phase_check("error", 0, 0, 20);
    check_flags_exact("error", 1'b1);

    // An error re-armed before the next record arrives: only the failed record is lost
    phase_start();
    last_serial = '{-1, -1};
    gap_min = 300;
    gap_max = 300;
    fail_burst = bursts_seen + 2;
    consume_on = 1'b1;
    send_n(0, 3);
    repeat (100) @(posedge clk);
    expect_status(32'h1F, 32'h2);
    reg_write(16'h030C, 1);
    send_n(0, 3);
    phase_check("error, quick re-arm", 0, 0, 1);
    check_flags_exact("error, quick re-arm", 1'b1);
    fail_burst = -1;
    gap_min = 40;
    gap_max = 60;

    // Errors with bursts in flight, random stalls, repeated re-arms
    configure(4, 1);
    phase_start();
    last_serial = '{-1, -1};
    aw_stall_pct = 20;
    w_stall_pct = 20;
    b_delay_max = 120;
    err_pct = 4;
    gap_min = 3;
    gap_max = 20;
    consume_on = 1'b1;
    rearm_on = 1'b1;
    fork
      begin
        send_n(0, 400);
        rearm_on = 1'b0;
      end
      begin
        while (rearm_on) begin
          repeat (300) @(posedge clk);
          reg_read(16'h0328, data);
          if (data[1]) reg_write(16'h030C, 1);
        end
      end
    join
    err_pct = 0;
    repeat (3000) @(posedge clk);
    reg_write(16'h030C, 1);
    phase_check("errors in flight", -1, -1, -1);
    b_delay_max  = 0;
    aw_stall_pct = 0;
    w_stall_pct  = 0;

    // A long AWREADY stall with records arriving all the time: nine are kept, the rest dropped
    configure(6, 1);
    phase_start();
    last_serial = '{-1, -1};
    consume_on = 1'b1;
    gap_min = 20;
    gap_max = 20;
    aw_hold = 1'b1;
    send_n(0, 150);
    repeat (100) @(posedge clk);
    aw_hold = 1'b0;
    repeat (100) @(posedge clk);
    send_n(0, 3);
    phase_check("awready stall", 0, 141, 0);
    check_flags_exact("awready stall", 1'b1);

    // Records while the ring is off are discarded without a count or a mark
    reg_write(16'h030C, 0);
    drain();
    phase_start();
    last_serial = '{-1, -1};
    gap_min = 40;
    gap_max = 60;
    send_n(0, 10);
    reg_write(16'h030C, 1);
    consume_on = 1'b1;
    send_n(0, 10);
    phase_check("off", 0, 0, 0, 10);
    foreach (flags[i]) if (flags[i]) fail("mark after records discarded while off");

    // Reset in mid-burst, then an access in the first cycle after it
    configure(4, 1);
    phase_start();
    consume_on = 1'b1;
    aw_stall_pct = 30;
    w_stall_pct = 30;
    b_delay_max = 60;
    gap_min = 2;
    gap_max = 6;
    send_on[0] = 1'b1;
    send_on[1] = 1'b1;
    repeat (300) @(posedge clk);
    stop_consumer();
    do @(posedge clk); while (!(m_axi_wvalid && m_axi_awvalid && b_q.size() > 0));
    // Producers stop first, so no record is valid while the block is in reset
    send_on[0] = 1'b0;
    send_on[1] = 1'b0;
    repeat (2) @(posedge clk);
    if (!(m_axi_wvalid || m_axi_awvalid || b_q.size() > 0)) fail("no burst in flight at reset");
    rst_n <= 1'b0;
    @(posedge clk);
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bready) fail("AXI valid or bready in reset");
    repeat (5) @(posedge clk);
    s_axil_araddr <= 16'h0310;
    s_axil_arvalid <= 1'b1;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_rready <= 1'b0;
    s_axil_bready <= 1'b0;
    rst_n <= 1'b1;
    hm_reset();
    @(posedge clk);
    if (!s_axil_arready) fail("read not accepted in the first cycle after reset");
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    if (s_axil_rdata != 0) fail("RING_WR not zero after reset");
    @(posedge clk);
    s_axil_rready <= 1'b0;
    for (int a = 16'h0300; a <= 16'h0328; a += 4) begin
      logic [31:0] v;
      reg_read(16'(a), v);
      if (v != ((a == 16'h0308) ? 32'd1 : 32'd0)) fail($sformatf("0x%04h after reset", a));
    end
    sent.delete();
    last_serial  = '{longint'(next_serial[0]) - 1, longint'(next_serial[1]) - 1};
    aw_stall_pct = 10;
    w_stall_pct  = 10;
    b_delay_max  = 10;
    reg_write(16'h0204, 32'h7FF);
    configure(4, 1);
    phase_start();
    consume_on = 1'b1;
    gap_min = 30;
    gap_max = 50;
    send_n(0, 50);
    phase_check("after reset", 0, 0, 0);
    check_flags_exact("after reset");

    finish_test();
  end

endmodule

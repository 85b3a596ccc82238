// Random traffic through the whole ring writer with the proof's properties in simulation:
// records on both ports, register accesses, AW, W and B backpressure, error responses, re-arming
// and resets in the middle of a burst
module tb_ring;
  import bg_host_pkg::*;

  localparam string Name = "ring_sim";
  localparam int unsigned Cycles = 500000;
  localparam int unsigned SizeMax = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic bus_valid;
  bg_host_req_t bus_req;
  logic rec_valid;
  bg_pkg::bg_rec_t rec;
  logic pulse_rec_valid;
  bg_pkg::bg_rec_t pulse_rec;
  logic awready;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic awvalid;
  logic wvalid;
  logic wlast;
  logic [31:0] wr;
  logic [31:0] rd;
  logic [2:0] flight;
  logic enable;
  logic resp_allowed;

  always #5 clk = !clk;

  fv_ring_top #(
      .SIZE_MAX(SizeMax)
  ) u_top (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bus_valid_i      (bus_valid),
      .bus_req_i        (bus_req),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .pulse_rec_valid_i(pulse_rec_valid),
      .pulse_rec_i      (pulse_rec),
      .awready_i        (awready),
      .wready_i         (wready),
      .bid_i            (bid),
      .bresp_i          (bresp),
      .bvalid_i         (bvalid),
      .awvalid_o        (awvalid),
      .wvalid_o         (wvalid),
      .wlast_o          (wlast),
      .wr_o             (wr),
      .rd_o             (rd),
      .flight_o         (flight),
      .enable_o         (enable),
      .resp_allowed_o   (resp_allowed)
  );

  // xorshift64, the same stream in every simulator
  longint unsigned rng = 64'h0f1e_2d3c_4b5a_6978;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic bit chance(int unsigned per_mille);
    return rand64() % 1000 < longint'(per_mille);
  endfunction
  function automatic bg_pkg::bg_rec_t rand_rec();
    return {rand64(), rand64(), rand64(), rand64()};
  endfunction

  // Activity, from the reference model's decisions
  int takes = 0;
  int okays = 0;
  int errors = 0;
  int stale = 0;
  int full_drops = 0;
  int ovf_drops = 0;
  int err_drops = 0;
  int discards = 0;
  int rearms = 0;
  int waits_four = 0;
  int aw_stalls = 0;
  int w_stalls = 0;
  int wr_reads = 0;
  int mid_resets = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_top.u_check.take) takes++;
      if (u_top.u_check.live_ok) okays++;
      if (u_top.u_check.live_err) errors++;
      if (u_top.u_check.resp && !u_top.u_check.live) stale++;
      if (u_top.u_check.drop_full) full_drops++;
      if (u_top.u_check.ovf_inc != '0) ovf_drops++;
      if (u_top.u_check.drop_err) err_drops++;
      if (u_top.u_check.discard) discards++;
      if (u_top.u_check.rearm && u_top.u_check.stopped_q) rearms++;
      if (u_top.u_check.head_valid && !u_top.u_check.pop && flight == 3'd4) waits_four++;
      if (awvalid && !awready) aw_stalls++;
      if (wvalid && !wready) w_stalls++;
      if (u_top.u_check.sel && !bus_req.write && bus_req.addr[7:2] == 6'h04) wr_reads++;
    end
  end

  // One register access
  task automatic access ();
    int unsigned pick;
    logic idle;
    idle = enable || (flight == '0 && wr == rd);
    pick = int'(rand64() % 100);
    bus_valid = 1'b1;
    bus_req.tgt = chance(950) ? TGT_RING : TGT_REGS;
    bus_req.write = 1'b1;
    bus_req.wdata = 32'(rand64());
    bus_req.addr = 16'h0300 | 16'(4 * (rand64() % 16));
    if (pick < 40) begin
      bus_req.write = 1'b0;
      if (chance(500)) bus_req.addr = 16'h0310;
    end else if (pick < 43) begin
      // read-only and unmapped words
      bus_req.addr = chance(500) ? 16'h0310 : 16'h0328 | 16'(4 * (rand64() % 6));
    end else if (pick < 60) begin
      // enable, disable or re-arm
      bus_req.addr  = 16'h030C;
      bus_req.wdata = chance(850) ? 32'd1 : 32'd0;
    end else if (pick < 80) begin
      // software reads records up to RING_WR
      bus_req.addr  = 16'h0314;
      bus_req.wdata = chance(500) ? wr : rd + 32'(rand64() % (longint'(wr - rd) + 1));
    end else if (pick < 85) begin
      bus_req.addr  = 16'h0318;
      bus_req.wdata = 32'(rand64() % 8);
    end else if (pick < 90) begin
      bus_req.addr = 16'h031C + 16'(4 * (rand64() % 3));
    end else if (pick < 95) begin
      // a new ring size, only with the ring idle and read
      bus_req.addr  = 16'h0308;
      bus_req.wdata = 32'(rand64() % (SizeMax + 1));
      if (!idle) bus_valid = 1'b0;
    end else begin
      bus_req.addr = chance(500) ? 16'h0300 : 16'h0304;
      if (!idle) bus_valid = 1'b0;
    end
  endtask

  task automatic quiet();
    bus_valid = 1'b0;
    rec_valid = 1'b0;
    pulse_rec_valid = 1'b0;
    bvalid = 1'b0;
  endtask

  initial begin
    automatic int unsigned rec_rate = 300;
    automatic int unsigned pulse_rate = 100;
    automatic int unsigned aw_rate = 700;
    automatic int unsigned w_rate = 700;
    automatic int unsigned resp_rate = 500;
    automatic int unsigned err_rate = 5;
    automatic int unsigned bus_rate = 100;
    automatic bit want_reset = 1'b0;
    quiet();
    bus_req = '0;
    rec = '0;
    pulse_rec = '0;
    awready = 1'b0;
    wready = 1'b0;
    bid = '0;
    bresp = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 2000 == 0) begin
        rec_rate = int'(rand64() % 700);
        pulse_rate = int'(rand64() % 400);
        aw_rate = chance(200) ? int'(rand64() % 50) : int'(rand64() % 900) + 100;
        w_rate = chance(200) ? int'(rand64() % 50) : int'(rand64() % 900) + 100;
        resp_rate = int'(rand64() % 900) + 100;
        err_rate = chance(400) ? 0 : int'(rand64() % 40);
        bus_rate = int'(rand64() % 400) + 50;
      end
      if (cycle % 9000 == 8999) want_reset = 1'b1;

      // reset in the middle of a burst
      if (want_reset && (awvalid || wvalid) && chance(300)) begin
        want_reset = 1'b0;
        mid_resets++;
        quiet();
        rst_n = 1'b0;
        repeat (int'(rand64() % 3) + 1) @(negedge clk);
        rst_n = 1'b1;
      end

      quiet();
      if (chance(bus_rate)) access ();
      rec_valid = chance(rec_rate);
      rec = rand_rec();
      pulse_rec_valid = chance(pulse_rate);
      pulse_rec = rand_rec();
      awready = chance(aw_rate);
      wready = chance(w_rate);
      bvalid = resp_allowed && chance(resp_rate);
      bresp = chance(err_rate) ? 2'(rand64() % 3 + 1) : 2'b00;
      @(negedge clk);
    end

    if (takes < 20000 || okays < 15000 || errors < 100 || stale < 100 || full_drops < 1000 ||
        ovf_drops < 1000 || err_drops < 500 || discards < 500 || rearms < 50 ||
        waits_four < 500 || aw_stalls < 5000 || w_stalls < 5000 || wr_reads < 1000 ||
        mid_resets < 15) begin
      $display("FAIL %s: too little activity: %0d takes, %0d okays, %0d errors, %0d stale", Name,
               takes, okays, errors, stale);
      $display("FAIL %s: %0d full, %0d overflow, %0d error drops, %0d discards, %0d rearms", Name,
               full_drops, ovf_drops, err_drops, discards, rearms);
      $display("FAIL %s: %0d waits at four, %0d AW and %0d W stalls, %0d reads, %0d resets", Name,
               waits_four, aw_stalls, w_stalls, wr_reads, mid_resets);
      $fatal(1);
    end else begin
      $display("%s: %0d takes, %0d okays, %0d errors, %0d stale responses", Name, takes, okays,
               errors, stale);
      $display("%s: %0d full, %0d overflow and %0d error drops, %0d discards, %0d rearms", Name,
               full_drops, ovf_drops, err_drops, discards, rearms);
      $display("%s: %0d waits at four in flight, %0d AW and %0d W stalls, %0d RING_WR reads", Name,
               waits_four, aw_stalls, w_stalls, wr_reads);
      $display("%s: %0d resets in the middle of a burst", Name, mid_resets);
      $display("PASS %s", Name);
      $finish;
    end
  end

  // Watchdog
  int unsigned wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > 2 * Cycles) begin
      $display("FAIL %s: watchdog", Name);
      $fatal(1);
    end
  end

endmodule

// Random traffic through the ring writer's pointer logic with the proof's properties in
// simulation: record heads, a busy burst engine, OKAY and error responses, re-arming, a slow
// and a fast reader, and several ring sizes
module tb_ring_ptr;

  localparam string Name = "ring_ptr_sim";
  localparam int unsigned Cycles = 300000;
  localparam int unsigned IdxW = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic enable;
  logic rearm;
  logic [4:0] size;
  logic [IdxW-1:0] rd_step;
  logic head_valid;
  logic engine_free;
  logic resp_valid;
  logic resp_okay;
  logic pop;
  logic take;
  logic [IdxW-1:0] wr;
  logic [IdxW-1:0] rd;
  logic [2:0] flight;
  logic stopped;
  logic drop_full;
  logic drop_err;
  logic discard;
  logic resp_drop;

  always #5 clk = !clk;

  fv_ring_ptr_top #(
      .IDX_W   (IdxW),
      .SIZE_MAX(20)
  ) u_top (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .rearm_i      (rearm),
      .size_i       (size),
      .rd_step_i    (rd_step),
      .head_valid_i (head_valid),
      .engine_free_i(engine_free),
      .resp_valid_i (resp_valid),
      .resp_okay_i  (resp_okay),
      .pop_o        (pop),
      .take_o       (take),
      .wr_o         (wr),
      .rd_o         (rd),
      .flight_o     (flight),
      .stopped_o    (stopped),
      .drop_full_o  (drop_full),
      .drop_err_o   (drop_err),
      .discard_o    (discard),
      .resp_drop_o  (resp_drop)
  );

  // xorshift64, the same stream in both simulators
  longint unsigned rng = 64'h0123_4567_89ab_cdef;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic bit chance(int unsigned per_mille);
    return rand64() % 1000 < longint'(per_mille);
  endfunction

  // Bursts in flight as the bus sees them, and what happened
  int outstanding = 0;
  int takes = 0;
  int okays = 0;
  int stale_drops = 0;
  int full_drops = 0;
  int err_drops = 0;
  int discards = 0;
  int waits_four = 0;
  int rearms = 0;
  int max_unread = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(take) - int'(resp_valid);
      if (take) takes++;
      if (resp_valid && resp_okay && !resp_drop) okays++;
      if (resp_drop) stale_drops++;
      if (drop_full) full_drops++;
      if (drop_err) err_drops++;
      if (discard) discards++;
      if (head_valid && !pop && flight == 3'd4) waits_four++;
      if (rearm && stopped) rearms++;
      if (int'(wr - rd) > max_unread) max_unread = int'(wr - rd);
    end
  end

  initial begin
    automatic int unsigned read_rate = 500;
    automatic int unsigned resp_rate = 300;
    automatic int unsigned err_rate = 10;
    automatic bit first = 1'b1;
    enable = 1'b0;
    rearm = 1'b0;
    size = 5'd2;
    rd_step = '0;
    head_valid = 1'b0;
    engine_free = 1'b0;
    resp_valid = 1'b0;
    resp_okay = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // a new ring size only across a reset, with the writer disabled in the first cycle
      if (cycle % 30000 == 29999) begin
        rst_n = 1'b0;
        resp_valid = 1'b0;
        head_valid = 1'b0;
        enable = 1'b0;
        @(negedge clk);
        size  = chance(150) ? 5'd20 : 5'(rand64() % 6 + 1);
        rst_n = 1'b1;
        first = 1'b1;
      end
      if (cycle % 3000 == 0) begin
        read_rate = int'(rand64() % 1000);
        resp_rate = int'(rand64() % 900) + 100;
        err_rate  = chance(500) ? 0 : int'(rand64() % 60);
      end

      enable = first ? 1'b0 : (enable ? !chance(2) : chance(50));
      first = 1'b0;
      head_valid = chance(700);
      engine_free = chance(600);
      resp_valid = outstanding > 0 && chance(resp_rate);
      resp_okay = !chance(err_rate);
      rearm = chance(30);
      rd_step = chance(read_rate) ? IdxW'(rand64() % (longint'(wr - rd) + 1)) : '0;
      @(negedge clk);
    end

    if (takes < 10000 || okays < 5000 || stale_drops < 200 || full_drops < 1000 ||
        err_drops < 200 || discards < 200 || waits_four < 100 || rearms < 50) begin
      $display("FAIL %s: too little activity: %0d takes, %0d okays, %0d response drops,", Name,
               takes, okays, stale_drops);
      $display("FAIL %s: %0d full drops, %0d error drops, %0d discards, %0d waits, %0d rearms",
               Name, full_drops, err_drops, discards, waits_four, rearms);
      $fatal(1);
    end else begin
      $display("%s: %0d takes, %0d okays, %0d response drops, %0d full drops, %0d error drops",
               Name, takes, okays, stale_drops, full_drops, err_drops);
      $display("%s: %0d discards, %0d waits at four in flight, %0d rearms, %0d most unread", Name,
               discards, waits_four, rearms, max_unread);
      $display("PASS %s", Name);
      $finish;
    end
  end

  // Watchdog
  int unsigned wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > Cycles + 1000) begin
      $display("FAIL %s: watchdog", Name);
      $fatal(1);
    end
  end

endmodule

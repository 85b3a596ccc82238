// Testbench of bg_ppm against the model's records: drives the stimulus beats with or without gaps,
// holds the record port as the stimulus says, and compares every record in order.
module tb_bg_ppm #(
    parameter string NAME = "ppm",
    parameter string DIR = "build/ppm/offsets",
    parameter int unsigned LATENCY = 26,
    parameter int unsigned WATCHDOG = 2_000_000
);

  import bg_pkg::*;

  logic        clk;
  logic        rst_n;
  bg_glb_t     glb;
  logic        req_valid;
  logic        req_ready;
  bg_ppm_req_t req;
  logic        rec_valid;
  logic        rec_ready;
  bg_rec_t     rec;

  bg_ppm dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .glb_i      (glb),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready),
      .rec_o      (rec)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bg_rec_t exp_rec           [$];
  int      n_rec;
  int      errors;
  longint  cycle;
  int      hold;
  bit      gaps;
  bit      latency_armed;
  longint  latency_start;
  bit      latency_done;
  bit      done;
  logic    rst_d;
  int      resets;
  int      first_cycle_beats;

  task automatic load_expected();
    int fd;
    bg_rec_t r;
    fd = $fopen({DIR, "/rec.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/rec.txt", NAME, DIR);
    while ($fscanf(fd, "%h", r) == 1) exp_rec.push_back(r);
    $fclose(fd);
  endtask

  // Record checks and record backpressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_d <= rst_n;
    // A beat presented in the first cycle after reset is not taken in that cycle
    if (rst_n && !rst_d && req_valid) begin
      first_cycle_beats++;
      if (req_ready) begin
        $display("FAIL %s: beat taken in the first cycle after reset", NAME);
        errors++;
      end
    end
    case (hold)
      1: rec_ready <= 1'b0;
      2: rec_ready <= 1'b1;
      default: rec_ready <= ($urandom_range(0, 99) < 70);
    endcase
    if (!rst_n && (rec_valid || req_ready)) begin
      $display("FAIL %s: handshake active during reset", NAME);
      errors++;
    end
    if (rst_n && req_valid && req_ready && req.point == 4'd15 && latency_armed) begin
      latency_start <= cycle;
      latency_armed <= 1'b0;
      latency_done  <= 1'b0;
    end
    if (rst_n && rec_valid && !latency_armed && !latency_done && latency_start >= 0) begin
      latency_done <= 1'b1;
      if (cycle - latency_start != longint'(LATENCY)) begin
        $display("FAIL %s: record after %0d cycles, specified %0d", NAME, cycle - latency_start,
                 LATENCY);
        errors++;
      end else begin
        $display("%s: lone pulse record after %0d cycles", NAME, cycle - latency_start);
      end
    end
    if (rst_n && rec_valid && rec_ready) begin
      if (n_rec >= exp_rec.size()) begin
        $display("FAIL %s: extra record %h", NAME, rec);
        errors++;
      end else if (rec !== exp_rec[n_rec]) begin
        $display("FAIL %s: record %0d differs\n  got %h\n  exp %h", NAME, n_rec, rec,
                 exp_rec[n_rec]);
        errors++;
      end
      n_rec++;
    end
    if (errors > 10) begin
      $display("FAIL %s: too many errors", NAME);
      $finish;
    end
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL %s: watchdog at cycle %0d (records %0d/%0d)", NAME, cycle, n_rec,
               exp_rec.size());
      $fatal(1);
    end
  end

  task automatic send_beat(int fd);
    logic [63:0] f[13];
    for (int i = 0; i < 13; i++) begin
      if ($fscanf(fd, "%h", f[i]) != 1) $fatal(1, "FAIL %s: short beat line", NAME);
    end
    @(negedge clk);
    if (gaps && $urandom_range(0, 99) < 30) repeat ($urandom_range(1, 4)) @(negedge clk);
    req           = '0;
    req.slot      = f[0][4:0];
    req.seq       = f[1][15:0];
    req.parity    = f[2][0];
    req.ts.sec    = f[3][47:0];
    req.ts.ns     = f[4][31:0];
    req.ts.frac   = f[5][15:0];
    req.pulse     = f[6][3:0];
    req.sub       = f[7][31:0];
    req.ref_phase = f[8][31:0];
    req.point     = f[9][3:0];
    req.last      = f[10][0];
    req.c.re      = f[11][31:0];
    req.c.im      = f[12][31:0];
    req_valid     = 1'b1;
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    req_valid <= 1'b0;
  endtask

  initial begin
    int fd;
    string kind;
    logic [63:0] a;
    logic [63:0] b;
    logic [15:0] offsets[8];
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    glb = '0;
    errors = 0;
    resets = 0;
    first_cycle_beats = 0;
    cycle = 0;
    n_rec = 0;
    hold = 0;
    gaps = 1'b1;
    latency_armed = 1'b0;
    latency_done = 1'b1;
    latency_start = -1;
    done = 1'b0;
    load_expected();
    fd = $fopen({DIR, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no %s/stim.txt", NAME, DIR);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    while (!done) begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "FAIL %s: stimulus ends without E", NAME);
      case (kind)
        "G": begin
          void'($fscanf(fd, "%h %h", a, b));
          for (int i = 0; i < 8; i++) void'($fscanf(fd, "%h", offsets[i]));
          // Nonblocking, so a beat accepted at this edge still sees the old settings
          glb.ppm_en   <= a[0];
          glb.ppm_noff <= b[2:0];
          for (int i = 0; i < 8; i++) glb.ppm_offset[i] <= offsets[i];
        end
        "H": begin
          void'($fscanf(fd, "%h", a));
          hold = int'(a);
        end
        "M": begin
          void'($fscanf(fd, "%h", a));
          gaps = a[0];
        end
        "I": begin
          void'($fscanf(fd, "%h", a));
          repeat (int'(a)) @(posedge clk);
        end
        "L": begin
          latency_armed = 1'b1;
        end
        "R": begin
          void'($fscanf(fd, "%h %h", a, b));
          while (n_rec < int'(a)) @(posedge clk);
          repeat (int'(b)) @(posedge clk);
          rst_n <= 1'b0;
          resets++;
          repeat (4) @(posedge clk);
          // The next beat is driven in the first cycle after reset
          rst_n <= 1'b1;
        end
        "B": send_beat(fd);
        "E": done = 1'b1;
        default: $fatal(1, "FAIL %s: bad stimulus item %s", NAME, kind);
      endcase
    end
    hold = 2;
    while (n_rec < exp_rec.size()) @(posedge clk);
    repeat (200) @(posedge clk);
    if (resets > 0 && first_cycle_beats == 0) begin
      $display("FAIL %s: no beat was presented in the first cycle after a reset", NAME);
      errors++;
    end
    if (!latency_done) begin
      $display("FAIL %s: latency check armed but no record seen", NAME);
      errors++;
    end
    if (errors == 0 && n_rec == exp_rec.size()) begin
      $display("PASS %s (%0d records, %0d cycles)", NAME, n_rec, cycle);
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule

// One bg_cordic configuration: bit-exact against an integer model of the specified algorithm,
// and within the derived error bound of atan2, hypot and rotation in real arithmetic
module tb_bg_cordic_unit #(
    parameter int unsigned        IN_W        = 16,
    parameter int unsigned        ANGLE_W     = 16,
    parameter int unsigned        ITER        = 16,
    parameter int unsigned        GUARD       = 2,
    parameter int unsigned        ANGLE_GUARD = 4,
    parameter int unsigned        RESULTS     = 3000,
    parameter logic        [31:0] SEED        = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned interval_checks_o,
    output int unsigned latency_checks_o,
    output int unsigned zeros_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_cordic";
  localparam int unsigned OutW = IN_W + 2;
  localparam int unsigned ZW = ANGLE_W + ANGLE_GUARD;
  localparam real Pi = 3.14159265358979323846;

  typedef logic [15:0] tag_t;

  typedef struct {
    bit     rotate;
    longint x;
    longint y;
    longint angle;
    tag_t   tag;
    longint accept_cycle;
    longint rx;
    longint ry;
    longint rangle;
    bit     zero;
  } item_t;

  logic                      req_valid;
  logic                      req_ready;
  logic                      req_rotate;
  logic signed [   IN_W-1:0] req_x;
  logic signed [   IN_W-1:0] req_y;
  logic        [ANGLE_W-1:0] req_angle;
  tag_t                      req_tag;
  logic                      rsp_valid;
  logic                      rsp_ready;
  logic signed [   OutW-1:0] rsp_x;
  logic signed [   OutW-1:0] rsp_y;
  logic        [ANGLE_W-1:0] rsp_angle;
  logic                      rsp_zero;
  tag_t                      rsp_tag;

  bg_cordic #(
      .IN_W       (IN_W),
      .ANGLE_W    (ANGLE_W),
      .ITER       (ITER),
      .GUARD      (GUARD),
      .ANGLE_GUARD(ANGLE_GUARD),
      .TAG_T      (tag_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_rotate_i(req_rotate),
      .req_x_i     (req_x),
      .req_y_i     (req_y),
      .req_angle_i (req_angle),
      .req_tag_i   (req_tag),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_x_o     (rsp_x),
      .rsp_y_o     (rsp_y),
      .rsp_angle_o (rsp_angle),
      .rsp_zero_o  (rsp_zero),
      .rsp_tag_o   (rsp_tag)
  );

  // Reference: atan(2^-i) in turns from real arithmetic, rounded to 40 bits and then to ZW bits
  longint unsigned atan_table[ITER];

  initial begin
    for (int i = 0; i < ITER; i++) begin
      automatic real turns = $atan(1.0 / (2.0 ** i)) / (2.0 * Pi);
      automatic longint unsigned full = longint'($floor(turns * (2.0 ** 40) + 0.5));
      atan_table[i] = (full + (64'd1 << (40 - ZW - 1))) >> (40 - ZW);
    end
  end

  // Reference: the specified algorithm in 64-bit integers
  function automatic void model(ref item_t item);
    longint unsigned zmask = (64'd1 << ZW) - 1;
    longint x = item.x <<< GUARD;
    longint y = item.y <<< GUARD;
    longint unsigned z = 0;
    bit flip;
    if (item.rotate) begin
      flip = item.angle[ANGLE_W-1] ^ item.angle[ANGLE_W-2];
      z = longint'(item.angle) << ANGLE_GUARD;
    end else begin
      flip = item.x < 0;
    end
    if (flip) begin
      x = -x;
      y = -y;
      z = (z + (64'd1 << (ZW - 1))) & zmask;
    end
    for (int i = 0; i < ITER; i++) begin
      bit ccw = item.rotate ? z[ZW-1] == 1'b0 : y < 0;
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (ccw) begin
        x = x - ys;
        y = y + xs;
        z = (z - atan_table[i]) & zmask;
      end else begin
        x = x + ys;
        y = y - xs;
        z = (z + atan_table[i]) & zmask;
      end
    end
    item.zero = item.x == 0 && item.y == 0;
    item.rx = (x + (64'sd1 <<< (GUARD - 1))) >>> GUARD;
    item.ry = (y + (64'sd1 <<< (GUARD - 1))) >>> GUARD;
    item.rangle = longint'(((z + (64'd1 << (ANGLE_GUARD - 1))) & zmask) >> ANGLE_GUARD);
    if (item.zero && !item.rotate) item.rangle = 0;
  endfunction

  // Accuracy against real arithmetic, bounds from convergence, table and truncation errors
  real gain;
  real converge;
  real worst_angle_lsb;
  real worst_magnitude_lsb;
  real worst_rotate_lsb;

  initial begin
    gain = 1.0;
    converge = 1.0;
    for (int i = 0; i < ITER; i++) begin
      gain = gain * $sqrt(1.0 + converge * converge);
      if (i < ITER - 1) converge = converge / 2.0;
    end
    converge = $atan(converge) / (2.0 * Pi);
    worst_angle_lsb = 0.0;
    worst_magnitude_lsb = 0.0;
    worst_rotate_lsb = 0.0;
  end

  function automatic void check_accuracy(item_t item, longint rx, longint ry, longint rangle);
    real x = real'(item.x);
    real y = real'(item.y);
    real magnitude = $sqrt(x * x + y * y);
    real truncation = real'(2 * ITER + 2) / (2.0 ** GUARD);
    if (magnitude == 0.0) return;
    if (!item.rotate) begin
      real theta = $atan2(y, x) / (2.0 * Pi);
      real error = real'(rangle) / (2.0 ** ANGLE_W) - theta;
      real angle_bound = converge + ITER * (1.0 / (2.0 ** ZW)) + 0.5 / (2.0 ** ANGLE_W) +
          truncation / magnitude / (2.0 * Pi);
      real magnitude_error = real'(rx) - gain * magnitude;
      real magnitude_bound = gain * truncation + 1.0 + gain * magnitude * (1.0 - $cos(
          2.0 * Pi * converge
      ));
      while (error >= 0.5) error = error - 1.0;
      while (error < -0.5) error = error + 1.0;
      if (error < 0.0) error = -error;
      if (magnitude_error < 0.0) magnitude_error = -magnitude_error;
      if (error > angle_bound || magnitude_error > magnitude_bound) begin
        bg_fail(Test, $sformatf(
                "IN_W %0d: vector (%0d, %0d) gave angle %0d magnitude %0d, errors %g turn %g",
                IN_W,
                item.x,
                item.y,
                rangle,
                rx,
                error,
                magnitude_error
                ));
      end
      if (magnitude >= 2.0 ** (IN_W - 2)) begin
        if (error * (2.0 ** ANGLE_W) > worst_angle_lsb) worst_angle_lsb = error * (2.0 ** ANGLE_W);
        if (magnitude_error > worst_magnitude_lsb) worst_magnitude_lsb = magnitude_error;
      end
    end else begin
      real alpha = 2.0 * Pi * real'(item.angle) / (2.0 ** ANGLE_W);
      real ex = gain * (x * $cos(alpha) - y * $sin(alpha));
      real ey = gain * (x * $sin(alpha) + y * $cos(alpha));
      real bound = gain * magnitude * 2.0 * Pi * (converge + ITER * (1.0 / (2.0 ** ZW))) +
          gain * truncation + 1.0;
      real error_x = real'(rx) - ex;
      real error_y = real'(ry) - ey;
      if (error_x < 0.0) error_x = -error_x;
      if (error_y < 0.0) error_y = -error_y;
      if (error_x > bound || error_y > bound) begin
        bg_fail(Test, $sformatf(
                "IN_W %0d: (%0d, %0d) turned by %0d gave (%0d, %0d), expected (%g, %g)",
                IN_W,
                item.x,
                item.y,
                item.angle,
                rx,
                ry,
                ex,
                ey
                ));
      end
      if (error_x > worst_rotate_lsb) worst_rotate_lsb = error_x;
      if (error_y > worst_rotate_lsb) worst_rotate_lsb = error_y;
    end
  endfunction

  // Requests: random, small, axis and corner vectors, and quadrant-edge angles
  localparam longint Max = (64'sd1 <<< (IN_W - 1)) - 1;
  localparam longint Min = -(64'sd1 <<< (IN_W - 1));

  bg_rng rng;

  function automatic longint pick_coordinate(int unsigned kind);
    case (kind)
      0: return 0;
      1: return rng.chance(50) ? Min : Max;
      2: return longint'(rng.below(16)) - 8;
      default: return longint'(rng.below(1 << IN_W)) + Min;
    endcase
  endfunction

  function automatic longint pick_angle();
    longint quarter = 64'sd1 <<< (ANGLE_W - 2);
    case (rng.below(
        4
    ))
      0: return quarter * longint'(rng.below(4));
      1: return (quarter * (longint'(rng.below(4)) + 1) - 1) & ((64'sd1 <<< ANGLE_W) - 1);
      default: return longint'(rng.below(1 << ANGLE_W));
    endcase
  endfunction

  // Driver, scoreboard, and the interval and latency checks at full rate
  item_t       pending         [$];
  item_t       next_item;
  longint      cycle;
  longint      last_accept;
  longint      valid_run;
  longint      ready_run;
  bit          response_seen;
  int unsigned results;
  int unsigned interval_checks;
  int unsigned latency_checks;
  int unsigned zeros;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned phase_left;
  tag_t        next_tag;

  assign done_o = results >= RESULTS;
  assign interval_checks_o = interval_checks;
  assign latency_checks_o = latency_checks;
  assign zeros_o = zeros;

  function automatic void new_request();
    int unsigned kind = rng.below(10);
    next_item.rotate = rng.chance(50);
    next_item.x = pick_coordinate(kind < 1 ? 0 : kind < 2 ? 1 : kind < 3 ? 2 : 3);
    next_item.y = pick_coordinate(rng.below(10) < 1 ? 0 : kind < 2 ? 1 : kind < 3 ? 2 : 3);
    next_item.angle = pick_angle();
    next_item.tag = next_tag;
    next_tag++;
  endfunction

  initial begin
    rng = new(SEED);
    results = 0;
    interval_checks = 0;
    latency_checks = 0;
    zeros = 0;
    cycle = 0;
    phase_left = 0;
    next_tag = '0;
    req_valid = 1'b0;
    rsp_ready = 1'b0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        req_valid <= 1'b0;
        rsp_ready <= 1'b0;
        pending.delete();
        response_seen = 0;
        valid_run = 0;
        ready_run = 0;
        last_accept = -1000;
      end else begin
        cycle++;

        // Response side: fixed latency when the output was never stalled, then compare
        if (rsp_valid) begin
          if (pending.size() == 0) bg_fail(Test, "response without a request");
          if (!response_seen) begin
            automatic longint latency = cycle - pending[0].accept_cycle;
            response_seen = 1;
            if (latency < longint'(ITER) + 2) bg_fail(Test, $sformatf("latency %0d", latency));
            if (ready_run >= latency && latency != longint'(ITER) + 2) begin
              bg_fail(Test, $sformatf("latency %0d with the output free", latency));
            end
            if (ready_run >= latency) latency_checks++;
          end
          if (rsp_ready) begin
            automatic item_t item = pending.pop_front();
            if (rsp_x != OutW'(item.rx) || rsp_y != OutW'(item.ry) ||
                rsp_angle != ANGLE_W'(item.rangle) || rsp_zero != item.zero ||
                rsp_tag != item.tag) begin
              bg_fail(Test, $sformatf(
                      "IN_W %0d %s (%0d, %0d) angle %0d: got (%0d, %0d) %0d zero %0b tag %0d, expected (%0d, %0d) %0d zero %0b tag %0d",
                      IN_W,
                      item.rotate ? "rotate" : "vector",
                      item.x,
                      item.y,
                      item.angle,
                      rsp_x,
                      rsp_y,
                      rsp_angle,
                      rsp_zero,
                      rsp_tag,
                      item.rx,
                      item.ry,
                      item.rangle,
                      item.zero,
                      item.tag
                      ));
            end
            check_accuracy(item, longint'(rsp_x), longint'(rsp_y), longint'(rsp_angle));
            if (item.zero) zeros++;
            results++;
            response_seen = 0;
            if (results == RESULTS) begin
              $display(
                  "INFO tb_bg_cordic IN_W %0d ANGLE_W %0d ITER %0d: worst angle error %.3f LSB, magnitude %.3f LSB, rotation %.3f LSB",
                  IN_W, ANGLE_W, ITER, worst_angle_lsb, worst_magnitude_lsb, worst_rotate_lsb);
            end
          end
        end

        // Request side: an accepted request goes to the scoreboard
        valid_run = req_valid ? valid_run + 1 : 0;
        ready_run = rsp_ready ? ready_run + 1 : 0;
        if (req_valid && req_ready) begin
          automatic longint interval = cycle - last_accept;
          if (interval < longint'(ITER) + 1)
            bg_fail(Test, $sformatf("accept interval %0d", interval));
          if (valid_run > interval && ready_run > interval) begin
            if (interval != longint'(ITER) + 1) begin
              bg_fail(Test, $sformatf("accept interval %0d at full rate", interval));
            end
            interval_checks++;
          end
          next_item.accept_cycle = cycle;
          model(next_item);
          pending.push_back(next_item);
          last_accept = cycle;
        end

        // Traffic phases: each side 20, 60 or 100 percent active
        if (phase_left == 0) begin
          phase_left  = 200;
          in_percent  = rng.chance(50) ? 100 : rng.chance(50) ? 60 : 20;
          out_percent = rng.chance(50) ? 100 : rng.chance(50) ? 60 : 20;
        end
        phase_left--;

        if (!(req_valid && !req_ready)) begin
          new_request();
          req_valid <= rng.chance(in_percent);
        end
        req_rotate <= next_item.rotate;
        req_x <= IN_W'(next_item.x);
        req_y <= IN_W'(next_item.y);
        req_angle <= ANGLE_W'(next_item.angle);
        req_tag <= next_item.tag;
        rsp_ready <= rng.chance(out_percent);
      end
    end
  end

endmodule

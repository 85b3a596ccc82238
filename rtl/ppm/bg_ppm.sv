// Data-pulse demodulator. We store a pulse's 16 points in one of two banks as they arrive, then
// interpolate at the tracking point and at the eight nominal offsets, one position per cycle, and
// project each offset's point onto the carrier phase expected for it. The tracking point also
// goes to a vectoring CORDIC, and each record leaves through a small FIFO that drops, not stalls.
module bg_ppm #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type glb_t = bg_pkg::bg_glb_t,
    parameter type req_t = bg_pkg::bg_ppm_req_t,
    parameter type rec_t = bg_pkg::bg_rec_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the PPM settings are used
    input  glb_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic req_valid_i,
    output logic req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the time fraction and high seconds are not recorded
    input  req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rec_valid_o,
    input  logic rec_ready_i,
    output rec_t rec_o
);

  import bg_pkg::*;

  localparam int unsigned Offsets = BG_NOTCHES;
  localparam int unsigned Issues = Offsets + 1;
  localparam int unsigned CordicIter = 14;
  localparam logic [BG_POINT_W-1:0] LastPoint = BG_POINT_W'(BG_POINTS - 1);
  localparam logic [22:0] TenthQ26 = 23'd6710886;
  localparam logic signed [24:0] PosMax = 25'sd983039;
  localparam int unsigned MetricW = 34;
  localparam int unsigned DropW = 6;
  localparam int unsigned OffsetW = $clog2(Offsets);
  localparam int unsigned OqW = 16;
  localparam int unsigned ExpW = 5;
  localparam int unsigned ScaledW = 12;
  // Point store: two banks of 16 complex points, {re, im} of 32 bits each
  localparam int unsigned PointW = 64;
  localparam int unsigned StoreDepth = 2 * BG_POINTS;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);

  // Context of a pulse, kept until its record leaves
  typedef struct packed {
    logic [BG_SLOT_W-1:0]  slot;
    logic [BG_SEQ_W-1:0]   seq;
    logic                  parity;
    logic [BG_NS_W-1:0]    ts_ns;
    logic [31:0]           ts_sec;
    logic [BG_PULSE_W-1:0] pulse;
    logic                  en;
    logic [OffsetW-1:0]    noff;
    logic [15:0]           ref16;
  } ctx_t;

  // Input and point store
  logic                  live_q;
  logic                  accept;
  logic                  collecting_q;
  logic [BG_POINT_W-1:0] next_point_q;
  logic                  bank_q;
  logic                  launch;
  logic                  ctx_sel_q;
  ctx_t                  ctx_q        [      2];
  logic [          15:0] iss_sub_q;
  logic [          15:0] iss_off_q    [Offsets];
  logic                  iss_bank_q;
  logic                  iss_ctx_q;
  logic                  iss_active_q;
  logic [           3:0] iss_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign req_ready_o = live_q;
  assign accept = req_valid_i && req_ready_o;
  assign launch = accept && collecting_q && (req_i.point == LastPoint) &&
      (next_point_q == LastPoint);

  // Pulse collection: point 0 starts a pulse, any beat out of order ends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collecting_q <= 1'b0;
      next_point_q <= '0;
      bank_q       <= 1'b0;
      ctx_sel_q    <= 1'b0;
      iss_active_q <= 1'b0;
      iss_count_q  <= '0;
    end else begin
      if (accept) begin
        if (req_i.point == '0) begin
          collecting_q <= 1'b1;
          next_point_q <= 4'd1;
        end else if (collecting_q && req_i.point == next_point_q && !launch) begin
          next_point_q <= next_point_q + 1'b1;
        end else begin
          collecting_q <= 1'b0;
        end
      end
      if (launch) begin
        bank_q       <= ~bank_q;
        ctx_sel_q    <= ~ctx_sel_q;
        iss_active_q <= 1'b1;
        iss_count_q  <= '0;
      end else if (iss_active_q) begin
        iss_count_q <= iss_count_q + 1'b1;
        if (iss_count_q == 4'(Issues - 1)) begin
          iss_active_q <= 1'b0;
        end
      end
    end
  end

  // Settings and header of the pulse, taken with its last point
  always_ff @(posedge clk_i) begin
    if (launch) begin
      ctx_q[ctx_sel_q].slot   <= req_i.slot;
      ctx_q[ctx_sel_q].seq    <= req_i.seq;
      ctx_q[ctx_sel_q].parity <= req_i.parity;
      ctx_q[ctx_sel_q].ts_ns  <= req_i.ts.ns;
      ctx_q[ctx_sel_q].ts_sec <= req_i.ts.sec[31:0];
      ctx_q[ctx_sel_q].pulse  <= req_i.pulse;
      ctx_q[ctx_sel_q].en     <= glb_i.ppm_en;
      ctx_q[ctx_sel_q].noff   <= glb_i.ppm_noff;
      ctx_q[ctx_sel_q].ref16  <= 16'((req_i.ref_phase + 32'h0000_8000) >> 16);
      iss_sub_q               <= req_i.sub[31:16];
      iss_bank_q              <= bank_q;
      iss_ctx_q               <= ctx_sel_q;
      for (int i = 0; i < Offsets; i++) begin
        iss_off_q[i] <= glb_i.ppm_offset[i];
      end
    end
  end

  // Two copies of the point store give the two points of an interpolation in one read
  logic [    PointW-1:0] point_a;
  logic [    PointW-1:0] point_b;
  logic                  read;
  logic [StoreAddrW-1:0] read_addr_a;
  logic [StoreAddrW-1:0] read_addr_b;

  bg_ram_tp #(
      .DEPTH(StoreDepth),
      .WIDTH(PointW)
  ) u_points_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (accept),
      .waddr_i({bank_q, req_i.point}),
      .wdata_i({req_i.c.re, req_i.c.im}),
      .re_i   (read),
      .raddr_i(read_addr_a),
      .rdata_o(point_a)
  );

  bg_ram_tp #(
      .DEPTH(StoreDepth),
      .WIDTH(PointW)
  ) u_points_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (accept),
      .waddr_i({bank_q, req_i.point}),
      .wdata_i({req_i.c.re, req_i.c.im}),
      .re_i   (read),
      .raddr_i(read_addr_b),
      .rdata_o(point_b)
  );

  // Stage A: position of the tracking point (issue 0) or offset i (issue i + 1)
  logic signed [15:0] offset;
  logic signed [24:0] position;
  logic        [19:0] pos_clamped;

  assign offset = (iss_count_q == '0) ? 16'sd0 : $signed(iss_off_q[3'(iss_count_q-1'b1)]);
  assign position = 25'sd524288 + 25'($unsigned(iss_sub_q)) + (25'(offset) <<< 6);
  assign pos_clamped = (position < 0) ? 20'd0 : (position > PosMax) ? 20'(PosMax) : position[19:0];
  assign read = iss_active_q;
  assign read_addr_a = {iss_bank_q, pos_clamped[19:16]};
  assign read_addr_b = {iss_bank_q, pos_clamped[19:16] + 4'd1};

  // Stage valid, issue number and context, carried down the pipeline
  localparam int unsigned Stages = 9;
  logic        [Stages-1:0] valid_q;
  logic        [       3:0] issue_q   [    Stages];
  logic                     sel_q     [    Stages];
  logic        [   OqW-1:0] oq_q      [2:Stages-1];

  logic signed [      38:0] oq_prod_a;
  logic        [   OqW-1:0] oq_b;
  logic        [      15:0] frac_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], iss_active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q[0] <= iss_count_q;
    sel_q[0]   <= iss_ctx_q;
    for (int s = 1; s < Stages; s++) begin
      issue_q[s] <= issue_q[s-1];
      sel_q[s]   <= sel_q[s-1];
    end
    oq_q[2] <= oq_b;
    for (int s = 3; s < Stages; s++) begin
      oq_q[s] <= oq_q[s-1];
    end
    oq_prod_a <= 39'(offset) * $signed({1'b0, TenthQ26});
    frac_a    <= pos_clamped[15:0];
  end

  // Stage B: difference of the two points and the offset's carrier phase
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  logic signed [        39:0] oq_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [        32:0] diff_re_b;
  logic signed [        32:0] diff_im_b;
  logic signed [BG_GRP_W-1:0] base_re_b;
  logic signed [BG_GRP_W-1:0] base_im_b;
  logic        [        15:0] frac_b;

  assign oq_round = 40'(oq_prod_a) + 40'sd131072;

  always_ff @(posedge clk_i) begin
    diff_re_b <= 33'($signed(point_b[63:32])) - 33'($signed(point_a[63:32]));
    diff_im_b <= 33'($signed(point_b[31:0])) - 33'($signed(point_a[31:0]));
    base_re_b <= point_a[63:32];
    base_im_b <= point_a[31:0];
    frac_b    <= frac_a;
    oq_b      <= oq_round[33:18];
  end

  // Stage C: interpolation products, split at bit 16 of the difference, and the table index
  logic signed [        33:0] part_hi_c   [2];
  logic signed [        33:0] part_lo_c   [2];
  logic signed [BG_GRP_W-1:0] base_re_c;
  logic signed [BG_GRP_W-1:0] base_im_c;
  logic        [        15:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */  // the index keeps the top ten bits
  logic        [        15:0] angle_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         9:0] index_c;

  assign angle = ctx_q[sel_q[1]].ref16 - oq_b;
  assign angle_round = angle + 16'd32;

  always_ff @(posedge clk_i) begin
    part_hi_c[0] <= $signed(diff_re_b[32:16]) * $signed({1'b0, frac_b});
    part_lo_c[0] <= $signed({1'b0, diff_re_b[15:0]}) * $signed({1'b0, frac_b});
    part_hi_c[1] <= $signed(diff_im_b[32:16]) * $signed({1'b0, frac_b});
    part_lo_c[1] <= $signed({1'b0, diff_im_b[15:0]}) * $signed({1'b0, frac_b});
    base_re_c    <= base_re_b;
    base_im_c    <= base_im_b;
    index_c      <= angle_round[15:6];
  end

  // Stage D: rounded step and the projection phasor
  logic signed [        50:0] step_d     [2];
  logic signed [BG_GRP_W-1:0] base_re_d;
  logic signed [BG_GRP_W-1:0] base_im_d;
  logic signed [        15:0] cos_d;
  logic signed [        15:0] sin_d;
  logic signed [        15:0] quarter_lo;
  logic signed [        15:0] quarter_hi;

  assign quarter_lo = bg_ppm_pkg::quarter_sine({1'b0, index_c[7:0]});
  assign quarter_hi = bg_ppm_pkg::quarter_sine(9'd256 - {1'b0, index_c[7:0]});

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      step_d[c] <= (51'(part_hi_c[c]) <<< 16) + 51'(part_lo_c[c]) + 51'sd32768;
    end
    base_re_d <= base_re_c;
    base_im_d <= base_im_c;
    case (index_c[9:8])
      2'd0: begin
        cos_d <= quarter_hi;
        sin_d <= quarter_lo;
      end
      2'd1: begin
        cos_d <= -quarter_lo;
        sin_d <= quarter_hi;
      end
      2'd2: begin
        cos_d <= -quarter_hi;
        sin_d <= -quarter_lo;
      end
      default: begin
        cos_d <= quarter_lo;
        sin_d <= -quarter_hi;
      end
    endcase
  end

  // Stage E: interpolated point
  /* verilator lint_off UNUSEDSIGNAL */  // the interpolated point lies between two 32-bit points
  logic signed [        34:0] z_re_sum;
  logic signed [        34:0] z_im_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [BG_GRP_W-1:0] z_re_e;
  logic signed [BG_GRP_W-1:0] z_im_e;
  logic signed [        15:0] cos_e;
  logic signed [        15:0] sin_e;

  assign z_re_sum = 35'(base_re_d) + 35'(step_d[0] >>> 16);
  assign z_im_sum = 35'(base_im_d) + 35'(step_d[1] >>> 16);

  always_ff @(posedge clk_i) begin
    z_re_e <= z_re_sum[31:0];
    z_im_e <= z_im_sum[31:0];
    cos_e  <= cos_d;
    sin_e  <= sin_d;
  end

  // Stage F: projection products, split at bit 16 of the point
  logic signed [31:0] proj_hi_f[2];
  logic signed [32:0] proj_lo_f[2];

  always_ff @(posedge clk_i) begin
    proj_hi_f[0] <= $signed(z_re_e[31:16]) * cos_e;
    proj_lo_f[0] <= $signed({1'b0, z_re_e[15:0]}) * cos_e;
    proj_hi_f[1] <= $signed(z_im_e[31:16]) * sin_e;
    proj_lo_f[1] <= $signed({1'b0, z_im_e[15:0]}) * sin_e;
  end

  // Stage G: full products
  logic signed [48:0] proj_g[2];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      proj_g[c] <= (49'(proj_hi_f[c]) <<< 16) + 49'(proj_lo_f[c]);
    end
  end

  // Stage H: metric
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  logic signed [       49:0] proj_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MetricW-1:0] metric_h;

  assign proj_sum = 50'(proj_g[0]) + 50'(proj_g[1]) + 50'sd16384;

  always_ff @(posedge clk_i) begin
    metric_h <= proj_sum[15+:MetricW];
  end

  // Stage I: metrics of the offsets in use, the best one and the largest magnitude
  logic signed [MetricW-1:0] metric_q     [Offsets];
  logic signed [MetricW-1:0] best_q;
  logic        [OffsetW-1:0] best_index_q;
  logic        [    OqW-1:0] best_oq_q;
  logic        [MetricW-2:0] largest_q;
  logic        [MetricW-2:0] magnitude;
  logic        [OffsetW-1:0] offset_index;
  logic                      in_use;
  logic                      first_offset;
  logic                      last_offset;

  assign offset_index = OffsetW'(issue_q[7] - 4'd1);
  assign in_use = offset_index <= ctx_q[sel_q[7]].noff;
  assign first_offset = (issue_q[7] == 4'd1);
  assign last_offset = valid_q[8] && (issue_q[8] == 4'(Issues - 1));
  assign magnitude = (metric_h < 0) ? (MetricW - 1)'(-metric_h) : (MetricW - 1)'(metric_h);

  always_ff @(posedge clk_i) begin
    if (valid_q[7] && issue_q[7] != '0) begin
      metric_q[offset_index] <= metric_h;
      if (first_offset) begin
        best_q       <= metric_h;
        best_index_q <= '0;
        best_oq_q    <= oq_q[7];
        largest_q    <= magnitude;
      end else if (in_use) begin
        if (metric_h > best_q) begin
          best_q       <= metric_h;
          best_index_q <= offset_index;
          best_oq_q    <= oq_q[7];
        end
        if (magnitude > largest_q) begin
          largest_q <= magnitude;
        end
      end
    end
  end

  // Stage J: exponent, then stage K: scaled metrics
  logic [ExpW-1:0] exponent_j;
  logic [     5:0] length;
  logic            scale_j;
  logic            sel_j;

  always_comb begin
    length = '0;
    for (int b = 0; b < MetricW - 1; b++) begin
      if (largest_q[b]) length = 6'(b + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_j <= 1'b0;
    end else begin
      scale_j <= last_offset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_offset) begin
      exponent_j <= (length > 6'd11) ? ExpW'(length - 6'd11) : '0;
      sel_j      <= sel_q[8];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the clamp reads the sign and the high bits only
  function automatic logic signed [ScaledW-1:0] scale12(logic signed [MetricW-1:0] value,
                                                        logic [ExpW-1:0] exponent);
    logic signed [MetricW:0] rounded;
    logic signed [MetricW:0] shifted;
    rounded = (exponent == '0) ? (MetricW + 1)'(value) :
        (MetricW + 1)'(value) + ((MetricW + 1)'(1) <<< (exponent - 1'b1));
    shifted = rounded >>> exponent;
    if (shifted > (MetricW + 1)'(2047)) return 12'sd2047;
    if (shifted < -(MetricW + 1)'(2048)) return -12'sd2048;
    return shifted[11:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [ScaledW-1:0] scaled_q       [Offsets];
  logic        [   ExpW-1:0] exponent_q;
  logic        [OffsetW-1:0] result_index_q;
  logic        [    OqW-1:0] result_oq_q;

  always_ff @(posedge clk_i) begin
    if (scale_j) begin
      for (int i = 0; i < Offsets; i++) begin
        scaled_q[i] <= (3'(i) <= ctx_q[sel_j].noff) ? scale12(metric_q[i], exponent_j) : '0;
      end
      exponent_q     <= exponent_j;
      result_index_q <= best_index_q;
      result_oq_q    <= best_oq_q;
    end
  end

  // Carrier phase of the tracking point
  logic               cordic_req_valid;
  logic               cordic_req_ready;
  logic               cordic_rsp_valid;
  logic signed [33:0] cordic_rsp_x;
  logic signed [33:0] cordic_rsp_y;
  logic        [15:0] cordic_rsp_angle;
  logic               cordic_rsp_zero;
  logic               cordic_rsp_tag;

  assign cordic_req_valid = valid_q[4] && (issue_q[4] == '0);

  bg_cordic #(
      .IN_W   (32),
      .ANGLE_W(16),
      .ITER   (CordicIter),
      .TAG_T  (logic)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (cordic_req_valid),
      .req_ready_o (cordic_req_ready),
      .req_rotate_i(1'b0),
      .req_x_i     (z_re_e),
      .req_y_i     (z_im_e),
      .req_angle_i (16'd0),
      .req_tag_i   (sel_q[4]),
      .rsp_valid_o (cordic_rsp_valid),
      .rsp_ready_i (1'b1),
      .rsp_x_o     (cordic_rsp_x),
      .rsp_y_o     (cordic_rsp_y),
      .rsp_angle_o (cordic_rsp_angle),
      .rsp_zero_o  (cordic_rsp_zero),
      .rsp_tag_o   (cordic_rsp_tag)
  );

  // Phase offset, residual against the best offset, time offset
  logic               phase_valid_q;
  logic               residual_valid_q;
  logic               time_valid_q;
  logic               phase_sel_q;
  logic               residual_sel_q;
  logic               time_sel_q;
  logic signed [15:0] phase_q;
  logic signed [15:0] phase_r_q;
  logic signed [15:0] phase_t_q;
  logic signed [15:0] residual_q;
  logic signed [15:0] time_q;
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  logic signed [19:0] time_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign time_sum = (20'(residual_q) <<< 3) + (20'(residual_q) <<< 1) + 20'sd8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q    <= 1'b0;
      residual_valid_q <= 1'b0;
      time_valid_q     <= 1'b0;
    end else begin
      phase_valid_q    <= cordic_rsp_valid;
      residual_valid_q <= phase_valid_q;
      time_valid_q     <= residual_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    phase_sel_q    <= cordic_rsp_tag;
    phase_q        <= ctx_q[cordic_rsp_tag].ref16 - cordic_rsp_angle;
    residual_sel_q <= phase_sel_q;
    residual_q     <= phase_q - result_oq_q;
    phase_r_q      <= phase_q;
    time_sel_q     <= residual_sel_q;
    time_q         <= time_sum[19:4];
    phase_t_q      <= phase_r_q;
  end

  // Record
  ctx_t             rec_ctx;
  rec_t             record;
  logic             push;
  logic             fifo_in_ready;
  logic [DropW-1:0] drop_count_q;

  assign rec_ctx = ctx_q[time_sel_q];
  assign push    = time_valid_q && rec_ctx.en;

  always_comb begin
    record          = '0;
    record[7:0]     = BG_REC_PULSE;
    record[12:8]    = rec_ctx.slot;
    record[13]      = rec_ctx.parity;
    record[31:16]   = rec_ctx.seq;
    record[41]      = (drop_count_q != '0);
    record[47:42]   = drop_count_q;
    record[50:48]   = result_index_q;
    record[53:51]   = rec_ctx.noff;
    record[58:54]   = exponent_q;
    record[63:60]   = rec_ctx.pulse;
    record[95:64]   = rec_ctx.ts_ns;
    record[127:96]  = rec_ctx.ts_sec;
    record[143:128] = phase_t_q;
    for (int i = 0; i < Offsets; i++) begin
      record[144+12*i+:12] = scaled_q[i];
    end
    record[255:240] = time_q;
  end

  // A record meeting a full FIFO is dropped and counted in the next one that enters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (push) begin
      if (fifo_in_ready) begin
        drop_count_q <= '0;
      end else if (drop_count_q != '1) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  logic [1:0] fifo_count;
  logic       fifo_full;
  logic       fifo_empty;

  bg_fifo #(
      .T    (rec_t),
      .DEPTH(2)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push && fifo_in_ready),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (record),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .out_data_o (rec_o),
      .count_o    (fifo_count),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // Unused outputs of the library units
  logic unused;
  assign unused = ^{cordic_rsp_x, cordic_rsp_y, cordic_rsp_zero, fifo_count, fifo_full,
                    fifo_empty, CFG.ppm_en, rec_ctx.ref16};

`ifndef SYNTHESIS
  ppm_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("bg_ppm: request dropped or changed while waiting");
  ppm_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ))
  else $error("bg_ppm: record dropped or changed while waiting");
  ppm_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !rec_valid_o)
  else $error("bg_ppm: handshake during reset");
  ppm_cordic_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_req_valid |-> cordic_req_ready)
  else $error("bg_ppm: CORDIC request refused");
  ppm_launch_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> !iss_active_q)
  else $error("bg_ppm: launch while the issue is active");
  ppm_result_before_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cordic_rsp_valid |-> !scale_j && cordic_rsp_tag == sel_j)
  else $error("bg_ppm: CORDIC result outside the phase step of its tag");
`endif

endmodule

// Combining datapath of the pulse path, stages 2 to 10: scaling, the alignment phasor, the
// rotated and weighted channel coefficients and their products with the scaled correlations, summed
// into the combined point. Beside it run the point-8 copies for the statistics and, with the E
// channel, the signature term. Every register moves with the pulse path's advance.
module bg_track_combine #(
    parameter int unsigned CHANS = 2
) (
    input  logic                                clk_i,
    input  logic                                advance_i,
    // Stage 1 of the beat
    input  logic signed [ bg_pkg::BG_ACC_W-1:0] c_i          [2*CHANS],
    input  logic signed [                 15:0] rot_i        [2*CHANS],
    input  logic signed [bg_pkg::BG_UWGT_W-1:0] w_i          [2*CHANS],
    input  logic        [                  3:0] pulse_i,
    input  logic        [                  3:0] spacing_mod_i,
    // The point-8 beat at stages 1 and 6
    input  logic                                point8_take_i,
    input  logic                                sig_take_i,
    // Combined point at stage 10, scaled point 8 and the signature term
    output logic signed [                 27:0] y_o          [      2],
    output logic signed [                 23:0] point8_o     [2*CHANS],
    output logic signed [                 26:0] sig_b_o      [      6]
);

  import bg_pkg::*;

  localparam int unsigned Parts = 2 * CHANS;
  localparam int unsigned YW = 28;
  localparam int unsigned VW = 20;
  localparam int unsigned BW = 27;
  localparam bit Signature = (CHANS > 2);

  // Stage 2: scaling, alignment phasor, weights
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  function automatic logic signed [23:0] scale24(logic signed [BG_ACC_W-1:0] value);
    logic signed [BG_ACC_W:0] rounded;
    logic signed [BG_ACC_W-12:0] shifted;
    rounded = (BG_ACC_W + 1)'(value) + (BG_ACC_W + 1)'(2048);
    shifted = rounded[BG_ACC_W:12];
    if (shifted > (BG_ACC_W - 11)'(8388607)) return 24'sh7fffff;
    if (shifted < -(BG_ACC_W - 11)'(8388608)) return -24'sh800000;
    return shifted[23:0];
  endfunction

  function automatic logic [3:0] align_index(logic [3:0] pulse, logic [3:0] spacing_mod);
    logic [ 7:0] product;
    logic [15:0] tenth;
    logic [ 7:0] quotient;
    product  = pulse * spacing_mod;
    tenth    = product * 8'd205;
    quotient = 8'(tenth >> 11);
    return 4'(product - quotient * 8'd10);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [         23:0] a_s2  [Parts];
  logic signed [BG_UWGT_W-1:0] w_s2  [Parts];
  logic signed [         15:0] e_s2  [    2];
  logic signed [         15:0] rot_s2[Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int i = 0; i < Parts; i++) begin
        a_s2[i]   <= scale24(c_i[i]);
        rot_s2[i] <= rot_i[i];
        w_s2[i]   <= w_i[i];
      end
      e_s2[0] <= bg_track_pkg::align_re(align_index(pulse_i, spacing_mod_i));
      e_s2[1] <= bg_track_pkg::align_im(align_index(pulse_i, spacing_mod_i));
      // Point 8 is needed again at the statistics stage, at most 11 beats later
      if (point8_take_i) begin
        for (int i = 0; i < Parts; i++) begin
          point8_o[i] <= scale24(c_i[i]);
        end
      end
    end
  end

  // Stage 3: rotation times alignment products
  logic signed [         31:0] qprod_s3[4*CHANS];
  logic signed [         23:0] a_s3    [  Parts];
  logic signed [BG_UWGT_W-1:0] w_s3    [  Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        qprod_s3[4*l+0] <= rot_s2[2*l] * e_s2[0];
        qprod_s3[4*l+1] <= rot_s2[2*l+1] * e_s2[1];
        qprod_s3[4*l+2] <= rot_s2[2*l] * e_s2[1];
        qprod_s3[4*l+3] <= rot_s2[2*l+1] * e_s2[0];
      end
      a_s3 <= a_s2;
      w_s3 <= w_s2;
    end
  end

  // Stage 4: rounded phasor q
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  function automatic logic signed [16:0] round15_17(logic signed [32:0] value);
    logic signed [33:0] rounded;
    rounded = 34'(value) + 34'sd16384;
    return rounded[31:15];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [         16:0] q_s4[Parts];
  logic signed [         23:0] a_s4[Parts];
  logic signed [BG_UWGT_W-1:0] w_s4[Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        q_s4[2*l]   <= round15_17(33'(qprod_s3[4*l+0]) - 33'(qprod_s3[4*l+1]));
        q_s4[2*l+1] <= round15_17(33'(qprod_s3[4*l+2]) + 33'(qprod_s3[4*l+3]));
      end
      a_s4 <= a_s3;
      w_s4 <= w_s3;
    end
  end

  // Stage 5: weight times phasor products
  logic signed [34:0] vprod_s5[4*CHANS];
  logic signed [23:0] a_s5    [  Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        vprod_s5[4*l+0] <= w_s4[2*l] * q_s4[2*l];
        vprod_s5[4*l+1] <= w_s4[2*l+1] * q_s4[2*l+1];
        vprod_s5[4*l+2] <= w_s4[2*l] * q_s4[2*l+1];
        vprod_s5[4*l+3] <= w_s4[2*l+1] * q_s4[2*l];
      end
      a_s5 <= a_s4;
    end
  end

  // Stage 6: rounded channel coefficient v
  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  function automatic logic signed [VW-1:0] round15_v(logic signed [35:0] value);
    logic signed [36:0] rounded;
    rounded = 37'(value) + 37'sd16384;
    return rounded[VW+14:15];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [VW-1:0] v_s6[Parts];
  logic signed [  23:0] a_s6[Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        v_s6[2*l]   <= round15_v(36'(vprod_s5[4*l+0]) - 36'(vprod_s5[4*l+1]));
        v_s6[2*l+1] <= round15_v(36'(vprod_s5[4*l+2]) + 36'(vprod_s5[4*l+3]));
      end
      a_s6 <= a_s5;
    end
  end

  // Stage 7: partial products of a times v, split at bit 12 of a
  // Index 4*l + {rr, ii, ri, ir}
  logic signed [VW+11:0] part_hi_s7[4*CHANS];
  logic signed [VW+12:0] part_lo_s7[4*CHANS];

  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  function automatic logic signed [VW+11:0] mul_hi(logic signed [23:0] a, logic signed [VW-1:0] v);
    return $signed(a[23:12]) * v;
  endfunction

  function automatic logic signed [VW+12:0] mul_lo(logic signed [23:0] a, logic signed [VW-1:0] v);
    return $signed({1'b0, a[11:0]}) * v;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        part_hi_s7[4*l+0] <= mul_hi(a_s6[2*l], v_s6[2*l]);
        part_lo_s7[4*l+0] <= mul_lo(a_s6[2*l], v_s6[2*l]);
        part_hi_s7[4*l+1] <= mul_hi(a_s6[2*l+1], v_s6[2*l+1]);
        part_lo_s7[4*l+1] <= mul_lo(a_s6[2*l+1], v_s6[2*l+1]);
        part_hi_s7[4*l+2] <= mul_hi(a_s6[2*l], v_s6[2*l+1]);
        part_lo_s7[4*l+2] <= mul_lo(a_s6[2*l], v_s6[2*l+1]);
        part_hi_s7[4*l+3] <= mul_hi(a_s6[2*l+1], v_s6[2*l]);
        part_lo_s7[4*l+3] <= mul_lo(a_s6[2*l+1], v_s6[2*l]);
      end
    end
  end

  // Stage 8: full real products
  logic signed [VW+23:0] prod_s8[4*CHANS];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int i = 0; i < 4 * CHANS; i++) begin
        prod_s8[i] <= ((VW + 24)'(part_hi_s7[i]) <<< 12) + (VW + 24)'(part_lo_s7[i]);
      end
    end
  end

  // Stage 9: complex products per channel
  logic signed [VW+24:0] chan_s9[Parts];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < CHANS; l++) begin
        chan_s9[2*l]   <= (VW + 25)'(prod_s8[4*l+0]) - (VW + 25)'(prod_s8[4*l+1]);
        chan_s9[2*l+1] <= (VW + 25)'(prod_s8[4*l+2]) + (VW + 25)'(prod_s8[4*l+3]);
      end
    end
  end

  // Stage 10: combined point y, saturated to 28 bits
  localparam int unsigned YSumW = VW + 27;

  /* verilator lint_off UNUSEDSIGNAL */  // the rounding drops the low 15 bits
  function automatic logic signed [YW-1:0] sat_y(logic signed [YSumW-1:0] sum);
    logic signed [YSumW-16:0] shifted;
    shifted = sum[YSumW-1:15];
    if (shifted > (YSumW - 15)'((1 << (YW - 1)) - 1)) return {1'b0, {(YW - 1) {1'b1}}};
    if (shifted < -(YSumW - 15)'(1 << (YW - 1))) return {1'b1, {(YW - 1) {1'b0}}};
    return shifted[YW-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [YSumW-1:0] y_sum[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      y_sum[c] = YSumW'(16384);
      for (int l = 0; l < CHANS; l++) begin
        y_sum[c] = y_sum[c] + YSumW'(chan_s9[2*l+c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      y_o[0] <= sat_y(y_sum[0]);
      y_o[1] <= sat_y(y_sum[1]);
    end
  end

  // Signature term b = rnd(a q, 15) of the point-8 beat, through stages 5 to 7 beside the combine

  if (Signature) begin : g_sig
    logic signed [28:0] sig_hi_s5[4*CHANS];
    logic signed [29:0] sig_lo_s5[4*CHANS];
    logic signed [40:0] sig_prod_s6[4*CHANS];
    logic signed [42:0] sig_sum[Parts];

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        for (int l = 0; l < CHANS; l++) begin
          sig_hi_s5[4*l+0] <= $signed(a_s4[2*l][23:12]) * q_s4[2*l];
          sig_lo_s5[4*l+0] <= $signed({1'b0, a_s4[2*l][11:0]}) * q_s4[2*l];
          sig_hi_s5[4*l+1] <= $signed(a_s4[2*l+1][23:12]) * q_s4[2*l+1];
          sig_lo_s5[4*l+1] <= $signed({1'b0, a_s4[2*l+1][11:0]}) * q_s4[2*l+1];
          sig_hi_s5[4*l+2] <= $signed(a_s4[2*l][23:12]) * q_s4[2*l+1];
          sig_lo_s5[4*l+2] <= $signed({1'b0, a_s4[2*l][11:0]}) * q_s4[2*l+1];
          sig_hi_s5[4*l+3] <= $signed(a_s4[2*l+1][23:12]) * q_s4[2*l];
          sig_lo_s5[4*l+3] <= $signed({1'b0, a_s4[2*l+1][11:0]}) * q_s4[2*l];
        end
        for (int i = 0; i < 4 * CHANS; i++) begin
          sig_prod_s6[i] <= (41'(sig_hi_s5[i]) <<< 12) + 41'(sig_lo_s5[i]);
        end
      end
    end

    for (genvar l = 0; l < CHANS; l++) begin : g_chan
      assign sig_sum[2*l]   = 43'(sig_prod_s6[4*l+0]) - 43'(sig_prod_s6[4*l+1]) + 43'sd16384;
      assign sig_sum[2*l+1] = 43'(sig_prod_s6[4*l+2]) + 43'(sig_prod_s6[4*l+3]) + 43'sd16384;
    end

    always_ff @(posedge clk_i) begin
      if (advance_i && sig_take_i) begin
        for (int i = 0; i < Parts; i++) begin
          sig_b_o[i] <= sig_sum[i][BW+14:15];
        end
      end
    end

    // The rounding drops the low bits of each sum
    logic unused_sig;
    assign unused_sig = ^{sig_sum[0][14:0], sig_sum[0][42:BW+15], sig_sum[1][14:0],
                          sig_sum[1][42:BW+15], sig_sum[2][14:0], sig_sum[2][42:BW+15],
                          sig_sum[3][14:0], sig_sum[3][42:BW+15], sig_sum[4][14:0],
                          sig_sum[4][42:BW+15], sig_sum[5][14:0], sig_sum[5][42:BW+15]};
  end else begin : g_no_sig
    logic unused_sig;
    assign unused_sig = sig_take_i;
    assign sig_b_o    = '{default: '0};
  end

endmodule

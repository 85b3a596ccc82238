// Point pipeline of bg_ecd: projects each combined point onto the carrier phase, moves the
// points onto the tracking point by the group's sub-sample offset and accumulates the two fit
// dot products of the first fit pass. The aligned points also leave for the second pass. It
// takes one point per cycle without a bubble between groups. Each point's
// interpolation needs the next point, so point j leaves with beat j + 1 and point 15 in the
// cycle after the last beat, which is free because a group's first beat leaves nothing. Point 15
// has no next point, so it is extrapolated with the step of points 14 and 15 and saturated.
module bg_ecd_point (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      pt_valid_i,
    input  logic                 [bg_pkg::BG_POINT_W-1:0]             pt_index_i,
    input  logic                                                      pt_last_i,
    input  logic signed          [                  31:0]             pt_re_i,
    input  logic signed          [                  31:0]             pt_im_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the phase is rounded to 1/256 turn
    input  logic                 [                  31:0]             pt_phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [                  15:0]             pt_sub_i,
    input  logic                 [                   1:0][15:0][15:0] weight_i,
    output logic                                                      x_valid_o,
    output logic                 [bg_pkg::BG_POINT_W-1:0]             x_index_o,
    output logic signed          [                  31:0]             x_o,
    output logic                                                      dot_valid_o,
    output bg_ecd_pkg::ecd_dot_t                                      dot_o
);

  import bg_pkg::*;
  import bg_ecd_pkg::*;

  localparam int unsigned PointW = BG_POINT_W;

  // Input and phase index
  logic                       s1_valid_q;
  logic        [  PointW-1:0] s1_index_q;
  logic                       s1_last_q;
  logic signed [BG_GRP_W-1:0] s1_re_q;
  logic signed [BG_GRP_W-1:0] s1_im_q;
  logic        [         7:0] s1_phase_q;
  logic        [        15:0] s1_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pt_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pt_valid_i) begin
      s1_index_q <= pt_index_i;
      s1_last_q  <= pt_last_i;
      s1_re_q    <= pt_re_i;
      s1_im_q    <= pt_im_i;
      s1_phase_q <= pt_phase_i[31:24] + 8'(pt_phase_i[23]);
      s1_sub_q   <= pt_sub_i;
    end
  end

  // Cosine and sine from the quarter-wave table
  logic        [ 1:0] quadrant;
  logic        [ 6:0] table_index;
  logic        [15:0] sine_near;
  logic        [15:0] sine_far;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;

  assign quadrant    = s1_phase_q[7:6];
  assign table_index = {1'b0, s1_phase_q[5:0]};
  assign sine_near   = bg_ecd_tbl_pkg::quarter_sine(table_index);
  assign sine_far    = bg_ecd_tbl_pkg::quarter_sine(7'd64 - table_index);

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_value = signed'(sine_far);
        sin_value = signed'(sine_near);
      end
      2'd1: begin
        cos_value = -signed'(sine_near);
        sin_value = signed'(sine_far);
      end
      2'd2: begin
        cos_value = -signed'(sine_far);
        sin_value = -signed'(sine_near);
      end
      default: begin
        cos_value = signed'(sine_near);
        sin_value = -signed'(sine_far);
      end
    endcase
  end

  logic                       s2_valid_q;
  logic        [  PointW-1:0] s2_index_q;
  logic                       s2_last_q;
  logic signed [BG_GRP_W-1:0] s2_re_q;
  logic signed [BG_GRP_W-1:0] s2_im_q;
  logic signed [        15:0] s2_cos_q;
  logic signed [        15:0] s2_sin_q;
  logic        [        15:0] s2_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_index_q <= s1_index_q;
      s2_last_q  <= s1_last_q;
      s2_re_q    <= s1_re_q;
      s2_im_q    <= s1_im_q;
      s2_cos_q   <= cos_value;
      s2_sin_q   <= sin_value;
      s2_sub_q   <= s1_sub_q;
    end
  end

  // Projection products
  logic                     s3_valid_q;
  logic        [PointW-1:0] s3_index_q;
  logic                     s3_last_q;
  logic signed [      47:0] s3_re_q;
  logic signed [      47:0] s3_im_q;
  logic        [      15:0] s3_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_index_q <= s2_index_q;
      s3_last_q  <= s2_last_q;
      s3_re_q    <= s2_re_q * s2_cos_q;
      s3_im_q    <= s2_im_q * s2_sin_q;
      s3_sub_q   <= s2_sub_q;
    end
  end

  // In-phase sum, rounded
  logic signed [48:0] proj_sum;
  logic signed [48:0] proj_round;

  assign proj_sum   = 49'(s3_re_q) + 49'(s3_im_q) + 49'sd16384;
  assign proj_round = proj_sum >>> 15;

  logic                     s4_valid_q;
  logic        [PointW-1:0] s4_index_q;
  logic                     s4_last_q;
  logic signed [      31:0] s4_y_q;
  logic        [      15:0] s4_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_index_q <= s3_index_q;
      s4_last_q  <= s3_last_q;
      s4_y_q     <= proj_round[31:0];
      s4_sub_q   <= s3_sub_q;
    end
  end

  // Neighbour pairs for the interpolation
  logic signed [      31:0] prev_y_q;
  logic signed [      31:0] last_y_q;
  logic signed [      32:0] last_diff_q;
  logic                     tail_q;
  logic        [      15:0] tail_sub_q;

  logic                     pair_valid;
  logic        [PointW-1:0] pair_index;
  logic signed [      31:0] pair_base;
  logic signed [      32:0] pair_diff;
  logic        [      15:0] pair_sub;
  logic                     pair_last;

  always_comb begin
    if (tail_q) begin
      pair_valid = 1'b1;
      pair_index = PointW'(BG_POINTS - 1);
      pair_base  = last_y_q;
      pair_diff  = last_diff_q;
      pair_sub   = tail_sub_q;
      pair_last  = 1'b1;
    end else begin
      pair_valid = s4_valid_q && (s4_index_q != '0);
      pair_index = s4_index_q - PointW'(1);
      pair_base  = prev_y_q;
      pair_diff  = 33'(s4_y_q) - 33'(prev_y_q);
      pair_sub   = s4_sub_q;
      pair_last  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= s4_valid_q && s4_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      prev_y_q <= s4_y_q;
    end
    if (s4_valid_q && s4_last_q) begin
      last_y_q    <= s4_y_q;
      last_diff_q <= 33'(s4_y_q) - 33'(prev_y_q);
      tail_sub_q  <= s4_sub_q;
    end
  end

  logic                     s5_valid_q;
  logic        [PointW-1:0] s5_index_q;
  logic                     s5_last_q;
  logic signed [      31:0] s5_base_q;
  logic signed [      32:0] s5_diff_q;
  logic        [      15:0] s5_sub_q;
  logic signed [      15:0] s5_weight0_q;
  logic signed [      15:0] s5_weight1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= pair_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid) begin
      s5_index_q   <= pair_index;
      s5_last_q    <= pair_last;
      s5_base_q    <= pair_base;
      s5_diff_q    <= pair_diff;
      s5_sub_q     <= pair_sub;
      s5_weight0_q <= signed'(weight_i[0][pair_index]);
      s5_weight1_q <= signed'(weight_i[1][pair_index]);
    end
  end

  // Interpolation product
  logic                     s6_valid_q;
  logic        [PointW-1:0] s6_index_q;
  logic                     s6_last_q;
  logic signed [      31:0] s6_base_q;
  logic signed [      49:0] s6_prod_q;
  logic signed [      15:0] s6_weight0_q;
  logic signed [      15:0] s6_weight1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_index_q   <= s5_index_q;
      s6_last_q    <= s5_last_q;
      s6_base_q    <= s5_base_q;
      s6_prod_q    <= s5_diff_q * signed'({1'b0, s5_sub_q});
      s6_weight0_q <= s5_weight0_q;
      s6_weight1_q <= s5_weight1_q;
    end
  end

  // Interpolated point
  /* verilator lint_off UNUSEDSIGNAL */  // the rounded step lies between two 32-bit points
  logic signed [49:0] step_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [33:0] aligned;
  logic               aligned_fits;
  logic signed [31:0] aligned_sat;

  assign step_round   = (s6_prod_q + 50'sd32768) >>> 16;
  assign aligned      = 34'(s6_base_q) + 34'(step_round);
  assign aligned_fits = aligned[33:31] == '0 || aligned[33:31] == '1;
  assign aligned_sat  = aligned_fits ? aligned[31:0] : {aligned[33], {31{!aligned[33]}}};

  logic                     s7_valid_q;
  logic        [PointW-1:0] s7_index_q;
  logic                     s7_last_q;
  logic signed [      31:0] s7_x_q;
  logic signed [      15:0] s7_weight0_q;
  logic signed [      15:0] s7_weight1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_index_q   <= s6_index_q;
      s7_last_q    <= s6_last_q;
      s7_x_q       <= aligned_sat;
      s7_weight0_q <= s6_weight0_q;
      s7_weight1_q <= s6_weight1_q;
    end
  end

  assign x_valid_o = s7_valid_q;
  assign x_index_o = s7_index_q;
  assign x_o       = s7_x_q;

  // Weight products
  logic               s8_valid_q;
  logic               s8_first_q;
  logic               s8_last_q;
  logic signed [47:0] s8_prod0_q;
  logic signed [47:0] s8_prod1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      s8_first_q <= s7_index_q == '0;
      s8_last_q  <= s7_last_q;
      s8_prod0_q <= s7_x_q * s7_weight0_q;
      s8_prod1_q <= s7_x_q * s7_weight1_q;
    end
  end

  // Dot-product accumulation
  logic signed [EcdDotW-1:0] sum0;
  logic signed [EcdDotW-1:0] sum1;

  bg_ecd_acc #(
      .PROD_W(48),
      .SUM_W (EcdDotW)
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s8_valid_q),
      .first_i(s8_first_q),
      .last_i (s8_last_q),
      .prod0_i(s8_prod0_q),
      .prod1_i(s8_prod1_q),
      .done_o (dot_valid_o),
      .sum0_o (sum0),
      .sum1_o (sum1)
  );

  assign dot_o.a = sum0;
  assign dot_o.b = sum1;

`ifndef SYNTHESIS
  // The projection and the interpolation stay within 32 bits; only the extrapolated point 15
  // can saturate
  a_proj_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> (proj_round[48:31] == '0 || proj_round[48:31] == '1))
  else $error("bg_ecd_point: projection past 32 bits");
  a_aligned_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s6_valid_q && !s6_last_q |-> aligned_fits)
  else $error("bg_ecd_point: aligned point past 32 bits before point 15");
  // A group's beats follow each other in point order
  a_tail_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_q |-> !(s4_valid_q && s4_index_q != '0))
  else $error("bg_ecd_point: extrapolated point overlaps a beat of the next group");
  a_point_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s5_valid_q && !s5_last_q && s6_valid_q |->
      s5_index_q == s6_index_q + 1'b1 || s5_index_q == '0)
  else $error("bg_ecd_point: beats of a group out of point order");
`endif

endmodule

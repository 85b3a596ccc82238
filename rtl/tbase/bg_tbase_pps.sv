// PPS edge placement on the leading time accumulator. When the distance from the accumulator to
// the next edge drops below the increment, the visible time reaches that edge BG_TB_LEAD cycles
// later, and a five-stage restoring division turns the distance into the fine code meanwhile. The
// code is held stable around each pulse for the external delay line. An update that passes an
// edge without a candidate (a jump of the time or the offset), or a candidate that the acceptance
// stage drops, is reported as a skip.
module bg_tbase_pps #(
    localparam int unsigned CodeW  = 5,
    localparam int unsigned WidthW = 24,
    localparam int unsigned FracW  = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          pps_en_i,
    input  logic [   bg_pkg::BG_NS_W-1:0] offset_ns_i,
    input  logic [bg_pkg::BG_TFRAC_W-1:0] offset_frac_i,
    input  logic [            WidthW-1:0] width_i,
    input  logic [  bg_pkg::BG_SEC_W-1:0] acc_sec_i,
    input  logic [   bg_pkg::BG_NS_W-1:0] acc_ns_i,
    input  logic [             FracW-1:0] acc_frac_i,
    input  logic [  bg_pkg::BG_INC_W-1:0] acc_inc_i,
    output logic                          pps_o,
    output logic [             CodeW-1:0] pps_fine_o,
    output logic                          skip_o
);

  import bg_pkg::*;

  localparam int unsigned DistW = 64;
  localparam int unsigned Stages = CodeW - 1;
  localparam logic [BG_NS_W:0] NsPerSec = (BG_NS_W + 1)'(BG_NS_PER_S);

  // Offset, registered
  logic [DistW-1:0] offset_q;
  logic [  DistW:0] offset_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q      <= '0;
      offset_wrap_q <= {NsPerSec, 32'h0};
    end else begin
      offset_q <= {offset_ns_i, offset_frac_i, 16'h0};
      offset_wrap_q <= {{1'b0, offset_ns_i} + NsPerSec, offset_frac_i, 16'h0};
    end
  end

  // Distance to the next edge
  logic [DistW-1:0] time_now;
  logic [DistW:0] dist_same;
  logic [DistW:0] dist_wrap;
  logic [DistW-1:0] dist_q;
  logic [BG_INC_W-1:0] dist_inc_q;

  assign time_now  = {acc_ns_i, acc_frac_i};
  assign dist_same = {1'b0, offset_q} - {1'b0, time_now};
  assign dist_wrap = offset_wrap_q - {1'b0, time_now};

  // The wrapped distance is only taken when it is below 2^64
  logic unused_wrap_top;
  assign unused_wrap_top = dist_wrap[DistW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q     <= '0;
      dist_inc_q <= '0;
    end else begin
      dist_q     <= dist_same[DistW] ? dist_wrap[DistW-1:0] : dist_same[DistW-1:0];
      dist_inc_q <= acc_inc_i;
    end
  end

  // Next edge index: the second of the next edge at or after the accumulator time
  logic ahead_q;
  logic ahead2_q;
  logic [BG_SEC_W-1:0] sec_q;
  logic [BG_SEC_W-1:0] sec2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q  <= 1'b0;
      ahead2_q <= 1'b0;
      sec_q    <= '0;
      sec2_q   <= '0;
    end else begin
      ahead_q  <= dist_same[DistW];
      ahead2_q <= ahead_q;
      sec_q    <= acc_sec_i;
      sec2_q   <= sec_q;
    end
  end

  // Candidate test and first quotient bit
  logic hit;
  logic [BG_INC_W:0] first_double;
  logic first_bit;

  assign hit = (dist_q[DistW-1:BG_INC_W] == '0) && (dist_q[BG_INC_W-1:0] < dist_inc_q);
  assign first_double = {dist_q[BG_INC_W-1:0], 1'b0};
  assign first_bit = first_double >= {1'b0, dist_inc_q};

  // Division pipeline, one quotient bit per stage
  logic [Stages-1:0] div_valid_q;
  logic [Stages-1:0][BG_INC_W-1:0] div_rem_q;
  logic [Stages-1:0][BG_INC_W-1:0] div_inc_q;
  logic [Stages-1:0][CodeW-1:0] div_code_q;
  logic [CodeW-1:0][BG_INC_W:0] step_double;
  logic [CodeW-1:0] step_bit;

  always_comb begin
    step_double[0] = first_double;
    step_bit[0] = first_bit;
    for (int s = 1; s < CodeW; s++) begin
      step_double[s] = {div_rem_q[s-1], 1'b0};
      step_bit[s] = step_double[s] >= {1'b0, div_inc_q[s-1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= '0;
      div_rem_q   <= '0;
      div_inc_q   <= '0;
      div_code_q  <= '0;
    end else begin
      div_valid_q[0] <= hit;
      div_inc_q[0]   <= dist_inc_q;
      div_code_q[0]  <= CodeW'(first_bit);
      div_rem_q[0]   <= BG_INC_W'(first_bit ? step_double[0] - {1'b0, dist_inc_q} : step_double[0]);
      for (int s = 1; s < Stages; s++) begin
        div_valid_q[s] <= div_valid_q[s-1];
        div_inc_q[s] <= div_inc_q[s-1];
        div_code_q[s] <= {div_code_q[s-1][CodeW-2:0], step_bit[s]};
        div_rem_q[s] <= BG_INC_W'(step_bit[s] ?
            step_double[s] - {1'b0, div_inc_q[s-1]} : step_double[s]);
      end
    end
  end

  // An offset change moves the edge by the difference taken into (-0.5 s, 0.5 s], so a change
  // across the end of the second renumbers the edge by one, which W undoes.
  localparam int unsigned OffW = BG_NS_W + BG_TFRAC_W;
  localparam logic signed [OffW:0] HalfSecond = (OffW + 1)'(64'(BG_NS_PER_S / 2) << BG_TFRAC_W);

  logic [OffW-1:0] offset_prev_q;
  logic signed [OffW:0] offset_step_q;
  logic signed [2:0] wrap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_prev_q <= '0;
      offset_step_q <= '0;
    end else begin
      offset_prev_q <= offset_q[DistW-1-:OffW];
      offset_step_q <= $signed({1'b0, offset_q[DistW-1-:OffW]}) - $signed({1'b0, offset_prev_q});
    end
  end

  always_comb begin
    if (offset_step_q > HalfSecond) begin
      wrap = 3'sd1;
    end else if (offset_step_q <= -HalfSecond) begin
      wrap = -3'sd1;
    end else begin
      wrap = 3'sd0;
    end
  end

  // Edges passed by one update beyond its candidate: the index step is split over two stages
  // so that each holds one 48-bit add.
  logic hit_q;
  logic [BG_SEC_W-1:0] sec_step_q;
  logic signed [2:0] small_step_q;
  logic [BG_SEC_W-1:0] passed;
  logic jump_q;
  logic jump2_q;

  assign passed = sec_step_q + {{(BG_SEC_W - 3) {small_step_q[2]}}, small_step_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q        <= 1'b0;
      sec_step_q   <= '0;
      small_step_q <= '0;
      jump_q       <= 1'b0;
      jump2_q      <= 1'b0;
    end else begin
      hit_q        <= hit;
      sec_step_q   <= sec_q - sec2_q;
      small_step_q <= 3'(ahead_q) - 3'(ahead2_q) - 3'(hit_q) + wrap;
      jump_q       <= !passed[BG_SEC_W-1] && passed != '0;
      jump2_q      <= jump_q;
    end
  end

  // Acceptance, taken in the last division stage
  logic accept;
  logic accept1_q;
  logic accept2_q;
  logic low_before_q;
  logic [WidthW-1:0] width_left_q;
  logic [CodeW-1:0] fine_code;

  assign fine_code = {div_code_q[Stages-1][CodeW-2:0], step_bit[CodeW-1]};
  assign accept = div_valid_q[Stages-1] && pps_en_i && !accept1_q && !accept2_q && !pps_o &&
      low_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_o <= 1'b0;
    end else begin
      skip_o <= pps_en_i && (jump2_q || (div_valid_q[Stages-1] && !accept));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept1_q    <= 1'b0;
      accept2_q    <= 1'b0;
      low_before_q <= 1'b1;
      pps_o        <= 1'b0;
      pps_fine_o   <= '0;
      width_left_q <= '0;
    end else begin
      accept1_q    <= accept;
      accept2_q    <= accept1_q;
      low_before_q <= !pps_o;
      if (accept) begin
        pps_fine_o <= fine_code;
      end
      if (accept2_q) begin
        pps_o <= 1'b1;
        width_left_q <= (width_i == '0) ? '0 : width_i - 1'b1;
      end else if (pps_o) begin
        if (width_left_q == '0) begin
          pps_o <= 1'b0;
        end else begin
          width_left_q <= width_left_q - 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Code stable from BG_PPS_FINE_LEAD cycles before the rise
  a_fine_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      pps_o
  ) |-> $stable(
      pps_fine_o
  ) && $past(
      $stable(pps_fine_o)
  ))
  else $error("fine code changed within the lead before a PPS edge");

  // Code held while high and BG_PPS_FINE_HOLD cycles after the fall
  a_fine_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      pps_fine_o
  ) |-> !pps_o && $past(
      !pps_o
  ) && $past(
      !pps_o, 2
  ))
  else $error("fine code changed during a PPS pulse or its hold");

  // A new code is followed by its edge
  a_fine_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(pps_fine_o) |-> ##2 $rose(pps_o))
  else $error("fine code changed without a PPS edge");

  a_skip_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_o |-> $past(pps_en_i))
  else $error("PPS skip reported while the PPS was disabled");

  a_rise_scheduled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(pps_o) |-> $past(accept2_q))
  else $error("PPS rose without an accepted edge");
`endif

endmodule

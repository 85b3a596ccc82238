// Frequency adaptation of one notch per cycle, sign-sign: the frequency moves by 2^(22-step)
// against the sign of the notch's gradient, or in link mode of the three channels' gradient sum,
// which comes one cycle later. The result is clamped to the notch's side of the eLoran band and,
// adapting or frozen, held out of the guard band of its width, with the guard flag on its edge.
// Three register stages; a notch that stops running restarts from its initial frequency.
module bg_notch_lms
  import bg_notch_pkg::*;
(
    input  logic                clk_i,
    // Reset and the lane's valid bit of this stage, for the assertions only
    input  logic                rst_ni,
    input  logic                check_i,
    input  grad_t               grad_i,
    input  logic                link_i,
    input  grad_t               vote_i,
    input  logic  [ FREQ_W-1:0] freq_i,
    input  logic  [        3:0] step_i,
    input  logic                adapt_i,
    input  logic                keep_i,
    input  logic  [ FREQ_W-1:0] init_i,
    input  logic  [WIDTH_W-1:0] width_i,
    output logic  [ FREQ_W-1:0] freq_o,
    output logic                limit_o,
    output logic                guard_o
);

  localparam int unsigned DeltaW = 24;
  localparam int unsigned WideW = 42;
  localparam logic signed [WideW-1:0] FreqLo = WideW'({FREQ_LO, 16'd0});
  localparam logic signed [WideW-1:0] FreqHi = WideW'({FREQ_HI, 16'd0});
  localparam logic signed [WideW-1:0] BandLo = WideW'({BAND_LO, 16'd0});
  localparam logic signed [WideW-1:0] BandHi = WideW'({BAND_HI, 16'd0});

  // Direction of the correction, none for a zero gradient
  logic move_a_q;
  logic down_a_q;
  logic [FREQ_W-1:0] freq_a_q;
  logic [3:0] step_a_q;
  logic adapt_a_q;
  logic keep_a_q;
  logic [FREQ_W-1:0] init_a_q;
  logic upper_a_q;
  logic [THETA_W-1:0] edge_a_q;

  always_ff @(posedge clk_i) begin
    move_a_q  <= grad_i != '0;
    down_a_q  <= grad_i[1];
    freq_a_q  <= freq_i;
    step_a_q  <= step_i;
    adapt_a_q <= adapt_i;
    keep_a_q  <= keep_i;
    init_a_q  <= init_i;
    upper_a_q <= init_i[FREQ_W-1-:THETA_W] >= BAND_SPLIT;
    edge_a_q  <= (init_i[FREQ_W-1-:THETA_W] >= BAND_SPLIT) ? GUARD_HI[width_i] : GUARD_LO[width_i];
  end

  // Frozen notch held out of the guard band, and the near limit of an adapting one: the guard
  // edge where it is closer to the carrier than the eLoran band's edge
  logic [FREQ_W-1:0] edge_wide_a;
  logic hold_a;
  logic guard_near_a;

  assign edge_wide_a = {edge_a_q, FRAC_W'(0)};
  assign hold_a = upper_a_q ? freq_a_q <= edge_wide_a : freq_a_q >= edge_wide_a;
  assign guard_near_a = upper_a_q ? edge_a_q >= BAND_HI : edge_a_q <= BAND_LO;

  // Step of 2^(22-step) with its sign
  logic move_b;
  logic down_b;
  logic signed [DeltaW-1:0] size;
  logic signed [DeltaW-1:0] delta_q;
  logic [FREQ_W-1:0] freq_b_q;
  logic adapt_b_q;
  logic keep_b_q;
  logic [FREQ_W-1:0] init_b_q;
  logic upper_b_q;
  logic [FREQ_W-1:0] frozen_b_q;
  logic frozen_guard_b_q;
  logic [THETA_W-1:0] near_b_q;
  logic guard_near_b_q;

  assign size   = DeltaW'(1) <<< (5'd22 - {1'b0, step_a_q});
  assign move_b = link_i ? vote_i != '0 : move_a_q;
  assign down_b = link_i ? vote_i[1] : down_a_q;

  always_ff @(posedge clk_i) begin
    if (!move_b) begin
      delta_q <= '0;
    end else if (down_b) begin
      delta_q <= -size;
    end else begin
      delta_q <= size;
    end
    freq_b_q <= freq_a_q;
    adapt_b_q <= adapt_a_q;
    keep_b_q <= keep_a_q;
    init_b_q <= init_a_q;
    upper_b_q <= upper_a_q;
    frozen_b_q <= hold_a ? edge_wide_a : freq_a_q;
    frozen_guard_b_q <= hold_a;
    near_b_q <= guard_near_a ? edge_a_q : (upper_a_q ? BAND_HI : BAND_LO);
    guard_near_b_q <= guard_near_a;
  end

  // Update, clamp to the notch's side of the band and hold out of the guard band. The far limit
  // is the end of the frequency range, the near one the eLoran band's edge or the guard edge,
  // whichever is farther from the carrier.
  logic signed [WideW-1:0] wide;
  logic signed [WideW-1:0] far;
  logic signed [WideW-1:0] near;
  logic signed [WideW-1:0] band;
  logic past_far;
  logic past_near;
  logic past_band;

  assign wide = WideW'($signed({2'b00, freq_b_q})) - WideW'(delta_q);
  assign far = upper_b_q ? FreqHi : FreqLo;
  assign near = WideW'({near_b_q, FRAC_W'(0)});
  assign band = upper_b_q ? BandHi : BandLo;
  assign past_far = upper_b_q ? wide > far : wide < far;
  assign past_near = upper_b_q ? wide <= near : wide >= near;
  assign past_band = upper_b_q ? wide < band : wide > band;

  always_ff @(posedge clk_i) begin
    if (!keep_b_q) begin
      freq_o  <= init_b_q;
      limit_o <= 1'b0;
      guard_o <= 1'b0;
    end else if (!adapt_b_q) begin
      freq_o  <= frozen_b_q;
      limit_o <= 1'b0;
      guard_o <= frozen_guard_b_q;
    end else if (past_far) begin
      freq_o  <= far[FREQ_W-1:0];
      limit_o <= 1'b1;
      guard_o <= 1'b0;
    end else if (past_near) begin
      freq_o  <= near[FREQ_W-1:0];
      limit_o <= past_band;
      guard_o <= guard_near_b_q;
    end else begin
      freq_o  <= wide[FREQ_W-1:0];
      limit_o <= 1'b0;
      guard_o <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Limits of each result
  logic [FREQ_W-1:0] far_c_q;
  logic [FREQ_W-1:0] near_c_q;
  logic upper_c_q;

  always_ff @(posedge clk_i) begin
    far_c_q   <= far[FREQ_W-1:0];
    near_c_q  <= near[FREQ_W-1:0];
    upper_c_q <= upper_b_q;
  end

  a_adapt_within_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_i && keep_b_q && adapt_b_q |=>
      (upper_c_q ? freq_o >= near_c_q && freq_o <= far_c_q :
                   freq_o >= far_c_q && freq_o <= near_c_q))
  else $error("adapted notch frequency outside its side of the band");

  a_limit_at_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_i && keep_b_q && adapt_b_q |=>
      !limit_o || freq_o == far_c_q || freq_o == near_c_q)
  else $error("limit flag set with the frequency inside its side of the band");

  a_no_limit_unless_adapting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_i && !(keep_b_q && adapt_b_q) |=> !limit_o)
  else $error("limit flag set on a frozen or restarted notch");

  a_no_guard_on_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_i && !keep_b_q |=> !guard_o)
  else $error("guard flag set on a restarted notch");
`endif

endmodule

// Frequency adaptation of one notch per cycle, sign-sign: the frequency moves by 2^(22-step)
// against the product of the signs of the notch error and the delayed state, or in link mode
// against the sign of the three channels' gradient sum, which comes one cycle later. It is then
// held inside the range of the notch's side of the eLoran band (below 90 kHz or above 110 kHz, the
// side chosen by the initial frequency). A notch that stops running restarts from its initial
// frequency. Three register stages, so a result leaves three cycles after its input.
module bg_notch_lms
  import bg_notch_pkg::*;
(
    input  logic               clk_i,
    input  grad_t              grad_i,
    input  logic               link_i,
    input  grad_t              vote_i,
    input  logic  [FREQ_W-1:0] freq_i,
    input  logic  [       3:0] step_i,
    input  logic               adapt_i,
    input  logic               keep_i,
    input  logic  [FREQ_W-1:0] init_i,
    output logic  [FREQ_W-1:0] freq_o,
    output logic               limit_o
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

  always_ff @(posedge clk_i) begin
    move_a_q  <= grad_i != '0;
    down_a_q  <= grad_i[1];
    freq_a_q  <= freq_i;
    step_a_q  <= step_i;
    adapt_a_q <= adapt_i;
    keep_a_q  <= keep_i;
    init_a_q  <= init_i;
    upper_a_q <= init_i[FREQ_W-1-:16] >= BAND_SPLIT;
  end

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
    freq_b_q  <= freq_a_q;
    adapt_b_q <= adapt_a_q;
    keep_b_q  <= keep_a_q;
    init_b_q  <= init_a_q;
    upper_b_q <= upper_a_q;
  end

  // Update and clamp to the notch's side of the band
  logic signed [WideW-1:0] wide;
  logic signed [WideW-1:0] side_lo;
  logic signed [WideW-1:0] side_hi;

  assign wide    = WideW'($signed({2'b00, freq_b_q})) - WideW'(delta_q);
  assign side_lo = upper_b_q ? BandHi : FreqLo;
  assign side_hi = upper_b_q ? FreqHi : BandLo;

  always_ff @(posedge clk_i) begin
    if (!keep_b_q) begin
      freq_o  <= init_b_q;
      limit_o <= 1'b0;
    end else if (!adapt_b_q) begin
      freq_o  <= freq_b_q;
      limit_o <= 1'b0;
    end else if (wide < side_lo) begin
      freq_o  <= side_lo[FREQ_W-1:0];
      limit_o <= 1'b1;
    end else if (wide > side_hi) begin
      freq_o  <= side_hi[FREQ_W-1:0];
      limit_o <= 1'b1;
    end else begin
      freq_o  <= wide[FREQ_W-1:0];
      limit_o <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Side limits of each result
  logic [FREQ_W-1:0] side_lo_c_q;
  logic [FREQ_W-1:0] side_hi_c_q;

  always_ff @(posedge clk_i) begin
    side_lo_c_q <= side_lo[FREQ_W-1:0];
    side_hi_c_q <= side_hi[FREQ_W-1:0];
  end

  a_adapt_within_side :
  assert property (@(posedge clk_i) keep_b_q && adapt_b_q |=>
      freq_o >= side_lo_c_q && freq_o <= side_hi_c_q)
  else $error("adapted notch frequency outside its side of the band");

  a_limit_at_edge :
  assert property (@(posedge clk_i) keep_b_q && adapt_b_q |=>
      !limit_o || freq_o == side_lo_c_q || freq_o == side_hi_c_q)
  else $error("limit flag set with the frequency inside its side of the band");

  a_no_limit_unless_adapting :
  assert property (@(posedge clk_i) !(keep_b_q && adapt_b_q) |=> !limit_o)
  else $error("limit flag set on a frozen or restarted notch");
`endif

endmodule

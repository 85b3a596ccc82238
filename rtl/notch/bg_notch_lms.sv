// Frequency adaptation of one notch per cycle: the product of the notch error and the delayed
// state, scaled by 2^(8-step) with rounding, is subtracted from the frequency, which is then held
// inside the range of the notch's side of the eLoran band (below 90 kHz or above 110 kHz, the side
// chosen by the initial frequency). A notch that stops running restarts from its initial
// frequency. Three register stages, so a result leaves three cycles after its input.
module bg_notch_lms
  import bg_notch_pkg::*;
(
    input  logic                     clk_i,
    input  logic signed [      15:0] err_i,
    input  logic signed [      15:0] reg_i,
    input  logic        [FREQ_W-1:0] freq_i,
    input  logic        [       3:0] step_i,
    input  logic                     adapt_i,
    input  logic                     keep_i,
    input  logic        [FREQ_W-1:0] init_i,
    output logic        [FREQ_W-1:0] freq_o,
    output logic                     limit_o
);

  localparam int unsigned ProdW = 32;
  localparam int unsigned DeltaW = 40;
  localparam int unsigned WideW = 42;
  localparam logic signed [WideW-1:0] FreqLo = WideW'({FREQ_LO, 16'd0});
  localparam logic signed [WideW-1:0] FreqHi = WideW'({FREQ_HI, 16'd0});
  localparam logic signed [WideW-1:0] BandLo = WideW'({BAND_LO, 16'd0});
  localparam logic signed [WideW-1:0] BandHi = WideW'({BAND_HI, 16'd0});

  // Gradient product
  logic signed [ProdW-1:0] prod_q;
  logic [FREQ_W-1:0] freq_a_q;
  logic [3:0] step_a_q;
  logic adapt_a_q;
  logic keep_a_q;
  logic [FREQ_W-1:0] init_a_q;
  logic upper_a_q;

  always_ff @(posedge clk_i) begin
    prod_q    <= err_i * reg_i;
    freq_a_q  <= freq_i;
    step_a_q  <= step_i;
    adapt_a_q <= adapt_i;
    keep_a_q  <= keep_i;
    init_a_q  <= init_i;
    upper_a_q <= init_i[FREQ_W-1-:16] >= BAND_SPLIT;
  end

  // Step scaling, rounded half up
  logic signed [DeltaW-1:0] scaled;
  logic signed [DeltaW-1:0] half;
  logic signed [DeltaW-1:0] delta_q;
  logic [FREQ_W-1:0] freq_b_q;
  logic adapt_b_q;
  logic keep_b_q;
  logic [FREQ_W-1:0] init_b_q;
  logic upper_b_q;

  assign half   = (step_a_q == 4'd0) ? '0 : DeltaW'(1) <<< (step_a_q - 4'd1);
  assign scaled = (DeltaW'(prod_q) <<< 8) + half;

  always_ff @(posedge clk_i) begin
    delta_q   <= scaled >>> step_a_q;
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

endmodule

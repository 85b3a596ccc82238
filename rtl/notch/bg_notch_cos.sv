// Cosine of a notch frequency for the section coefficients. The quarter-wave table holds 257
// points per quarter turn, and the six bits below the table index interpolate linearly between
// two points. Three register stages, so the cosine leaves three cycles after its frequency.
module bg_notch_cos
  import bg_notch_pkg::*;
  import bg_notch_cos_pkg::*;
(
    input  logic                    clk_i,
    input  logic        [     15:0] theta_i,
    output logic signed [COS_W-1:0] cos_o
);

  localparam logic [15:0] Quarter = 16'd16384;
  localparam logic [15:0] Half = 16'd32768;

  // Fold into the first quarter and look up both neighbours
  logic [14:0] folded;
  logic [8:0] index;
  logic [8:0] index_next;
  logic [14:0] low_q;
  logic [14:0] high_q;
  logic [5:0] frac_q;
  logic negate_a_q;

  assign folded     = 15'((theta_i < Quarter) ? theta_i : Half - theta_i);
  assign index      = folded[14:6];
  assign index_next = (index == 9'd256) ? index : index + 9'd1;

  always_ff @(posedge clk_i) begin
    low_q      <= cos_entry(index);
    high_q     <= cos_entry(index_next);
    frac_q     <= folded[5:0];
    negate_a_q <= !(theta_i < Quarter);
  end

  // Interpolation step
  logic signed [16:0] diff;
  logic signed [23:0] step_q;
  logic [14:0] low_b_q;
  logic negate_b_q;

  assign diff = $signed({2'b00, high_q}) - $signed({2'b00, low_q});

  always_ff @(posedge clk_i) begin
    step_q     <= diff * $signed({1'b0, frac_q});
    low_b_q    <= low_q;
    negate_b_q <= negate_a_q;
  end

  // Rounded sum and sign
  logic signed [16:0] rounded;
  logic signed [16:0] value;

  assign rounded = 17'((step_q + 24'sd32) >>> 6);
  assign value   = $signed({2'b00, low_b_q}) + rounded;

  always_ff @(posedge clk_i) begin
    cos_o <= negate_b_q ? COS_W'(-value) : COS_W'(value);
  end

endmodule

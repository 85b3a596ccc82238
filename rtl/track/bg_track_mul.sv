// Signed multiplier in two stages: two partial products, then their sum
module bg_track_mul #(
    parameter int unsigned A_W = 36,
    parameter int unsigned B_W = 18,
    parameter int unsigned P_W = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic                  valid_o,
    output logic signed [P_W-1:0] p_o
);

  localparam int unsigned LoW = A_W / 2;
  localparam int unsigned HiW = A_W - LoW;

  logic signed [  LoW+B_W:0] part_lo_d;
  logic signed [HiW+B_W-1:0] part_hi_d;
  logic signed [  LoW+B_W:0] part_lo_q;
  logic signed [HiW+B_W-1:0] part_hi_q;
  logic                      valid_q;

  // Partial products
  assign part_lo_d = $signed({1'b0, a_i[LoW-1:0]}) * b_i;
  assign part_hi_d = $signed(a_i[A_W-1:LoW]) * b_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part_lo_q <= part_lo_d;
    part_hi_q <= part_hi_d;
    p_o       <= P_W'((P_W'(part_hi_q) <<< LoW) + P_W'(part_lo_q));
  end

`ifndef SYNTHESIS
  // The two partial products add up to the whole product two cycles later
  logic signed [P_W-1:0] expected_d1_q;
  logic signed [P_W-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    expected_d1_q <= P_W'(a_i) * P_W'(b_i);
    expected_q    <= expected_d1_q;
  end

  a_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ##2 valid_o && p_o == expected_q)
  else $error("bg_track_mul: product differs from a times b");
`endif

endmodule

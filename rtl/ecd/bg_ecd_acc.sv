// Pair of dot-product accumulators for bg_ecd, split into a low and a high half one stage apart
// so that no carry runs the full width in one cycle. The low halves add the product and keep
// their carry; the high halves add the product's upper bits and that carry a cycle later. The
// sums of a group leave in the cycle after its last high-half add, while the next group's
// first product may already be in the low half.
module bg_ecd_acc #(
    parameter int unsigned PROD_W = 48,
    parameter int unsigned SUM_W  = 52
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic                     first_i,
    input  logic                     last_i,
    input  logic signed [PROD_W-1:0] prod0_i,
    input  logic signed [PROD_W-1:0] prod1_i,
    output logic                     done_o,
    output logic signed [ SUM_W-1:0] sum0_o,
    output logic signed [ SUM_W-1:0] sum1_o
);

  localparam int unsigned LowW = SUM_W / 2;
  localparam int unsigned HighW = SUM_W - LowW;

  logic signed [SUM_W-1:0] wide0;
  logic signed [SUM_W-1:0] wide1;

  assign wide0 = SUM_W'(prod0_i);
  assign wide1 = SUM_W'(prod1_i);

  // Low halves
  logic [LowW:0] low_add0;
  logic [LowW:0] low_add1;
  logic [LowW-1:0] low0_q;
  logic [LowW-1:0] low1_q;
  logic carry0_q;
  logic carry1_q;
  logic [HighW-1:0] up0_q;
  logic [HighW-1:0] up1_q;
  logic high_first_q;
  logic high_last_q;
  logic high_valid_q;

  assign low_add0 = {1'b0, low0_q} + {1'b0, wide0[LowW-1:0]};
  assign low_add1 = {1'b0, low1_q} + {1'b0, wide1[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
    end else begin
      high_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low0_q       <= first_i ? wide0[LowW-1:0] : low_add0[LowW-1:0];
      low1_q       <= first_i ? wide1[LowW-1:0] : low_add1[LowW-1:0];
      carry0_q     <= !first_i && low_add0[LowW];
      carry1_q     <= !first_i && low_add1[LowW];
      up0_q        <= wide0[SUM_W-1:LowW];
      up1_q        <= wide1[SUM_W-1:LowW];
      high_first_q <= first_i;
      high_last_q  <= last_i;
    end
  end

  // High halves
  logic [HighW-1:0] high0_q;
  logic [HighW-1:0] high1_q;
  logic [HighW-1:0] high_add0;
  logic [HighW-1:0] high_add1;

  assign high_add0 = (high_first_q ? '0 : high0_q) + up0_q + HighW'(carry0_q);
  assign high_add1 = (high_first_q ? '0 : high1_q) + up1_q + HighW'(carry1_q);

  always_ff @(posedge clk_i) begin
    if (high_valid_q) begin
      high0_q <= high_add0;
      high1_q <= high_add1;
    end
  end

  // Sums of a group, taken with the low halves before the next group's products land there
  logic                    done_q;
  logic signed [SUM_W-1:0] sum0_q;
  logic signed [SUM_W-1:0] sum1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= high_valid_q && high_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_valid_q && high_last_q) begin
      sum0_q <= {high_add0, low0_q};
      sum1_q <= {high_add1, low1_q};
    end
  end

  assign done_o = done_q;
  assign sum0_o = sum0_q;
  assign sum1_o = sum1_q;

`ifndef SYNTHESIS
  // Open group of the input stream
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (valid_i) begin
      open_q <= !last_i;
    end
  end

  a_first_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> !open_q)
  else $error("group opened before the previous one took its last product");

  a_product_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !first_i |-> open_q)
  else $error("product outside a group");
`endif

endmodule

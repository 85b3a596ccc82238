// Shared multiplier of bg_null: one signed 24-by-24 product per cycle, with the operands and the
// product registered, and a group adder behind it that sums two or three signed products into
// one result. A group's result leaves three cycles after its last product was issued.
module bg_null_mul
  import bg_null_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [ NullOpW-1:0] a_i,
    input  logic signed [ NullOpW-1:0] b_i,
    input  logic                       neg_i,
    input  logic                       first_i,
    input  logic                       last_i,
    input  null_tag_t                  tag_i,
    output logic                       sum_valid_o,
    output logic signed [NullAccW-1:0] sum_o,
    output null_tag_t                  sum_tag_o
);

  typedef struct packed {
    logic      neg;
    logic      first;
    logic      last;
    null_tag_t tag;
  } ctl_t;

  // Operands
  logic                      op_valid_q;
  logic signed [NullOpW-1:0] a_q;
  logic signed [NullOpW-1:0] b_q;
  ctl_t                      op_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q      <= a_i;
      b_q      <= b_i;
      op_ctl_q <= '{neg: neg_i, first: first_i, last: last_i, tag: tag_i};
    end
  end

  // Product
  logic                        prod_valid_q;
  logic signed [NullProdW-1:0] prod_q;
  ctl_t                        prod_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      prod_q     <= a_q * b_q;
      prod_ctl_q <= op_ctl_q;
    end
  end

  // Group sum
  logic signed [NullAccW-1:0] base;
  logic signed [NullAccW-1:0] acc_d;
  logic signed [NullAccW-1:0] acc_q;
  logic                       done_q;
  null_tag_t                  tag_q;

  assign base  = prod_ctl_q.first ? '0 : acc_q;
  assign acc_d = prod_ctl_q.neg ? base - NullAccW'(prod_q) : base + NullAccW'(prod_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= prod_valid_q && prod_ctl_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      acc_q <= acc_d;
      tag_q <= prod_ctl_q.tag;
    end
  end

  assign sum_valid_o = done_q;
  assign sum_o       = acc_q;
  assign sum_tag_o   = tag_q;

`ifndef SYNTHESIS
  // A group opens before it closes, and products of one group come back to back
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (valid_i) begin
      open_q <= !last_i;
    end
  end

  a_group_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> first_i == !open_q)
  else $error("bg_null_mul: a product group opened twice or continued without opening");
  a_group_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> valid_i)
  else $error("bg_null_mul: a gap inside a product group");
  a_group_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && !first_i |-> tag_i == op_ctl_q.tag)
  else $error("bg_null_mul: the tag changed inside a product group");
`endif

endmodule

// Cubic of the notch report's stack correction at one (phase, spread, curvature, log-magnitude
// spread) point. The 40 products of the evaluation run one at a time on one 32 x 18-bit
// multiplier, each over two cycles (product, then accumulation), so a request takes 81 cycles and
// the result waits in an output register until the next request. The constants come from
// bg_notch_stack_pkg.
module bg_notch_cubic #(
    parameter int unsigned IN_W  = 28,
    parameter int unsigned OUT_W = 52,
    parameter type         TAG_T = logic
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic signed [ IN_W-1:0] req_phase_i,
    input  logic signed [ IN_W-1:0] req_spread_i,
    input  logic signed [ IN_W-1:0] req_curve_i,
    input  logic signed [ IN_W-1:0] req_slope_i,
    input  TAG_T                    req_tag_i,
    output logic                    rsp_valid_o,
    output logic signed [OUT_W-1:0] rsp_value_o,
    output TAG_T                    rsp_tag_o
);

  import bg_notch_stack_pkg::*;

  localparam int unsigned UW = 16;
  localparam int unsigned XW = 32;
  localparam int unsigned YW = 18;
  localparam int unsigned CoefW = 32;
  localparam int unsigned KindW = 2;
  localparam int unsigned SelW = 2;
  localparam int unsigned TripleW = 5;
  localparam int unsigned PairW = 4;
  localparam int unsigned ProdW = XW + YW;
  localparam int unsigned TermW = 36;
  localparam int unsigned Vars = 4;
  localparam int unsigned Ops = 40;
  localparam int unsigned OpW = 6;
  localparam int unsigned PhaseShift = 9;
  localparam int unsigned SpreadShift = 4;
  localparam int unsigned SlopeShift = 2;
  localparam int unsigned TermShift = 16;

  typedef enum logic [KindW-1:0] {
    OP_FIRST,
    OP_TRIPLE,
    OP_PAIR,
    OP_SUM
  } kind_e;

  typedef struct packed {
    kind_e              kind;
    logic [SelW-1:0]    x_sel;
    logic [SelW-1:0]    y_sel;
    logic [TripleW-1:0] coef;
    logic [PairW-1:0]   pair;
  } op_t;

  // Program: for each pair (a, b) the triple products into t, then u_a u_b, then u_a u_b t.
  // x_sel and y_sel name u0 to u3, coef the triple's constant and pair the pair's. The table is
  // checked at elaboration against program_ref, which walks the pairs and triples in the order of
  // the generated constants.
  function automatic op_t program_op(logic [OpW-1:0] index);
    case (index)
      6'd0:    return '{OP_FIRST, 2'd0, 2'd0, 5'd0, 4'd0};
      6'd1:    return '{OP_TRIPLE, 2'd1, 2'd0, 5'd1, 4'd0};
      6'd2:    return '{OP_TRIPLE, 2'd2, 2'd0, 5'd2, 4'd0};
      6'd3:    return '{OP_TRIPLE, 2'd3, 2'd0, 5'd3, 4'd0};
      6'd4:    return '{OP_PAIR, 2'd0, 2'd0, 5'd0, 4'd0};
      6'd5:    return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd0};
      6'd6:    return '{OP_FIRST, 2'd1, 2'd0, 5'd4, 4'd1};
      6'd7:    return '{OP_TRIPLE, 2'd2, 2'd0, 5'd5, 4'd1};
      6'd8:    return '{OP_TRIPLE, 2'd3, 2'd0, 5'd6, 4'd1};
      6'd9:    return '{OP_PAIR, 2'd0, 2'd1, 5'd0, 4'd1};
      6'd10:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd1};
      6'd11:   return '{OP_FIRST, 2'd2, 2'd0, 5'd7, 4'd2};
      6'd12:   return '{OP_TRIPLE, 2'd3, 2'd0, 5'd8, 4'd2};
      6'd13:   return '{OP_PAIR, 2'd0, 2'd2, 5'd0, 4'd2};
      6'd14:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd2};
      6'd15:   return '{OP_FIRST, 2'd3, 2'd0, 5'd9, 4'd3};
      6'd16:   return '{OP_PAIR, 2'd0, 2'd3, 5'd0, 4'd3};
      6'd17:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd3};
      6'd18:   return '{OP_FIRST, 2'd1, 2'd0, 5'd10, 4'd4};
      6'd19:   return '{OP_TRIPLE, 2'd2, 2'd0, 5'd11, 4'd4};
      6'd20:   return '{OP_TRIPLE, 2'd3, 2'd0, 5'd12, 4'd4};
      6'd21:   return '{OP_PAIR, 2'd1, 2'd1, 5'd0, 4'd4};
      6'd22:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd4};
      6'd23:   return '{OP_FIRST, 2'd2, 2'd0, 5'd13, 4'd5};
      6'd24:   return '{OP_TRIPLE, 2'd3, 2'd0, 5'd14, 4'd5};
      6'd25:   return '{OP_PAIR, 2'd1, 2'd2, 5'd0, 4'd5};
      6'd26:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd5};
      6'd27:   return '{OP_FIRST, 2'd3, 2'd0, 5'd15, 4'd6};
      6'd28:   return '{OP_PAIR, 2'd1, 2'd3, 5'd0, 4'd6};
      6'd29:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd6};
      6'd30:   return '{OP_FIRST, 2'd2, 2'd0, 5'd16, 4'd7};
      6'd31:   return '{OP_TRIPLE, 2'd3, 2'd0, 5'd17, 4'd7};
      6'd32:   return '{OP_PAIR, 2'd2, 2'd2, 5'd0, 4'd7};
      6'd33:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd7};
      6'd34:   return '{OP_FIRST, 2'd3, 2'd0, 5'd18, 4'd8};
      6'd35:   return '{OP_PAIR, 2'd2, 2'd3, 5'd0, 4'd8};
      6'd36:   return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd8};
      6'd37:   return '{OP_FIRST, 2'd3, 2'd0, 5'd19, 4'd9};
      6'd38:   return '{OP_PAIR, 2'd3, 2'd3, 5'd0, 4'd9};
      default: return '{OP_SUM, 2'd0, 2'd0, 5'd0, 4'd9};
    endcase
  endfunction

  // The program in the order of PAIR_COEF and TRIPLE_COEF: pairs (a, b) with a <= b, and within a
  // pair the triples (a, b, c) with b <= c
  function automatic op_t program_ref(int index);
    int  op_count;
    int  triple;
    int  pair;
    op_t ref_op;
    op_count = 0;
    triple = 0;
    pair = 0;
    ref_op = '{OP_SUM, '0, '0, '0, '0};
    for (int a = 0; a < Vars; a++) begin
      for (int b = a; b < Vars; b++) begin
        for (int c = b; c < Vars; c++) begin
          if (op_count == index) begin
            ref_op = '{
                (c == b) ? OP_FIRST : OP_TRIPLE,
                SelW'(c),
                '0,
                TripleW'(triple),
                PairW'(pair)
            };
          end
          op_count++;
          triple++;
        end
        if (op_count == index) ref_op = '{OP_PAIR, SelW'(a), SelW'(b), '0, PairW'(pair)};
        op_count++;
        if (op_count == index) ref_op = '{OP_SUM, '0, '0, '0, PairW'(pair)};
        op_count++;
        pair++;
      end
    end
    return ref_op;
  endfunction

  typedef enum logic [1:0] {
    IDLE,
    PRODUCT,
    ACCUMULATE
  } state_e;

  state_e state_q;
  logic [OpW-1:0] op_index_q;
  op_t op;
  kind_e op_kind_q;
  logic [PairW-1:0] op_pair_q;
  logic signed [UW-1:0] u_q[Vars];
  TAG_T tag_q;
  logic accept;
  logic last;

  assign req_ready_o = state_q == IDLE;
  assign accept = req_valid_i && req_ready_o;
  assign op = program_op(op_index_q);
  assign last = op_index_q == OpW'(Ops - 1);

  // Scaled inputs
  logic signed [IN_W-1:0] phase_scaled;
  logic signed [IN_W-1:0] spread_scaled;
  logic signed [IN_W-1:0] slope_scaled;

  assign phase_scaled  = req_phase_i >>> PhaseShift;
  assign spread_scaled = req_spread_i >>> SpreadShift;
  assign slope_scaled  = req_slope_i >>> SlopeShift;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      u_q[0] <= UW'(phase_scaled);
      u_q[1] <= UW'(spread_scaled);
      u_q[2] <= UW'(req_curve_i);
      u_q[3] <= UW'(slope_scaled);
      tag_q  <= req_tag_i;
    end
  end

  // Multiplier operands
  logic signed [TermW-1:0] term_q;
  logic signed [XW-1:0] pair_q;
  logic signed [OUT_W-1:0] sum_q;
  logic signed [XW-1:0] x;
  logic signed [YW-1:0] y;
  logic signed [YW-1:0] term_factor;
  logic signed [ProdW-1:0] prod_q;

  assign term_factor = YW'(term_q >>> TermShift);

  // Constants selected by comparison, so that no index passes the end of a table
  logic signed [YW-1:0] triple_value;
  logic signed [CoefW-1:0] pair_value;

  always_comb begin
    triple_value = '0;
    for (int k = 0; k < TRIPLES; k++) begin
      if (op.coef == TripleW'(k)) triple_value = YW'(TRIPLE_COEF[k]);
    end
    pair_value = '0;
    for (int k = 0; k < PAIRS; k++) begin
      if (op_pair_q == PairW'(k)) pair_value = PAIR_COEF[k];
    end
  end

  always_comb begin
    unique case (op.kind)
      OP_FIRST, OP_TRIPLE: begin
        x = XW'(u_q[op.x_sel]);
        y = triple_value;
      end
      OP_PAIR: begin
        x = XW'(u_q[op.x_sel]);
        y = YW'(u_q[op.y_sel]);
      end
      default: begin
        x = pair_q;
        y = term_factor;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PRODUCT) begin
      prod_q    <= x * y;
      op_kind_q <= op.kind;
      op_pair_q <= op.pair;
    end
  end

  // Accumulation
  logic signed [TermW-1:0] pair_base;

  assign pair_base = TermW'(pair_value) <<< TermShift;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sum_q <= '0;
    end else if (state_q == ACCUMULATE) begin
      unique case (op_kind_q)
        OP_FIRST:  term_q <= pair_base + TermW'(prod_q);
        OP_TRIPLE: term_q <= term_q + TermW'(prod_q);
        OP_PAIR:   pair_q <= XW'(prod_q);
        default:   sum_q <= sum_q + OUT_W'(prod_q);
      endcase
    end
  end

  // Sequencer
  logic rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= IDLE;
      op_index_q  <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      unique case (state_q)
        IDLE: begin
          if (accept) begin
            state_q    <= PRODUCT;
            op_index_q <= '0;
          end
        end
        PRODUCT: begin
          state_q <= ACCUMULATE;
        end
        default: begin
          if (last) begin
            state_q     <= IDLE;
            rsp_valid_q <= 1'b1;
          end else begin
            state_q    <= PRODUCT;
            op_index_q <= op_index_q + OpW'(1);
          end
        end
      endcase
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_value_o = sum_q;
  assign rsp_tag_o   = tag_q;

  // Constants fit their operands: B the 18-bit multiplier input, and A 2^16 the 36-bit factor
  localparam logic signed [CoefW-1:0] TripleLimit = CoefW'(1) <<< (YW - 1);
  localparam logic signed [CoefW-1:0] PairLimit = CoefW'(1) <<< (TermW - TermShift - 1);

  for (genvar k = 0; k < TRIPLES; k++) begin : g_triple_check
    if (TRIPLE_COEF[k] >= TripleLimit || TRIPLE_COEF[k] < -TripleLimit) begin : g_wide
      $error("TRIPLE_COEF[%0d] does not fit %0d bits", k, YW);
    end
  end
  for (genvar k = 0; k < PAIRS; k++) begin : g_pair_check
    if (PAIR_COEF[k] >= PairLimit || PAIR_COEF[k] < -PairLimit) begin : g_wide
      $error("PAIR_COEF[%0d] does not fit %0d bits", k, TermW - TermShift);
    end
  end
  for (genvar i = 0; i < Ops; i++) begin : g_program_check
    if (program_op(OpW'(i)) != program_ref(i)) begin : g_order
      $error("cubic program entry %0d out of order", i);
    end
  end
  if (Ops != 2 * PAIRS + TRIPLES) begin : g_length_check
    $error("cubic program length %0d", Ops);
  end

`ifndef SYNTHESIS
  // Scaled inputs and the factor of a pair fit their operands
  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> phase_scaled == IN_W'($signed(
      UW'(phase_scaled)
  )))
  else $error("notch stack phase sum out of range");
  a_spread_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> spread_scaled == IN_W'($signed(
      UW'(spread_scaled)
  )))
  else $error("notch stack spread sum out of range");
  a_curve_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> req_curve_i == IN_W'($signed(
      UW'(req_curve_i)
  )))
  else $error("notch stack curvature sum out of range");
  a_slope_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> slope_scaled == IN_W'($signed(
      UW'(slope_scaled)
  )))
  else $error("notch stack magnitude sum out of range");
  a_term_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == PRODUCT && op.kind == OP_SUM |-> (term_q >>> TermShift) == TermW'(term_factor))
  else $error("notch stack factor out of range");
  // The running sum of u_a u_b t fits the output
  logic signed [OUT_W:0] sum_wide;
  assign sum_wide = (OUT_W + 1)'(sum_q) + (OUT_W + 1)'(prod_q);
  a_sum_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ACCUMULATE && op_kind_q == OP_SUM |-> sum_wide == (OUT_W + 1)'(OUT_W'(sum_wide)))
  else $error("notch stack cubic sum out of range");
`endif

endmodule

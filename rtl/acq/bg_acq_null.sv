// Nulling product of the acquisition unit. It keeps the current and the previous null matrix,
// lets the first beat of each accumulation choose one of them by its sample index, and applies the
// first two rows of the chosen matrix to the beat's three channels. The result leaves exactly
// three cycles after the beat; with an identity or saturated matrix the loops pass unchanged.
module bg_acq_null #(
    parameter type bb_t  = bg_pkg::bg_bb_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  mat_t               mat_i,
    input  logic               mat_valid_i,
    input  logic               beat_i,
    input  logic               first_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The choice compares the low 32 bits of the index
    input  bb_t                bb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bg_pkg::bg_cplx16_t z0_o,
    output bg_pkg::bg_cplx16_t z1_o
);

  import bg_pkg::*;

  localparam int unsigned ProdW = 2 * BG_BB_W;
  localparam int unsigned SumW = ProdW + 3;
  localparam int unsigned RndShift = 15;
  localparam logic [BG_IDX_W-1:0] ChoiceLead = BG_IDX_W'(65);

  function automatic mat_t ident_marker();
    mat_t value;
    value = '0;
    value.ident = 1'b1;
    for (int c = 0; c < BG_CHANS; c++) begin
      value.diag[c] = BG_NULL_IDENT_DIAG;
    end
    return value;
  endfunction

  // Current and previous publication
  mat_t cur_q;
  mat_t prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= ident_marker();
      prev_q <= ident_marker();
    end else if (mat_valid_i) begin
      cur_q  <= mat_i;
      prev_q <= cur_q;
    end
  end

  // Choice by the accumulation's first beat: the current matrix when 4q - 65 - m_last >= 0
  // Rows 0 and 1 need M_00, M_11 and the three entries above the diagonal
  typedef struct packed {
    logic [1:0][BG_NULL_W-1:0] diag;
    bg_cplx16_t [BG_CHANS-1:0] off;
  } rows_t;

  logic [BG_IDX_W-1:0] lag;
  /* verilator lint_off UNUSEDSIGNAL */  // the fold needs neither the index nor k of its matrix
  mat_t chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  rows_t sel_q;
  logic use_q;

  assign lag = {bb_i.m[BG_IDX_W-3:0], 2'b00} - ChoiceLead - cur_q.m_last;
  assign chosen = lag[BG_IDX_W-1] ? prev_q : cur_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '{diag: {BG_NULL_IDENT_DIAG, BG_NULL_IDENT_DIAG}, off: '0};
      use_q <= 1'b0;
    end else if (beat_i && first_i) begin
      sel_q <= '{diag: chosen.diag[1:0], off: chosen.off};
      use_q <= !chosen.ident && !chosen.sat;
    end
  end

  // Stage 1: the beat's channels
  bg_cplx16_t [BG_CHANS-1:0] x1_q;
  logic valid1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= beat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      x1_q <= {bb_i.loop2, bb_i.loop1, bb_i.loop0};
    end
  end

  // Stage 2: 20 real products, row k and channel j, each complex product as four parts
  typedef struct packed {
    logic signed [ProdW-1:0] rr;
    logic signed [ProdW-1:0] ii;
    logic signed [ProdW-1:0] ri;
    logic signed [ProdW-1:0] ir;
  } cprod_t;

  function automatic cprod_t cmul(bg_cplx16_t a, bg_cplx16_t b);
    cprod_t p;
    p.rr = ProdW'(a.re) * ProdW'(b.re);
    p.ii = ProdW'(a.im) * ProdW'(b.im);
    p.ri = ProdW'(a.re) * ProdW'(b.im);
    p.ir = ProdW'(a.im) * ProdW'(b.re);
    return p;
  endfunction

  // Real diagonal entries, never above 32767: products with re and im only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cprod_t rmul(logic [BG_NULL_W-1:0] d, bg_cplx16_t b);
    cprod_t p;
    p.rr = ProdW'($signed({1'b0, d[BG_NULL_W-2:0]})) * ProdW'(b.re);
    p.ri = ProdW'($signed({1'b0, d[BG_NULL_W-2:0]})) * ProdW'(b.im);
    p.ii = '0;
    p.ir = '0;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cprod_t [1:0][BG_CHANS-1:0] prod2_q;
  bg_cplx16_t [1:0] raw2_q;
  logic valid2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      prod2_q[0][0] <= rmul(sel_q.diag[0], x1_q[0]);
      prod2_q[0][1] <= cmul(sel_q.off[BG_OFF_01], x1_q[1]);
      prod2_q[0][2] <= cmul(sel_q.off[BG_OFF_02], x1_q[2]);
      // M_10 = conj(M_01), applied in the sum below so that -32768 needs no negation
      prod2_q[1][0] <= cmul(sel_q.off[BG_OFF_01], x1_q[0]);
      prod2_q[1][1] <= rmul(sel_q.diag[1], x1_q[1]);
      prod2_q[1][2] <= cmul(sel_q.off[BG_OFF_12], x1_q[2]);
      raw2_q <= {x1_q[1], x1_q[0]};
    end
  end

  // Stage 3: exact row sums with the rounding constant
  logic signed [1:0][SumW-1:0] sum_re3_q;
  logic signed [1:0][SumW-1:0] sum_im3_q;
  bg_cplx16_t [1:0] raw3_q;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      for (int k = 0; k < 2; k++) begin
        logic signed [SumW-1:0] re;
        logic signed [SumW-1:0] im;
        re = SumW'(1) <<< (RndShift - 1);
        im = SumW'(1) <<< (RndShift - 1);
        for (int j = 0; j < BG_CHANS; j++) begin
          if (k == 1 && j == 0) begin
            re = re + SumW'(prod2_q[k][j].rr) + SumW'(prod2_q[k][j].ii);
            im = im + SumW'(prod2_q[k][j].ri) - SumW'(prod2_q[k][j].ir);
          end else begin
            re = re + SumW'(prod2_q[k][j].rr) - SumW'(prod2_q[k][j].ii);
            im = im + SumW'(prod2_q[k][j].ri) + SumW'(prod2_q[k][j].ir);
          end
        end
        sum_re3_q[k] <= re;
        sum_im3_q[k] <= im;
      end
      raw3_q <= raw2_q;
    end
  end

  // Rounding shift and saturation, in the cycle the fold takes the result
  localparam logic signed [SumW-1:0] PartMax = SumW'(32767);
  localparam logic signed [SumW-1:0] PartMin = -SumW'(32768);

  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the rounded-off fraction
  function automatic logic signed [BG_BB_W-1:0] sat16(logic signed [SumW-1:0] sum);
    logic signed [SumW-1:0] value;
    value = sum >>> RndShift;
    if (value > PartMax) begin
      return 16'sh7FFF;
    end else if (value < PartMin) begin
      return 16'sh8000;
    end
    return value[BG_BB_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (use_q) begin
      z0_o = '{re: sat16(sum_re3_q[0]), im: sat16(sum_im3_q[0])};
      z1_o = '{re: sat16(sum_re3_q[1]), im: sat16(sum_im3_q[1])};
    end else begin
      z0_o = raw3_q[0];
      z1_o = raw3_q[1];
    end
  end

`ifndef SYNTHESIS
  // The choice must stay put while a beat is in the product
  a_choice_after_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_i && first_i |-> !valid1_q && !valid2_q)
  else $error("bg_acq_null: matrix chosen while a beat was in the product");
  a_diag_non_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mat_valid_i |-> !mat_i.diag[0][BG_NULL_W-1] && !mat_i.diag[1][BG_NULL_W-1])
  else $error("bg_acq_null: negative diagonal entry published");
`endif

endmodule

// Product schedule of the weight engine, without state. Each step index names two operands, the
// accumulator that takes the product and whether it is subtracted. The sections compute b = M alpha
// with the numerator w^T alpha, the quadratic form, f = nu rec, u = f conj(beta), and for a switch
// group the steered response w^T beta.
module bg_track_null_schedule
  import bg_track_null_pkg::*;
#(
    parameter type mat_t = bg_pkg::bg_null_mat_t
) (
    input  logic        [ NULL_INDEX_W-1:0] index_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the products use only the matrix entries
    input  mat_t                            mat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [NULL_WEIGHT_W-1:0] w_i    [NULL_PARTS],
    input  logic signed [ NULL_ALPHA_W-1:0] alpha_i[NULL_PARTS],
    input  logic signed [  NULL_BETA_W-1:0] beta_i [NULL_PARTS],
    input  logic signed [    NULL_NU_W-1:0] nu_i   [         2],
    input  logic signed [     NULL_F_W-1:0] f_i    [         2],
    input  logic        [   NULL_REC_W-1:0] rec_i,
    output logic signed [    NULL_OP_W-1:0] op_a_o,
    output logic signed [    NULL_OP_W-1:0] op_b_o,
    output logic        [  NULL_DEST_W-1:0] dest_o,
    output logic                            neg_o
);

  import bg_pkg::*;

  localparam int unsigned OpW = NULL_OP_W;
  localparam int unsigned DestW = NULL_DEST_W;
  localparam logic [DestW-1:0] AccNumRe = NULL_ACC_NUM_RE;
  localparam logic [DestW-1:0] AccNumIm = NULL_ACC_NUM_IM;
  localparam logic [DestW-1:0] AccDen = NULL_ACC_DEN;
  localparam logic [DestW-1:0] AccFRe = NULL_ACC_F_RE;
  localparam logic [DestW-1:0] AccFIm = NULL_ACC_F_IM;

  // Operand sources: the first factor from M, w, alpha, nu or f, the second from alpha, beta or rec
  typedef enum logic [4:0] {
    SrcM00,
    SrcM11,
    SrcM22,
    SrcM01Re,
    SrcM01Im,
    SrcM02Re,
    SrcM02Im,
    SrcM12Re,
    SrcM12Im,
    SrcW0Re,
    SrcW0Im,
    SrcW1Re,
    SrcW1Im,
    SrcW2Re,
    SrcW2Im,
    SrcA0Re,
    SrcA0Im,
    SrcA1Re,
    SrcA1Im,
    SrcA2Re,
    SrcA2Im,
    SrcNuRe,
    SrcNuIm,
    SrcFRe,
    SrcFIm
  } src_a_e;

  typedef enum logic [3:0] {
    OpA0Re,
    OpA0Im,
    OpA1Re,
    OpA1Im,
    OpA2Re,
    OpA2Im,
    OpB0Re,
    OpB0Im,
    OpB1Re,
    OpB1Im,
    OpB2Re,
    OpB2Im,
    OpRec
  } src_b_e;

  typedef struct packed {
    src_a_e           a;
    src_b_e           b;
    logic [DestW-1:0] dest;
    logic             neg;
  } step_t;

  // b = M alpha (30), num = w^T alpha (12), den (6), f (2), u = f conj(beta) (12), w^T beta (12)
  function automatic step_t schedule(logic [NULL_INDEX_W-1:0] index);
    case (index)
      7'd0: return '{SrcM00, OpA0Re, 4'd0, 1'b0};
      7'd1: return '{SrcM01Re, OpA1Re, 4'd0, 1'b0};
      7'd2: return '{SrcM01Im, OpA1Im, 4'd0, 1'b1};
      7'd3: return '{SrcM02Re, OpA2Re, 4'd0, 1'b0};
      7'd4: return '{SrcM02Im, OpA2Im, 4'd0, 1'b1};
      7'd5: return '{SrcM00, OpA0Im, 4'd1, 1'b0};
      7'd6: return '{SrcM01Re, OpA1Im, 4'd1, 1'b0};
      7'd7: return '{SrcM01Im, OpA1Re, 4'd1, 1'b0};
      7'd8: return '{SrcM02Re, OpA2Im, 4'd1, 1'b0};
      7'd9: return '{SrcM02Im, OpA2Re, 4'd1, 1'b0};
      7'd10: return '{SrcM01Re, OpA0Re, 4'd2, 1'b0};
      7'd11: return '{SrcM01Im, OpA0Im, 4'd2, 1'b0};
      7'd12: return '{SrcM11, OpA1Re, 4'd2, 1'b0};
      7'd13: return '{SrcM12Re, OpA2Re, 4'd2, 1'b0};
      7'd14: return '{SrcM12Im, OpA2Im, 4'd2, 1'b1};
      7'd15: return '{SrcM01Re, OpA0Im, 4'd3, 1'b0};
      7'd16: return '{SrcM01Im, OpA0Re, 4'd3, 1'b1};
      7'd17: return '{SrcM11, OpA1Im, 4'd3, 1'b0};
      7'd18: return '{SrcM12Re, OpA2Im, 4'd3, 1'b0};
      7'd19: return '{SrcM12Im, OpA2Re, 4'd3, 1'b0};
      7'd20: return '{SrcM02Re, OpA0Re, 4'd4, 1'b0};
      7'd21: return '{SrcM02Im, OpA0Im, 4'd4, 1'b0};
      7'd22: return '{SrcM12Re, OpA1Re, 4'd4, 1'b0};
      7'd23: return '{SrcM12Im, OpA1Im, 4'd4, 1'b0};
      7'd24: return '{SrcM22, OpA2Re, 4'd4, 1'b0};
      7'd25: return '{SrcM02Re, OpA0Im, 4'd5, 1'b0};
      7'd26: return '{SrcM02Im, OpA0Re, 4'd5, 1'b1};
      7'd27: return '{SrcM12Re, OpA1Im, 4'd5, 1'b0};
      7'd28: return '{SrcM12Im, OpA1Re, 4'd5, 1'b1};
      7'd29: return '{SrcM22, OpA2Im, 4'd5, 1'b0};
      7'd30: return '{SrcW0Re, OpA0Re, AccNumRe, 1'b0};
      7'd31: return '{SrcW0Im, OpA0Im, AccNumRe, 1'b1};
      7'd32: return '{SrcW1Re, OpA1Re, AccNumRe, 1'b0};
      7'd33: return '{SrcW1Im, OpA1Im, AccNumRe, 1'b1};
      7'd34: return '{SrcW2Re, OpA2Re, AccNumRe, 1'b0};
      7'd35: return '{SrcW2Im, OpA2Im, AccNumRe, 1'b1};
      7'd36: return '{SrcW0Re, OpA0Im, AccNumIm, 1'b0};
      7'd37: return '{SrcW0Im, OpA0Re, AccNumIm, 1'b0};
      7'd38: return '{SrcW1Re, OpA1Im, AccNumIm, 1'b0};
      7'd39: return '{SrcW1Im, OpA1Re, AccNumIm, 1'b0};
      7'd40: return '{SrcW2Re, OpA2Im, AccNumIm, 1'b0};
      7'd41: return '{SrcW2Im, OpA2Re, AccNumIm, 1'b0};
      7'd42: return '{SrcA0Re, OpB0Re, AccDen, 1'b0};
      7'd43: return '{SrcA0Im, OpB0Im, AccDen, 1'b0};
      7'd44: return '{SrcA1Re, OpB1Re, AccDen, 1'b0};
      7'd45: return '{SrcA1Im, OpB1Im, AccDen, 1'b0};
      7'd46: return '{SrcA2Re, OpB2Re, AccDen, 1'b0};
      7'd47: return '{SrcA2Im, OpB2Im, AccDen, 1'b0};
      7'd48: return '{SrcNuRe, OpRec, AccFRe, 1'b0};
      7'd49: return '{SrcNuIm, OpRec, AccFIm, 1'b0};
      7'd50: return '{SrcFRe, OpB0Re, 4'd0, 1'b0};
      7'd51: return '{SrcFIm, OpB0Im, 4'd0, 1'b0};
      7'd52: return '{SrcFIm, OpB0Re, 4'd1, 1'b0};
      7'd53: return '{SrcFRe, OpB0Im, 4'd1, 1'b1};
      7'd54: return '{SrcFRe, OpB1Re, 4'd2, 1'b0};
      7'd55: return '{SrcFIm, OpB1Im, 4'd2, 1'b0};
      7'd56: return '{SrcFIm, OpB1Re, 4'd3, 1'b0};
      7'd57: return '{SrcFRe, OpB1Im, 4'd3, 1'b1};
      7'd58: return '{SrcFRe, OpB2Re, 4'd4, 1'b0};
      7'd59: return '{SrcFIm, OpB2Im, 4'd4, 1'b0};
      7'd60: return '{SrcFIm, OpB2Re, 4'd5, 1'b0};
      7'd61: return '{SrcFRe, OpB2Im, 4'd5, 1'b1};
      7'd62: return '{SrcW0Re, OpB0Re, AccFRe, 1'b0};
      7'd63: return '{SrcW0Im, OpB0Im, AccFRe, 1'b1};
      7'd64: return '{SrcW1Re, OpB1Re, AccFRe, 1'b0};
      7'd65: return '{SrcW1Im, OpB1Im, AccFRe, 1'b1};
      7'd66: return '{SrcW2Re, OpB2Re, AccFRe, 1'b0};
      7'd67: return '{SrcW2Im, OpB2Im, AccFRe, 1'b1};
      7'd68: return '{SrcW0Re, OpB0Im, AccFIm, 1'b0};
      7'd69: return '{SrcW0Im, OpB0Re, AccFIm, 1'b0};
      7'd70: return '{SrcW1Re, OpB1Im, AccFIm, 1'b0};
      7'd71: return '{SrcW1Im, OpB1Re, AccFIm, 1'b0};
      7'd72: return '{SrcW2Re, OpB2Im, AccFIm, 1'b0};
      7'd73: return '{SrcW2Im, OpB2Re, AccFIm, 1'b0};
      default: return '{SrcM00, OpA0Re, 4'd0, 1'b0};
    endcase
  endfunction

  // Operand selection
  step_t step;
  logic signed [OpW-1:0] op_a;
  logic signed [OpW-1:0] op_b;

  assign step = schedule(index_i);

  always_comb begin
    case (step.a)
      SrcM00:   op_a = OpW'({1'b0, mat_i.diag[0]});
      SrcM11:   op_a = OpW'({1'b0, mat_i.diag[1]});
      SrcM22:   op_a = OpW'({1'b0, mat_i.diag[2]});
      SrcM01Re: op_a = OpW'(mat_i.off[BG_OFF_01].re);
      SrcM01Im: op_a = OpW'(mat_i.off[BG_OFF_01].im);
      SrcM02Re: op_a = OpW'(mat_i.off[BG_OFF_02].re);
      SrcM02Im: op_a = OpW'(mat_i.off[BG_OFF_02].im);
      SrcM12Re: op_a = OpW'(mat_i.off[BG_OFF_12].re);
      SrcM12Im: op_a = OpW'(mat_i.off[BG_OFF_12].im);
      SrcW0Re:  op_a = OpW'(w_i[0]);
      SrcW0Im:  op_a = OpW'(w_i[1]);
      SrcW1Re:  op_a = OpW'(w_i[2]);
      SrcW1Im:  op_a = OpW'(w_i[3]);
      SrcW2Re:  op_a = OpW'(w_i[4]);
      SrcW2Im:  op_a = OpW'(w_i[5]);
      SrcA0Re:  op_a = OpW'(alpha_i[0]);
      SrcA0Im:  op_a = OpW'(alpha_i[1]);
      SrcA1Re:  op_a = OpW'(alpha_i[2]);
      SrcA1Im:  op_a = OpW'(alpha_i[3]);
      SrcA2Re:  op_a = OpW'(alpha_i[4]);
      SrcA2Im:  op_a = OpW'(alpha_i[5]);
      SrcNuRe:  op_a = OpW'(nu_i[0]);
      SrcNuIm:  op_a = OpW'(nu_i[1]);
      SrcFRe:   op_a = OpW'(f_i[0]);
      default:  op_a = OpW'(f_i[1]);
    endcase
    case (step.b)
      OpA0Re:  op_b = OpW'(alpha_i[0]);
      OpA0Im:  op_b = OpW'(alpha_i[1]);
      OpA1Re:  op_b = OpW'(alpha_i[2]);
      OpA1Im:  op_b = OpW'(alpha_i[3]);
      OpA2Re:  op_b = OpW'(alpha_i[4]);
      OpA2Im:  op_b = OpW'(alpha_i[5]);
      OpB0Re:  op_b = OpW'(beta_i[0]);
      OpB0Im:  op_b = OpW'(beta_i[1]);
      OpB1Re:  op_b = OpW'(beta_i[2]);
      OpB1Im:  op_b = OpW'(beta_i[3]);
      OpB2Re:  op_b = OpW'(beta_i[4]);
      OpB2Im:  op_b = OpW'(beta_i[5]);
      default: op_b = OpW'({1'b0, rec_i});
    endcase
  end

  assign op_a_o = op_a;
  assign op_b_o = op_b;
  assign dest_o = step.dest;
  assign neg_o  = step.neg;

endmodule

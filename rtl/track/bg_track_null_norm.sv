// Normalization of the weight engine, without state. It finds how far the look direction, b, the
// numerator and the two responses must be shifted to fit their operand widths, the exponent of the
// denominator and its test against the fallback limit, and the final shift of u. Every value is
// folded to its magnitude bits first, so a negative value needs as many bits as its complement.
module bg_track_null_norm
  import bg_track_null_pkg::*;
(
    input  logic signed [  NULL_SIG_W-1:0] look_i      [NULL_PARTS],
    input  logic signed [  NULL_ACC_W-1:0] acc_i       [ NULL_ACCS],
    input  logic signed [NULL_ALPHA_W-1:0] alpha_i     [NULL_PARTS],
    input  logic        [NULL_SHIFT_W-1:0] den_e_i,
    input  logic        [NULL_SHIFT_W-1:0] e_i,
    input  logic        [NULL_SHIFT_W-1:0] sn_i,
    output logic        [NULL_SHIFT_W-1:0] sh_o,
    output logic        [NULL_SHIFT_W-1:0] sb_o,
    output logic        [NULL_SHIFT_W-1:0] sn_o,
    output logic        [NULL_SHIFT_W-1:0] sm_o,
    output logic        [NULL_SHIFT_W-1:0] ss_o,
    output logic        [NULL_SHIFT_W-1:0] den_bits_o,
    output logic                           den_low_o,
    output logic signed [  NULL_SHIFT_W:0] shift_t_o,
    output logic                           alpha_zero_o
);

  localparam int unsigned AccW = NULL_ACC_W;
  localparam int unsigned ShiftW = NULL_SHIFT_W;

  // Bits needed beyond the sign: a value fits in n + 1 signed bits when this is at most n
  function automatic logic [ShiftW-1:0] magnitude_bits(logic [AccW-1:0] folded);
    logic [ShiftW-1:0] bits;
    bits = '0;
    for (int i = 0; i < AccW; i++) begin
      if (folded[i]) bits = ShiftW'(i + 1);
    end
    return bits;
  endfunction

  function automatic logic [AccW-1:0] fold(logic signed [AccW-1:0] value);
    return value ^ {AccW{value[AccW-1]}};
  endfunction

  // Right shift that brings a value of the given magnitude bits into a signed width
  function automatic logic [ShiftW-1:0] fit_shift(logic [AccW-1:0] folded, int unsigned width);
    logic [ShiftW-1:0] bits;
    bits = magnitude_bits(folded);
    return (bits > ShiftW'(width - 1)) ? bits - ShiftW'(width - 1) : '0;
  endfunction

  // Folded magnitudes
  logic [AccW-1:0] look_fold;
  logic [AccW-1:0] b_fold;
  logic [AccW-1:0] num_fold;
  logic [AccW-1:0] steer_fold;

  always_comb begin
    look_fold = '0;
    b_fold    = '0;
    for (int i = 0; i < NULL_PARTS; i++) begin
      look_fold = look_fold | fold(AccW'(look_i[i]));
      b_fold    = b_fold | fold(acc_i[i]);
    end
    num_fold   = fold(acc_i[NULL_ACC_NUM_RE]) | fold(acc_i[NULL_ACC_NUM_IM]);
    steer_fold = fold(acc_i[NULL_ACC_F_RE]) | fold(acc_i[NULL_ACC_F_IM]);
  end

  // Shifts
  assign sh_o       = fit_shift(look_fold, NULL_ALPHA_W);
  assign sb_o       = fit_shift(b_fold, NULL_BETA_W);
  assign sn_o       = fit_shift(num_fold, NULL_NU_W);
  assign sm_o       = fit_shift(num_fold, NULL_RESP_W);
  assign ss_o       = fit_shift(steer_fold, NULL_RESP_W);
  assign den_bits_o = magnitude_bits(acc_i[NULL_ACC_DEN]);

  // den < 2^DEN_E, a negative den included
  assign den_low_o  = acc_i[NULL_ACC_DEN][AccW-1] || (den_bits_o <= den_e_i);
  assign shift_t_o  = (ShiftW + 1)'(e_i) - (ShiftW + 1)'(sn_i);

  always_comb begin
    alpha_zero_o = 1'b1;
    for (int i = 0; i < NULL_PARTS; i++) begin
      if (alpha_i[i] != '0) alpha_zero_o = 1'b0;
    end
  end

endmodule

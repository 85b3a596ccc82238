// Normalization of the weight engine, without state. It finds how far alpha, b and the numerator
// must be shifted to fit their operand widths, the exponent of the denominator and whether the
// denominator is below the fallback limit, and the final shift of u. Every value is folded to its
// magnitude bits first, so a negative value needs as many bits as its complement.
module bg_track_null_norm
  import bg_track_null_pkg::*;
#(
    parameter int unsigned SIG_W = 32
) (
    input  logic signed [       SIG_W-1:0] sig_i       [NULL_PARTS],
    input  logic signed [  NULL_ACC_W-1:0] acc_i       [ NULL_ACCS],
    input  logic signed [NULL_ALPHA_W-1:0] alpha_i     [NULL_PARTS],
    input  logic        [             5:0] den_e_i,
    input  logic        [             5:0] e_i,
    input  logic        [             5:0] sn_i,
    output logic        [             5:0] sh_o,
    output logic        [             5:0] sb_o,
    output logic        [             5:0] sn_o,
    output logic        [             5:0] den_bits_o,
    output logic                           den_low_o,
    output logic signed [             6:0] shift_t_o,
    output logic                           alpha_zero_o
);

  localparam int unsigned AccW = NULL_ACC_W;

  // Bits needed beyond the sign: a value fits in n + 1 signed bits when this is at most n
  function automatic logic [5:0] magnitude_bits(logic [AccW-1:0] folded);
    logic [5:0] bits;
    bits = '0;
    for (int i = 0; i < AccW; i++) begin
      if (folded[i]) bits = 6'(i + 1);
    end
    return bits;
  endfunction

  function automatic logic [AccW-1:0] fold(logic signed [AccW-1:0] value);
    return value ^ {AccW{value[AccW-1]}};
  endfunction

  // Shifts and normalisation
  logic [AccW-1:0] sig_fold;
  logic [AccW-1:0] b_fold;
  logic [AccW-1:0] num_fold;

  always_comb begin
    sig_fold = '0;
    b_fold   = '0;
    for (int i = 0; i < NULL_PARTS; i++) begin
      sig_fold = sig_fold | fold(AccW'(sig_i[i]));
      b_fold   = b_fold | fold(acc_i[i]);
    end
    num_fold = fold(acc_i[NULL_ACC_NUM_RE]) | fold(acc_i[NULL_ACC_NUM_IM]);
  end

  assign sh_o = (magnitude_bits(
      sig_fold
  ) > 6'(NULL_ALPHA_W - 1)) ? magnitude_bits(
      sig_fold
  ) - 6'(NULL_ALPHA_W - 1) : '0;
  assign sb_o = (magnitude_bits(
      b_fold
  ) > 6'(NULL_BETA_W - 1)) ? magnitude_bits(
      b_fold
  ) - 6'(NULL_BETA_W - 1) : '0;
  assign sn_o = (magnitude_bits(
      num_fold
  ) > 6'(NULL_NU_W - 1)) ? magnitude_bits(
      num_fold
  ) - 6'(NULL_NU_W - 1) : '0;
  assign den_bits_o = magnitude_bits(acc_i[NULL_ACC_DEN]);
  // den < 2^DEN_E, a negative den included
  assign den_low_o = acc_i[NULL_ACC_DEN][AccW-1] || (den_bits_o <= den_e_i);
  assign shift_t_o = 7'(e_i) - 7'(sn_i);

  always_comb begin
    alpha_zero_o = 1'b1;
    for (int i = 0; i < NULL_PARTS; i++) begin
      if (alpha_i[i] != '0) alpha_zero_o = 1'b0;
    end
  end

endmodule

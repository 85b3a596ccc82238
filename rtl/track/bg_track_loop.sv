// Loop arithmetic of the group engine. It holds the six captured points, the statistics, the slot's
// loop settings and loop state, and one two-stage multiplier that the sequencer steps through the
// interpolation, squares, amplitude and gain products. Every register here moves only on a strobe
// from the sequencer, so the two modules together behave as one state machine.
module bg_track_loop #(
    parameter int unsigned CHANS = 2,
    parameter int unsigned STAT_W = 172,
    parameter int unsigned STATE_W = 100,
    parameter int unsigned STATE_LOCK_BIT = 10
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Group and loaded state
    input  logic                      load_i,
    input  logic                      init_i,
    input  logic        [STATE_W-1:0] state_i,
    input  logic        [       31:0] loop_word_i,
    input  logic        [       31:0] lock_word_i,
    input  logic        [        4:0] count_i,
    input  logic        [       15:0] sub16_i,
    input  logic        [       15:0] env_frac_i,
    // Point and statistics capture
    input  logic                      read_cap_i,
    input  logic        [        2:0] read_index_i,
    input  logic        [       63:0] acc_rdata_i,
    input  logic        [ STAT_W-1:0] stat_rdata_i,
    // Multiplier steps
    input  logic                      mul_a_i,
    input  logic                      mul_b_i,
    input  logic        [        4:0] mul_issue_i,
    input  logic        [        4:0] mul_take_i,
    output logic                      mul_done_o,
    // Derived values
    input  logic                      prep1_i,
    input  logic                      prep2_i,
    output logic signed [       31:0] z_re_o,
    output logic signed [       31:0] z_im_o,
    output logic signed [       31:0] early_re_o,
    output logic signed [       31:0] early_im_o,
    output logic signed [       31:0] late_re_o,
    output logic signed [       31:0] late_im_o,
    output logic signed [       15:0] amp_o        [2*CHANS],
    // Carrier and envelope inputs
    input  logic                      err_take_i,
    input  logic signed [       31:0] err_i,
    input  logic                      shift_take_i,
    input  logic signed [       17:0] disc_i,
    // Updates
    input  logic                      update1_i,
    input  logic                      update2_i,
    input  logic                      update3_i,
    input  logic                      update4_i,
    // Loop state
    output logic signed [       47:0] step_o,
    output logic signed [       47:0] rate_o,
    output logic signed [       23:0] xenv_o,
    output logic signed [       15:0] snr_o,
    output logic                      snr_full_o,
    output logic                      lock_o,
    output logic                      lock_before_o,
    output logic        [STATE_W-1:0] state_wdata_o
);

  import bg_pkg::*;

  localparam int unsigned MulA = 36;
  localparam int unsigned MulB = 18;
  localparam int unsigned MulP = MulA + MulB;
  localparam int unsigned Parts = 2 * CHANS;
  localparam int unsigned NumMulA = 12 + Parts;
  localparam int unsigned QW = 60;
  localparam int unsigned SumW = 28;
  localparam int unsigned ALsb = (CHANS > 2) ? 180 : 0;
  localparam int unsigned TakeW = $clog2(NumMulA);
  localparam int unsigned AmpW = $clog2(Parts);
  localparam logic signed [23:0] XenvMin = -24'sd393216;
  localparam logic signed [23:0] XenvMax = 24'sd327680;
  localparam logic signed [47:0] RateMax = 48'sh7fff_ffff_ffff;

  // Settings
  logic        [          6:0] kp_m_q;
  logic        [          3:0] kp_e_q;
  logic        [          6:0] ki_m_q;
  logic        [          3:0] ki_e_q;
  logic        [          2:0] ke_e_q;
  logic        [          1:0] snr_e_q;
  logic        [          1:0] gear_q;
  logic        [          2:0] gear_len_q;
  logic        [          5:0] gear_count_q;
  logic        [          1:0] boost_q;
  logic        [          4:0] shift_p_q;
  logic        [          4:0] shift_i_q;
  logic signed [          7:0] lock_on_q;
  logic signed [          7:0] lock_off_q;
  logic        [          3:0] on_cnt_q;
  logic        [          3:0] off_cnt_q;
  logic signed [          7:0] snr_ofs_q;

  // Loop state
  logic signed [BG_TRIM_W-1:0] rate_q;
  logic signed [         23:0] xenv_q;
  logic signed [         15:0] snr_q;
  logic                        snr_full_q;
  logic                        lock_q;
  logic                        lock_before_q;
  logic        [          3:0] lock_count_q;

  // Points and statistics
  logic signed [ BG_GRP_W-1:0] point_re_q    [      6];
  logic signed [ BG_GRP_W-1:0] point_im_q    [      6];
  logic        [       QW-1:0] q_sum_q;
  logic signed [     SumW-1:0] a_sum_q       [  Parts];

  // Multiplier
  logic                        mul_valid;
  logic signed [     MulA-1:0] mul_a;
  logic signed [     MulB-1:0] mul_b;
  logic signed [     MulP-1:0] mul_p;
  logic signed [     MulP-1:0] prod_q        [NumMulA];

  // Derived values
  logic signed [ BG_GRP_W-1:0] z_re_q;
  logic signed [ BG_GRP_W-1:0] z_im_q;
  logic signed [ BG_GRP_W-1:0] early_re_q;
  logic signed [ BG_GRP_W-1:0] early_im_q;
  logic signed [ BG_GRP_W-1:0] late_re_q;
  logic signed [ BG_GRP_W-1:0] late_im_q;
  logic signed [         33:0] round_q       [      6];
  logic        [         63:0] sq_re_q;
  logic        [         63:0] sq_im_q;
  logic        [         63:0] nq_q;
  logic        [         63:0] num_q;
  logic        [         63:0] den_q;
  logic signed [         15:0] amp_q         [  Parts];
  logic signed [         35:0] delta_q;
  logic signed [BG_STEP_W-1:0] step_q;
  logic signed [         47:0] rate_inc_q;
  logic signed [         18:0] db_q;
  logic signed [         15:0] snr_group_q;
  logic signed [         15:0] snr_new_q;
  logic                        snr_update_q;

  // Logarithms of the SNR terms
  logic        [         17:0] log_num_q;
  logic        [         17:0] log_den_q;

  /* verilator lint_off UNUSEDSIGNAL */  // rounding shifts drop the low and guard bits
  function automatic logic signed [31:0] round16(logic signed [MulP-1:0] value);
    logic signed [MulP:0] rounded;
    rounded = (MulP + 1)'(value) + (MulP + 1)'(32768);
    return rounded[47:16];
  endfunction

  function automatic logic signed [47:0] round_shift(logic signed [MulP-1:0] value,
                                                     logic [4:0] shift);
    logic signed [MulP:0] rounded;
    rounded = (MulP + 1)'(value) + ((MulP + 1)'(1) <<< (shift - 5'd1));
    return 48'(rounded >>> shift);
  endfunction

  function automatic logic signed [15:0] clamp_amp(logic signed [MulP-1:0] value);
    logic signed [MulP:0] rounded;
    logic signed [MulP-22:0] shifted;
    rounded = (MulP + 1)'(value) + (MulP + 1)'(2097152);
    shifted = rounded[MulP:22];
    if (shifted > (MulP - 21)'(32767)) return 16'sd32767;
    if (shifted < -(MulP - 21)'(32767)) return -16'sd32767;
    return shifted[15:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Multiplier operands, one product per step
  logic signed [32:0] diff_z_re;
  logic signed [32:0] diff_z_im;
  logic signed [32:0] diff_e_re;
  logic signed [32:0] diff_e_im;
  logic signed [32:0] diff_l_re;
  logic signed [32:0] diff_l_im;
  logic        [16:0] recip;

  assign diff_z_re = 33'(point_re_q[1]) - 33'(point_re_q[0]);
  assign diff_z_im = 33'(point_im_q[1]) - 33'(point_im_q[0]);
  assign diff_e_re = 33'(point_re_q[3]) - 33'(point_re_q[2]);
  assign diff_e_im = 33'(point_im_q[3]) - 33'(point_im_q[2]);
  assign diff_l_re = 33'(point_re_q[5]) - 33'(point_re_q[4]);
  assign diff_l_im = 33'(point_im_q[5]) - 33'(point_im_q[4]);
  assign recip     = bg_track_pkg::recip(count_i);

  // Amplitude products follow the twelve loop products
  logic [AmpW-1:0] amp_index;
  logic signed [SumW-1:0] amp_sum;

  assign amp_index = AmpW'(mul_issue_i - 5'd12);

  // Selected by comparison, because six sums leave two indices past the end
  always_comb begin
    amp_sum = '0;
    for (int i = 0; i < Parts; i++) begin
      if (amp_index == AmpW'(i)) amp_sum = a_sum_q[i];
    end
  end

  always_comb begin
    mul_valid = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    if (mul_a_i) begin
      mul_valid = 1'b1;
      case (mul_issue_i)
        5'd0: begin
          mul_a = MulA'(diff_z_re);
          mul_b = MulB'({1'b0, sub16_i});
        end
        5'd1: begin
          mul_a = MulA'(diff_z_im);
          mul_b = MulB'({1'b0, sub16_i});
        end
        5'd2: begin
          mul_a = MulA'(diff_e_re);
          mul_b = MulB'({1'b0, env_frac_i});
        end
        5'd3: begin
          mul_a = MulA'(diff_e_im);
          mul_b = MulB'({1'b0, env_frac_i});
        end
        5'd4: begin
          mul_a = MulA'(diff_l_re);
          mul_b = MulB'({1'b0, env_frac_i});
        end
        5'd5: begin
          mul_a = MulA'(diff_l_im);
          mul_b = MulB'({1'b0, env_frac_i});
        end
        5'd6: begin
          mul_a = MulA'(point_re_q[0]);
          mul_b = MulB'($signed(point_re_q[0][31:16]));
        end
        5'd7: begin
          mul_a = MulA'(point_re_q[0]);
          mul_b = MulB'({1'b0, point_re_q[0][15:0]});
        end
        5'd8: begin
          mul_a = MulA'(point_im_q[0]);
          mul_b = MulB'($signed(point_im_q[0][31:16]));
        end
        5'd9: begin
          mul_a = MulA'(point_im_q[0]);
          mul_b = MulB'({1'b0, point_im_q[0][15:0]});
        end
        5'd10: begin
          mul_a = MulA'({1'b0, q_sum_q[QW-1:28]});
          mul_b = MulB'({1'b0, count_i});
        end
        5'd11: begin
          mul_a = MulA'({1'b0, q_sum_q[27:0]});
          mul_b = MulB'({1'b0, count_i});
        end
        default: begin
          mul_a = MulA'(amp_sum);
          mul_b = MulB'({1'b0, recip});
        end
      endcase
    end else if (mul_b_i) begin
      mul_valid = 1'b1;
      case (mul_issue_i[1:0])
        2'd0: begin
          mul_a = MulA'(delta_q);
          mul_b = MulB'({1'b0, kp_m_q});
        end
        2'd1: begin
          mul_a = MulA'(delta_q);
          mul_b = MulB'({1'b0, ki_m_q});
        end
        default: begin
          mul_a = MulA'($signed({1'b0, log_num_q}) - $signed({1'b0, log_den_q}));
          mul_b = MulB'(18'sd12330);
        end
      endcase
    end
  end

  bg_track_mul #(
      .A_W(MulA),
      .B_W(MulB)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_done_o),
      .p_o    (mul_p)
  );

  always_ff @(posedge clk_i) begin
    if (mul_done_o) begin
      prod_q[mul_take_i[TakeW-1:0]] <= mul_p;
    end
  end

  // Logarithms of the SNR terms, ready two cycles after num_q and den_q
  bg_track_log u_log_num (
      .clk_i  (clk_i),
      .value_i(num_q),
      .log_o  (log_num_q)
  );

  bg_track_log u_log_den (
      .clk_i  (clk_i),
      .value_i(den_q),
      .log_o  (log_den_q)
  );

  // Update arithmetic
  logic signed [24:0] xenv_sum;
  logic signed [48:0] rate_sum;
  logic signed [19:0] snr_sum;
  logic signed [16:0] snr_diff;
  /* verilator lint_off UNUSEDSIGNAL */  // the filtered value stays within 16 bits
  logic signed [16:0] snr_filtered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ 3:0] on_need;
  logic        [ 3:0] off_need;

  assign xenv_sum     = 25'(xenv_q) + 25'(disc_i >>> ke_e_q);
  assign rate_sum     = 49'(rate_q) + 49'(rate_inc_q);
  assign snr_sum      = 20'(db_q) + 20'(bg_track_pkg::snr_corr(count_i)) - (20'(snr_ofs_q) <<< 6);
  assign snr_diff     = 17'(snr_group_q) - 17'(snr_q);
  assign snr_filtered = 17'(snr_q) + (snr_diff >>> snr_e_q);
  assign on_need      = (on_cnt_q == '0) ? 4'd1 : on_cnt_q;
  assign off_need     = (off_cnt_q == '0) ? 4'd1 : off_cnt_q;

  // Gear: loop gains raised by 2^boost (rate gain by 4^boost) for the first measured groups
  logic [7:0] gear_step;
  logic [1:0] gear_passed;
  logic [1:0] gear_boost;
  logic [7:0] gear_groups;

  assign gear_step = {3'b0, gear_len_q, 2'b0};
  assign gear_groups = 8'(gear_count_q);
  assign gear_passed = 2'(gear_groups >= gear_step) + 2'(gear_groups >= (gear_step <<< 1)) +
      2'(gear_groups >= (gear_step + (gear_step <<< 1)));
  assign gear_boost = (gear_len_q == '0 || gear_passed >= gear_q) ? 2'd0 : gear_q - gear_passed;

  // Captured points and statistics
  always_ff @(posedge clk_i) begin
    if (read_cap_i) begin
      if (read_index_i == 3'd6) begin
        q_sum_q <= stat_rdata_i[STAT_W-1-:QW];
        for (int i = 0; i < Parts; i++) begin
          a_sum_q[i] <= stat_rdata_i[ALsb+SumW*(Parts-1-i)+:SumW];
        end
      end else begin
        point_re_q[read_index_i] <= acc_rdata_i[63:32];
        point_im_q[read_index_i] <= acc_rdata_i[31:0];
      end
    end
  end

  // Interpolated points, squares, noise product and amplitudes
  always_ff @(posedge clk_i) begin
    if (prep1_i) begin
      for (int i = 0; i < 6; i++) begin
        round_q[i] <= 34'(round16(prod_q[i]));
      end
      sq_re_q <= (64'(prod_q[6]) <<< 16) + 64'(prod_q[7]);
      sq_im_q <= (64'(prod_q[8]) <<< 16) + 64'(prod_q[9]);
      nq_q    <= (64'(prod_q[10]) <<< 28) + 64'(prod_q[11]);
      for (int i = 0; i < Parts; i++) begin
        amp_q[i] <= clamp_amp(prod_q[12+i]);
      end
    end
    if (prep2_i) begin
      z_re_q     <= point_re_q[0] + round_q[0][31:0];
      z_im_q     <= point_im_q[0] + round_q[1][31:0];
      early_re_q <= point_re_q[2] + round_q[2][31:0];
      early_im_q <= point_im_q[2] + round_q[3][31:0];
      late_re_q  <= point_re_q[4] + round_q[4][31:0];
      late_im_q  <= point_im_q[4] + round_q[5][31:0];
      num_q      <= sq_re_q + sq_im_q;
      den_q      <= nq_q - sq_re_q - sq_im_q;
    end
  end

  // Gains for this group
  always_ff @(posedge clk_i) begin
    if (err_take_i) begin
      delta_q <= (36'(err_i) <<< 3) + (36'(err_i) <<< 1);
      boost_q <= gear_boost;
    end
    if (shift_take_i) begin
      shift_p_q <= 5'd7 + 5'(kp_e_q) - 5'(boost_q);
      shift_i_q <= 5'd7 + 5'(ki_e_q) - (5'(boost_q) <<< 1);
    end
  end

  // Settings, loaded state and the loop, SNR and lock updates
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      {snr_ofs_q, off_cnt_q, on_cnt_q, lock_off_q, lock_on_q} <= lock_word_i;
      {gear_len_q, gear_q, snr_e_q, ke_e_q, ki_e_q, ki_m_q, kp_e_q, kp_m_q} <= loop_word_i;
      if (init_i) begin
        rate_q        <= '0;
        xenv_q        <= '0;
        snr_q         <= '0;
        snr_full_q    <= 1'b0;
        lock_q        <= 1'b0;
        lock_before_q <= 1'b0;
        lock_count_q  <= '0;
        gear_count_q  <= '0;
      end else begin
        {rate_q, xenv_q, snr_q, snr_full_q, lock_q, lock_count_q, gear_count_q} <= state_i;
        lock_before_q <= state_i[STATE_LOCK_BIT];
      end
    end
    if (update1_i) begin
      step_q     <= round_shift(prod_q[0], shift_p_q);
      rate_inc_q <= round_shift(prod_q[1], shift_i_q);
      if (gear_count_q != 6'd63) begin
        gear_count_q <= gear_count_q + 1'b1;
      end
      db_q <= 19'((MulP'(prod_q[2]) + MulP'(32768)) >>> 16);
      if (xenv_sum > 25'(XenvMax)) begin
        xenv_q <= XenvMax;
      end else if (xenv_sum < 25'(XenvMin)) begin
        xenv_q <= XenvMin;
      end else begin
        xenv_q <= xenv_sum[23:0];
      end
    end
    if (update2_i) begin
      if (rate_sum > 49'(RateMax)) begin
        rate_q <= RateMax;
      end else if (rate_sum < -49'(RateMax)) begin
        rate_q <= -RateMax;
      end else begin
        rate_q <= rate_sum[47:0];
      end
      snr_update_q <= (count_i >= 5'd2);
      if (den_q == '0 || snr_sum > 20'sd32767) begin
        snr_group_q <= 16'sd32767;
      end else if (snr_sum < -20'sd32768) begin
        snr_group_q <= -16'sd32768;
      end else begin
        snr_group_q <= snr_sum[15:0];
      end
    end
    if (update3_i && snr_update_q) begin
      snr_q      <= snr_full_q ? snr_filtered[15:0] : snr_group_q;
      snr_new_q  <= snr_full_q ? snr_filtered[15:0] : snr_group_q;
      snr_full_q <= 1'b1;
    end
    if (update4_i && snr_update_q) begin
      if (!lock_q) begin
        if (snr_new_q >= (16'(lock_on_q) <<< 7)) begin
          if (lock_count_q + 1'b1 >= on_need) begin
            lock_q       <= 1'b1;
            lock_count_q <= '0;
          end else begin
            lock_count_q <= lock_count_q + 1'b1;
          end
        end else begin
          lock_count_q <= '0;
        end
      end else begin
        if (snr_new_q < (16'(lock_off_q) <<< 7)) begin
          if (lock_count_q + 1'b1 >= off_need) begin
            lock_q       <= 1'b0;
            lock_count_q <= '0;
          end else begin
            lock_count_q <= lock_count_q + 1'b1;
          end
        end else begin
          lock_count_q <= '0;
        end
      end
    end
  end

  // Take indices above the last amplitude product
  if (TakeW < 5) begin : g_unused_take
    logic unused_take;
    assign unused_take = ^mul_take_i[4:TakeW];
  end

  // Signature sums below the amplitude sums belong to the weight engine
  if (ALsb > 0) begin : g_unused_sig
    logic unused_sig;
    assign unused_sig = ^stat_rdata_i[ALsb-1:0];
  end

  assign z_re_o        = z_re_q;
  assign z_im_o        = z_im_q;
  assign early_re_o    = early_re_q;
  assign early_im_o    = early_im_q;
  assign late_re_o     = late_re_q;
  assign late_im_o     = late_im_q;
  assign amp_o         = amp_q;
  assign step_o        = step_q;
  assign rate_o        = rate_q;
  assign xenv_o        = xenv_q;
  assign snr_o         = snr_q;
  assign snr_full_o    = snr_full_q;
  assign lock_o        = lock_q;
  assign lock_before_o = lock_before_q;
  assign state_wdata_o = {rate_q, xenv_q, snr_q, snr_full_q, lock_q, lock_count_q, gear_count_q};

`ifndef SYNTHESIS
  if (STATE_LOCK_BIT != $bits(lock_count_q) + $bits(gear_count_q)) begin : g_lock_bit_check
    $error("bg_track_loop: STATE_LOCK_BIT does not name the lock bit of the state word");
  end
  loop_one_multiplier_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_a_i && mul_b_i))
  else $error("bg_track_loop: both multiplier steps at once");
  loop_one_update_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {load_i, prep1_i, prep2_i, update1_i, update2_i, update3_i, update4_i}
  ))
  else $error("bg_track_loop: more than one update step at once");

  // Inputs of the SNR logarithms one and two cycles back
  logic        log_read;
  logic [63:0] num_d1_q;
  logic [63:0] num_d2_q;
  logic [63:0] den_d1_q;
  logic [63:0] den_d2_q;

  assign log_read = mul_b_i && mul_issue_i[1:0] > 2'd1;

  always_ff @(posedge clk_i) begin
    num_d1_q <= num_q;
    num_d2_q <= num_d1_q;
    den_d1_q <= den_q;
    den_d2_q <= den_d1_q;
  end

  // bg_track_log needs its input for both of its stages before the SNR multiply reads it
  a_log_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_read |-> num_d1_q == num_d2_q && den_d1_q == den_d2_q)
  else $error("SNR logarithm read before its inputs held for two cycles");
`endif

endmodule

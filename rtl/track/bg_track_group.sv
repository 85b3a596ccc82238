// Group engine of the tracking unit. For each closed group it reads the slot's token, settings,
// loop state, statistics and six accumulated points, then runs the carrier loop (CORDIC phase
// against the expected phase), the envelope loop (early and late magnitudes through the divider),
// the log-domain SNR, lock and the per-loop amplitude, and streams the header with the 16 points.
// All products go through one two-stage multiplier, so the engine is a sequencer of short steps.
module bg_track_group #(
    parameter type grp_t = bg_pkg::bg_grp_t,
    parameter type amp_t = bg_pkg::bg_amp_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned ACC_ADDR_W = SLOT_W + bg_pkg::BG_POINT_W,
    parameter int unsigned STAT_W = 168,
    parameter int unsigned TOKEN_W = 243,
    parameter int unsigned STATE_W = 100
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Closed groups
    input  logic                  job_valid_i,
    output logic                  job_ready_o,
    input  logic [    SLOT_W-1:0] job_slot_i,
    input  logic [           4:0] job_measured_i,
    input  logic [           4:0] job_blanked_i,
    input  logic [           4:0] job_lost_i,
    input  logic                  job_cancelled_i,
    input  logic [          31:0] job_sub_i,
    // Per-slot memories
    output logic                  slot_re_o,
    output logic [    SLOT_W-1:0] slot_raddr_o,
    input  logic [   TOKEN_W-1:0] token_i,
    input  logic [          31:0] loop_word_i,
    input  logic [          31:0] lock_word_i,
    input  logic [   STATE_W-1:0] state_i,
    output logic                  state_we_o,
    output logic [    SLOT_W-1:0] state_waddr_o,
    output logic [   STATE_W-1:0] state_wdata_o,
    input  logic [     SLOTS-1:0] initialised_i,
    output logic                  done_o,
    output logic [    SLOT_W-1:0] done_slot_o,
    // Shared read ports, granted when the pulse path does not read
    output logic                  acc_req_o,
    output logic [ACC_ADDR_W-1:0] acc_addr_o,
    input  logic                  acc_gnt_i,
    input  logic [          63:0] acc_rdata_i,
    output logic                  stat_req_o,
    output logic [    SLOT_W-1:0] stat_addr_o,
    input  logic                  stat_gnt_i,
    input  logic [    STAT_W-1:0] stat_rdata_i,
    // Results
    output grp_t                  grp_o,
    output logic                  grp_valid_o,
    input  logic                  grp_ready_i,
    output amp_t                  amp_o,
    output logic                  amp_valid_o,
    input  logic                  amp_ready_i
);

  import bg_pkg::*;

  localparam int unsigned MulA = 36;
  localparam int unsigned MulB = 18;
  localparam int unsigned MulP = MulA + MulB;
  localparam int unsigned NumMulA = 16;
  localparam int unsigned NumReads = 7;
  localparam logic signed [23:0] XenvMin = -24'sd393216;
  localparam logic signed [23:0] XenvMax = 24'sd327680;
  localparam logic signed [47:0] RateMax = 48'sh7fff_ffff_ffff;
  localparam int unsigned TokenStartBit = 33;

  typedef enum logic [4:0] {
    GroupIdle,
    GroupLoad,
    GroupRead,
    GroupReadCap,
    GroupMulA,
    GroupMulAWait,
    GroupPrep1,
    GroupPrep2,
    GroupCheck,
    GroupCordicZ,
    GroupCordicZWait,
    GroupCordicE,
    GroupCordicEWait,
    GroupCordicL,
    GroupCordicLWait,
    GroupDiv,
    GroupDivWait,
    GroupMulB,
    GroupMulBWait,
    GroupUpdate1,
    GroupUpdate2,
    GroupUpdate3,
    GroupUpdate4,
    GroupAmp,
    GroupWrite,
    GroupOutRead,
    GroupOutCap,
    GroupOutSend,
    GroupDone
  } group_state_e;

  group_state_e                state_q;

  // Job and settings
  logic         [  SLOT_W-1:0] slot_q;
  logic         [         4:0] count_q;
  logic         [         4:0] blanked_q;
  logic         [         4:0] lost_q;
  logic                        cancelled_q;
  logic         [        31:0] sub_q;
  bg_stime_t                   g_q;
  bg_time_t                    ts_q;
  logic         [BG_SEQ_W-1:0] seq_q;
  logic                        parity_q;
  logic                        start_q;
  logic                        late_q;
  logic         [        31:0] phi_q;
  logic         [         6:0] kp_m_q;
  logic         [         3:0] kp_e_q;
  logic         [         6:0] ki_m_q;
  logic         [         3:0] ki_e_q;
  logic         [         2:0] ke_e_q;
  logic         [         1:0] snr_e_q;
  logic         [         1:0] gear_q;
  logic         [         2:0] gear_len_q;
  logic         [         5:0] gear_count_q;
  logic         [         1:0] boost_q;
  logic         [         4:0] shift_p_q;
  logic         [         4:0] shift_i_q;
  logic signed  [         7:0] lock_on_q;
  logic signed  [         7:0] lock_off_q;
  logic         [         3:0] on_cnt_q;
  logic         [         3:0] off_cnt_q;
  logic signed  [         7:0] snr_ofs_q;

  // Loop state
  logic signed  [        47:0] rate_q;
  logic signed  [        23:0] xenv_q;
  logic signed  [        15:0] snr_q;
  logic                        snr_full_q;
  logic                        lock_q;
  logic                        lock_before_q;
  logic         [         3:0] lock_count_q;

  // Points and statistics
  logic         [         3:0] env_index_q;
  logic         [        15:0] env_frac_q;
  logic         [         2:0] read_index_q;
  logic signed  [        31:0] point_re_q       [      6];
  logic signed  [        31:0] point_im_q       [      6];
  logic         [        55:0] q_sum_q;
  logic signed  [        27:0] a_sum_q          [      4];

  // Multiplier
  logic                        mul_valid;
  logic signed  [    MulA-1:0] mul_a;
  logic signed  [    MulB-1:0] mul_b;
  logic                        mul_out_valid;
  logic signed  [    MulP-1:0] mul_p;
  logic         [         4:0] mul_issue_q;
  logic         [         4:0] mul_take_q;
  logic signed  [    MulP-1:0] prod_q           [NumMulA];

  // Derived values
  logic signed  [        31:0] z_re_q;
  logic signed  [        31:0] z_im_q;
  logic signed  [        31:0] early_re_q;
  logic signed  [        31:0] early_im_q;
  logic signed  [        31:0] late_re_q;
  logic signed  [        31:0] late_im_q;
  logic signed  [        33:0] round_q          [      6];
  logic         [        63:0] sq_re_q;
  logic         [        63:0] sq_im_q;
  logic         [        63:0] nq_q;
  logic         [        63:0] num_q;
  logic         [        63:0] den_q;
  logic signed  [        15:0] amp_q            [      4];
  logic                        coast_q;
  logic         [        15:0] theta_q;
  logic signed  [        31:0] err_q;
  logic signed  [        35:0] delta_q;
  logic         [        32:0] mag_early_q;
  logic         [        32:0] mag_late_q;
  logic signed  [        17:0] disc_q;
  logic signed  [        47:0] step_q;
  logic signed  [        47:0] rate_inc_q;
  logic signed  [        18:0] db_q;
  logic signed  [        15:0] snr_group_q;
  logic signed  [        15:0] snr_new_q;
  logic                        snr_update_q;

  // Logarithms of the SNR terms
  logic         [        17:0] log_num_q;
  logic         [        17:0] log_den_q;

  // Output
  bg_grp_hdr_t                 hdr_q;
  logic         [         3:0] out_point_q;

  // Library units
  logic                        cordic_req_valid;
  logic                        cordic_req_ready;
  logic signed  [        31:0] cordic_x;
  logic signed  [        31:0] cordic_y;
  logic                        cordic_rsp_valid;
  logic signed  [        33:0] cordic_rsp_x;
  logic signed  [        33:0] cordic_rsp_y;
  logic         [        15:0] cordic_rsp_angle;
  logic                        cordic_rsp_zero;
  logic                        cordic_rsp_tag;
  logic                        div_req_valid;
  logic                        div_req_ready;
  logic         [        34:0] div_num;
  logic         [        34:0] div_den;
  logic                        div_rsp_valid;
  logic         [        16:0] div_quo;
  logic         [        34:0] div_rem;
  logic                        div_zero;
  logic                        div_overflow;
  logic                        div_tag;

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
  assign recip     = bg_track_pkg::recip(count_q);

  always_comb begin
    mul_valid = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    if (state_q == GroupMulA) begin
      mul_valid = 1'b1;
      case (mul_issue_q[3:0])
        4'd0: begin
          mul_a = MulA'(diff_z_re);
          mul_b = MulB'({1'b0, sub_q[31:16]});
        end
        4'd1: begin
          mul_a = MulA'(diff_z_im);
          mul_b = MulB'({1'b0, sub_q[31:16]});
        end
        4'd2: begin
          mul_a = MulA'(diff_e_re);
          mul_b = MulB'({1'b0, env_frac_q});
        end
        4'd3: begin
          mul_a = MulA'(diff_e_im);
          mul_b = MulB'({1'b0, env_frac_q});
        end
        4'd4: begin
          mul_a = MulA'(diff_l_re);
          mul_b = MulB'({1'b0, env_frac_q});
        end
        4'd5: begin
          mul_a = MulA'(diff_l_im);
          mul_b = MulB'({1'b0, env_frac_q});
        end
        4'd6: begin
          mul_a = MulA'(point_re_q[0]);
          mul_b = MulB'($signed(point_re_q[0][31:16]));
        end
        4'd7: begin
          mul_a = MulA'(point_re_q[0]);
          mul_b = MulB'({1'b0, point_re_q[0][15:0]});
        end
        4'd8: begin
          mul_a = MulA'(point_im_q[0]);
          mul_b = MulB'($signed(point_im_q[0][31:16]));
        end
        4'd9: begin
          mul_a = MulA'(point_im_q[0]);
          mul_b = MulB'({1'b0, point_im_q[0][15:0]});
        end
        4'd10: begin
          mul_a = MulA'({1'b0, q_sum_q[55:28]});
          mul_b = MulB'({1'b0, count_q});
        end
        4'd11: begin
          mul_a = MulA'({1'b0, q_sum_q[27:0]});
          mul_b = MulB'({1'b0, count_q});
        end
        default: begin
          mul_a = MulA'(a_sum_q[mul_issue_q[1:0]]);
          mul_b = MulB'({1'b0, recip});
        end
      endcase
    end else if (state_q == GroupMulB) begin
      mul_valid = 1'b1;
      case (mul_issue_q[1:0])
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
      .valid_o(mul_out_valid),
      .p_o    (mul_p)
  );

  always_ff @(posedge clk_i) begin
    if (mul_out_valid) begin
      prod_q[mul_take_q[3:0]] <= mul_p;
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

  // Memory reads of the engine
  logic [3:0] read_point;
  logic [3:0] point_index;

  always_comb begin
    case (read_index_q)
      3'd0: read_point = 4'd8;
      3'd1: read_point = 4'd9;
      3'd2: read_point = env_index_q - 4'd1;
      3'd3: read_point = env_index_q;
      3'd4: read_point = env_index_q + 4'd1;
      default: read_point = env_index_q + 4'd2;
    endcase
  end

  assign point_index = (state_q == GroupOutRead) ? out_point_q : read_point;
  assign acc_req_o   = (state_q == GroupRead && read_index_q != 3'd6) ||
      (state_q == GroupOutRead);
  assign acc_addr_o  = {slot_q, point_index};
  assign stat_req_o  = (state_q == GroupRead) && (read_index_q == 3'd6);
  assign stat_addr_o = slot_q;

  assign slot_re_o    = (state_q == GroupIdle) && job_valid_i;
  assign slot_raddr_o = job_slot_i;
  assign job_ready_o  = (state_q == GroupIdle);

  // Envelope position for the state just loaded
  /* verilator lint_off UNUSEDSIGNAL */  // the clamped position fits in 20 bits
  logic signed [23:0] xenv_load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [19:0] env_pos;

  assign env_pos = 20'(20'd524288 + 20'(sub_q[31:16]) + 20'(xenv_load));

  // Library units
  always_comb begin
    cordic_req_valid = 1'b0;
    cordic_x         = z_re_q;
    cordic_y         = z_im_q;
    case (state_q)
      GroupCordicZ: cordic_req_valid = !coast_q;
      GroupCordicE: begin
        cordic_req_valid = 1'b1;
        cordic_x         = early_re_q;
        cordic_y         = early_im_q;
      end
      GroupCordicL: begin
        cordic_req_valid = 1'b1;
        cordic_x         = late_re_q;
        cordic_y         = late_im_q;
      end
      default:      ;
    endcase
  end

  bg_cordic #(
      .IN_W   (32),
      .ANGLE_W(16),
      .ITER   (16),
      .TAG_T  (logic)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (cordic_req_valid),
      .req_ready_o (cordic_req_ready),
      .req_rotate_i(1'b0),
      .req_x_i     (cordic_x),
      .req_y_i     (cordic_y),
      .req_angle_i (16'd0),
      .req_tag_i   (1'b0),
      .rsp_valid_o (cordic_rsp_valid),
      .rsp_ready_i (1'b1),
      .rsp_x_o     (cordic_rsp_x),
      .rsp_y_o     (cordic_rsp_y),
      .rsp_angle_o (cordic_rsp_angle),
      .rsp_zero_o  (cordic_rsp_zero),
      .rsp_tag_o   (cordic_rsp_tag)
  );

  assign div_req_valid = (state_q == GroupDiv);
  assign div_num       = (mag_late_q >= mag_early_q) ? 35'(mag_late_q - mag_early_q) :
      35'(mag_early_q - mag_late_q);
  assign div_den = 35'(mag_late_q) + 35'(mag_early_q);

  bg_div #(
      .NUM_W (35),
      .DEN_W (35),
      .QUO_W (17),
      .FRAC_W(16),
      .TAG_T (logic)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (div_req_valid),
      .req_ready_o   (div_req_ready),
      .req_num_i     (div_num),
      .req_den_i     (div_den),
      .req_tag_i     (1'b0),
      .rsp_valid_o   (div_rsp_valid),
      .rsp_ready_i   (1'b1),
      .rsp_quo_o     (div_quo),
      .rsp_rem_o     (div_rem),
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (div_tag)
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

  assign xenv_sum     = 25'(xenv_q) + 25'(disc_q >>> ke_e_q);
  assign rate_sum     = 49'(rate_q) + 49'(rate_inc_q);
  assign snr_sum      = 20'(db_q) + 20'(bg_track_pkg::snr_corr(count_q)) - (20'(snr_ofs_q) <<< 6);
  assign snr_diff     = 17'(snr_group_q) - 17'(snr_q);
  assign snr_filtered = 17'(snr_q) + (snr_diff >>> snr_e_q);
  assign on_need      = (on_cnt_q == '0) ? 4'd1 : on_cnt_q;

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
  assign off_need = (off_cnt_q == '0) ? 4'd1 : off_cnt_q;

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= GroupIdle;
      read_index_q <= '0;
      mul_issue_q  <= '0;
      mul_take_q   <= '0;
      out_point_q  <= '0;
    end else begin
      if (mul_out_valid) begin
        mul_take_q <= mul_take_q + 1'b1;
      end
      case (state_q)
        GroupIdle: begin
          if (job_valid_i) begin
            state_q <= GroupLoad;
          end
        end
        GroupLoad: begin
          read_index_q <= '0;
          state_q      <= (count_q == '0) ? GroupWrite : GroupRead;
        end
        GroupRead: begin
          if ((read_index_q == 3'd6) ? stat_gnt_i : acc_gnt_i) begin
            state_q <= GroupReadCap;
          end
        end
        GroupReadCap: begin
          read_index_q <= read_index_q + 1'b1;
          if (read_index_q == 3'(NumReads - 1)) begin
            mul_issue_q <= '0;
            mul_take_q  <= '0;
            state_q     <= GroupMulA;
          end else begin
            state_q <= GroupRead;
          end
        end
        GroupMulA: begin
          mul_issue_q <= mul_issue_q + 1'b1;
          if (mul_issue_q == 5'(NumMulA - 1)) begin
            state_q <= GroupMulAWait;
          end
        end
        GroupMulAWait: begin
          if (mul_take_q == 5'(NumMulA)) begin
            state_q <= GroupPrep1;
          end
        end
        GroupPrep1:       state_q <= GroupPrep2;
        GroupPrep2:       state_q <= GroupCheck;
        GroupCheck:       state_q <= GroupCordicZ;
        GroupCordicZ: begin
          if (coast_q) begin
            state_q <= GroupWrite;
          end else if (cordic_req_ready) begin
            state_q <= GroupCordicZWait;
          end
        end
        GroupCordicZWait: if (cordic_rsp_valid) state_q <= GroupCordicE;
        GroupCordicE:     if (cordic_req_ready) state_q <= GroupCordicEWait;
        GroupCordicEWait: if (cordic_rsp_valid) state_q <= GroupCordicL;
        GroupCordicL:     if (cordic_req_ready) state_q <= GroupCordicLWait;
        GroupCordicLWait: if (cordic_rsp_valid) state_q <= GroupDiv;
        GroupDiv:         if (div_req_ready) state_q <= GroupDivWait;
        GroupDivWait: begin
          if (div_rsp_valid) begin
            mul_issue_q <= '0;
            mul_take_q  <= '0;
            state_q     <= GroupMulB;
          end
        end
        GroupMulB: begin
          mul_issue_q <= mul_issue_q + 1'b1;
          if (mul_issue_q == 5'd2) begin
            state_q <= GroupMulBWait;
          end
        end
        GroupMulBWait:    if (mul_take_q == 5'd3) state_q <= GroupUpdate1;
        GroupUpdate1:     state_q <= GroupUpdate2;
        GroupUpdate2:     state_q <= GroupUpdate3;
        GroupUpdate3:     state_q <= GroupUpdate4;
        GroupUpdate4:     state_q <= GroupAmp;
        GroupAmp:         if (amp_ready_i) state_q <= GroupWrite;
        GroupWrite: begin
          out_point_q <= '0;
          state_q     <= (count_q == '0) ? GroupOutSend : GroupOutRead;
        end
        GroupOutRead:     if (acc_gnt_i) state_q <= GroupOutCap;
        GroupOutCap:      state_q <= GroupOutSend;
        GroupOutSend: begin
          if (grp_ready_i) begin
            out_point_q <= out_point_q + 1'b1;
            if (out_point_q == 4'd15) begin
              state_q <= GroupDone;
            end else begin
              state_q <= (count_q == '0) ? GroupOutSend : GroupOutRead;
            end
          end
        end
        GroupDone:        state_q <= GroupIdle;
        default:          state_q <= GroupIdle;
      endcase
    end
  end

  // Datapath registers
  logic init;
  assign init = token_i[TokenStartBit] || !initialised_i[slot_q];
  assign xenv_load = init ? '0 : state_i[STATE_W-49-:24];

  always_ff @(posedge clk_i) begin
    case (state_q)
      GroupIdle: begin
        if (job_valid_i) begin
          slot_q      <= job_slot_i;
          count_q     <= job_measured_i;
          blanked_q   <= job_blanked_i;
          lost_q      <= job_lost_i;
          cancelled_q <= job_cancelled_i;
          sub_q       <= job_sub_i;
        end
      end
      GroupLoad: begin
        {g_q, ts_q, seq_q, parity_q, start_q, late_q, phi_q} <= token_i;
        {snr_ofs_q, off_cnt_q, on_cnt_q, lock_off_q, lock_on_q} <= lock_word_i;
        {gear_len_q, gear_q, snr_e_q, ke_e_q, ki_e_q, ki_m_q, kp_e_q, kp_m_q} <= loop_word_i;
        if (init) begin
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
          lock_before_q <= state_i[10];
        end
        env_index_q <= env_pos[19:16];
        env_frac_q  <= env_pos[15:0];
        coast_q     <= (count_q == '0);
      end
      GroupReadCap: begin
        if (read_index_q == 3'd6) begin
          q_sum_q    <= stat_rdata_i[STAT_W-1-:56];
          a_sum_q[0] <= stat_rdata_i[111:84];
          a_sum_q[1] <= stat_rdata_i[83:56];
          a_sum_q[2] <= stat_rdata_i[55:28];
          a_sum_q[3] <= stat_rdata_i[27:0];
        end else begin
          point_re_q[read_index_q] <= acc_rdata_i[63:32];
          point_im_q[read_index_q] <= acc_rdata_i[31:0];
        end
      end
      GroupPrep1: begin
        for (int i = 0; i < 6; i++) begin
          round_q[i] <= 34'(round16(prod_q[i]));
        end
        sq_re_q <= (64'(prod_q[6]) <<< 16) + 64'(prod_q[7]);
        sq_im_q <= (64'(prod_q[8]) <<< 16) + 64'(prod_q[9]);
        nq_q    <= (64'(prod_q[10]) <<< 28) + 64'(prod_q[11]);
        for (int i = 0; i < 4; i++) begin
          amp_q[i] <= clamp_amp(prod_q[12+i]);
        end
      end
      GroupPrep2: begin
        z_re_q     <= point_re_q[0] + round_q[0][31:0];
        z_im_q     <= point_im_q[0] + round_q[1][31:0];
        early_re_q <= point_re_q[2] + round_q[2][31:0];
        early_im_q <= point_im_q[2] + round_q[3][31:0];
        late_re_q  <= point_re_q[4] + round_q[4][31:0];
        late_im_q  <= point_im_q[4] + round_q[5][31:0];
        num_q      <= sq_re_q + sq_im_q;
        den_q      <= nq_q - sq_re_q - sq_im_q;
      end
      GroupCheck: begin
        if (z_re_q == '0 && z_im_q == '0) begin
          coast_q <= 1'b1;
        end
      end
      GroupCordicZWait: begin
        if (cordic_rsp_valid) begin
          theta_q <= cordic_rsp_angle;
          err_q   <= $signed(phi_q - {cordic_rsp_angle, 16'd0});
        end
      end
      GroupCordicE: begin
        delta_q <= (36'(err_q) <<< 3) + (36'(err_q) <<< 1);
        boost_q <= gear_boost;
      end
      GroupCordicEWait: begin
        shift_p_q <= 5'd7 + 5'(kp_e_q) - 5'(boost_q);
        shift_i_q <= 5'd7 + 5'(ki_e_q) - (5'(boost_q) <<< 1);
        if (cordic_rsp_valid) mag_early_q <= cordic_rsp_x[32:0];
      end
      GroupCordicLWait: if (cordic_rsp_valid) mag_late_q <= cordic_rsp_x[32:0];
      GroupDivWait: begin
        if (div_rsp_valid) begin
          disc_q <= div_zero ? '0 : ((mag_late_q < mag_early_q) ? -18'(div_quo) : 18'(div_quo));
        end
      end
      GroupUpdate1: begin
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
      GroupUpdate2: begin
        if (rate_sum > 49'(RateMax)) begin
          rate_q <= RateMax;
        end else if (rate_sum < -49'(RateMax)) begin
          rate_q <= -RateMax;
        end else begin
          rate_q <= rate_sum[47:0];
        end
        snr_update_q <= (count_q >= 5'd2);
        if (den_q == '0 || snr_sum > 20'sd32767) begin
          snr_group_q <= 16'sd32767;
        end else if (snr_sum < -20'sd32768) begin
          snr_group_q <= -16'sd32768;
        end else begin
          snr_group_q <= snr_sum[15:0];
        end
      end
      GroupUpdate3: begin
        if (snr_update_q) begin
          snr_q      <= snr_full_q ? snr_filtered[15:0] : snr_group_q;
          snr_new_q  <= snr_full_q ? snr_filtered[15:0] : snr_group_q;
          snr_full_q <= 1'b1;
        end
      end
      GroupUpdate4: begin
        if (snr_update_q) begin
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
      default:          ;
    endcase
  end

  // State write
  assign state_we_o    = (state_q == GroupWrite);
  assign state_waddr_o = slot_q;
  assign state_wdata_o = {rate_q, xenv_q, snr_q, snr_full_q, lock_q, lock_count_q, gear_count_q};

  assign done_o        = (state_q == GroupDone);
  assign done_slot_o   = slot_q;

  // Amplitude
  always_comb begin
    amp_o         = '0;
    amp_o.slot    = slot_q;
    amp_o.amp0.re = amp_q[0];
    amp_o.amp0.im = amp_q[1];
    amp_o.amp1.re = amp_q[2];
    amp_o.amp1.im = amp_q[3];
  end
  assign amp_valid_o = (state_q == GroupAmp);

  // Header
  always_comb begin
    hdr_q               = '0;
    hdr_q.slot          = slot_q;
    hdr_q.seq           = seq_q;
    hdr_q.parity        = parity_q;
    hdr_q.start         = start_q;
    hdr_q.coast         = coast_q;
    hdr_q.measured      = count_q;
    hdr_q.blanked       = blanked_q;
    hdr_q.lost          = lost_q;
    hdr_q.cancelled     = cancelled_q;
    hdr_q.late          = late_q;
    hdr_q.g             = g_q;
    hdr_q.ts            = ts_q;
    hdr_q.sub           = sub_q;
    hdr_q.phase_err     = coast_q ? '0 : err_q;
    hdr_q.phase_step    = coast_q ? '0 : step_q;
    hdr_q.rate          = rate_q;
    hdr_q.env_err       = 32'(xenv_q) <<< 2;
    hdr_q.snr           = snr_full_q ? snr_q : '0;
    hdr_q.lock          = lock_q;
    hdr_q.lock_chg      = lock_q != lock_before_q;
    hdr_q.carrier_phase = coast_q ? phi_q : {theta_q, 16'd0};
  end

  // Output beat
  logic [63:0] out_c_q;

  always_ff @(posedge clk_i) begin
    if (state_q == GroupWrite) begin
      out_c_q <= '0;
    end else if (state_q == GroupOutCap) begin
      out_c_q <= acc_rdata_i;
    end
  end

  always_comb begin
    grp_o       = '0;
    grp_o.hdr   = hdr_q;
    grp_o.point = out_point_q;
    grp_o.last  = (out_point_q == 4'd15);
    grp_o.c.re  = out_c_q[63:32];
    grp_o.c.im  = out_c_q[31:0];
  end
  assign grp_valid_o = (state_q == GroupOutSend);

  // Unused outputs of the library units
  logic unused_lib;
  assign unused_lib = ^{cordic_rsp_y, cordic_rsp_zero, cordic_rsp_tag, div_rem, div_overflow,
                        div_tag, cordic_rsp_x[33]};

`ifndef SYNTHESIS
  group_grp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
      grp_o
  ));
  group_amp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amp_valid_o && !amp_ready_i |=> amp_valid_o && $stable(
      amp_o
  ));
  group_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !grp_valid_o && !amp_valid_o);
  group_div_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_rsp_valid |-> !div_overflow);
  group_env_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == GroupRead |-> env_index_q >= 4'd2 && env_index_q <= 4'd13);
`endif

endmodule

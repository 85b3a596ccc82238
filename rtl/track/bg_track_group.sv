// Sequencer of the tracking unit's group engine. For each closed group it reads the slot's token,
// settings, loop state, statistics and six accumulated points, measures a switch group's phase
// difference, then steps bg_track_loop, the CORDIC and the divider through the carrier loop, the
// envelope loop, the SNR, lock and the amplitude, and streams the header with the 16 points and the
// weights the group used.
module bg_track_group #(
    parameter type grp_t = bg_pkg::bg_grp_t,
    parameter type amp_t = bg_pkg::bg_amp_t,
    parameter type notch_t = bg_pkg::bg_notch_dly_t,
    parameter type nullu_t = bg_pkg::bg_null_u_t,
    parameter int unsigned CHANS = 2,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned ACC_ADDR_W = SLOT_W + bg_pkg::BG_POINT_W,
    parameter int unsigned STAT_W = 172,
    parameter int unsigned GW_W = 108,
    parameter int unsigned RESP_W = 128,
    parameter int unsigned TOKEN_W = 243,
    parameter int unsigned STATE_W = 100,
    parameter int unsigned STATE_LOCK_BIT = 10
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Closed groups
    input  logic                    job_valid_i,
    output logic                    job_ready_o,
    input  logic   [    SLOT_W-1:0] job_slot_i,
    input  logic   [           4:0] job_measured_i,
    input  logic   [           4:0] job_blanked_i,
    input  logic   [           4:0] job_lost_i,
    input  logic                    job_cancelled_i,
    input  logic   [          31:0] job_sub_i,
    // Per-slot memories
    output logic                    slot_re_o,
    output logic   [    SLOT_W-1:0] slot_raddr_o,
    input  logic   [   TOKEN_W-1:0] token_i,
    input  logic   [          31:0] loop_word_i,
    input  logic   [          31:0] lock_word_i,
    input  logic   [   STATE_W-1:0] state_i,
    // The slot's notch delays, held by the memory from the job's read until the next job
    input  notch_t                  notch_i,
    // The weight set the group used, and its flags
    input  logic   [      GW_W-1:0] gw_i,
    input  logic   [     SLOTS-1:0] adaptive_i,
    input  logic   [     SLOTS-1:0] fallback_i,
    // Switch groups and their responses, new then old
    input  logic   [     SLOTS-1:0] switch_i,
    input  logic   [    RESP_W-1:0] resp_i,
    // Signature rules
    output logic                    sig_cap_o,
    output logic                    sig_upd_o,
    output logic                    sig_init_o,
    output logic                    sig_count_o,
    output logic                    sig_clear_o,
    output logic                    state_we_o,
    output logic   [    SLOT_W-1:0] state_waddr_o,
    output logic   [   STATE_W-1:0] state_wdata_o,
    input  logic   [     SLOTS-1:0] initialised_i,
    output logic                    done_o,
    output logic   [    SLOT_W-1:0] done_slot_o,
    // Shared read ports, granted when the pulse path does not read
    output logic                    acc_req_o,
    output logic   [ACC_ADDR_W-1:0] acc_addr_o,
    input  logic                    acc_gnt_i,
    input  logic   [          63:0] acc_rdata_i,
    output logic                    stat_req_o,
    output logic   [    SLOT_W-1:0] stat_addr_o,
    input  logic                    stat_gnt_i,
    input  logic   [    STAT_W-1:0] stat_rdata_i,
    // Results
    output grp_t                    grp_o,
    output logic                    grp_valid_o,
    input  logic                    grp_ready_i,
    output amp_t                    amp_o,
    output logic                    amp_valid_o,
    input  logic                    amp_ready_i,
    output nullu_t                  nullu_o,
    output logic                    nullu_valid_o
);

  import bg_pkg::*;

  localparam int unsigned NumMulA = 12 + 2 * CHANS;
  localparam int unsigned NumMulB = 3;
  localparam int unsigned NumReads = 7;
  // The last read goes to the status table, the others to the accumulators
  localparam logic [2:0] ReadStat = 3'(NumReads - 1);
  localparam logic [BG_POINT_W-1:0] LastPoint = BG_POINT_W'(BG_POINTS - 1);
  localparam int unsigned TokenStartBit = 33;
  localparam int unsigned AngleW = 16;
  localparam int unsigned RespPartW = RESP_W / 4;
  // 655,360 = 10 * 2^16 as 2^19 + 2^17
  localparam int unsigned JumpShiftHi = 19;
  localparam int unsigned JumpShiftLo = 17;

  typedef enum logic [5:0] {
    GroupIdle,
    GroupLoad,
    GroupSwNew,
    GroupSwNewWait,
    GroupSwOld,
    GroupSwOldWait,
    GroupSwJump,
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
  group_state_e                 state_q;

  // Job and token
  logic         [   SLOT_W-1:0] slot_q;
  logic         [          4:0] count_q;
  logic         [          4:0] blanked_q;
  logic         [          4:0] lost_q;
  logic                         cancelled_q;
  logic         [         31:0] sub_q;
  bg_stime_t                    g_q;
  bg_time_t                     ts_q;
  logic         [ BG_SEQ_W-1:0] seq_q;
  logic                         parity_q;
  logic                         start_q;
  logic                         late_q;
  logic         [         31:0] phi_q;

  // Steps
  logic         [          3:0] env_index_q;
  logic         [         15:0] env_frac_q;
  logic         [          2:0] read_index_q;
  logic         [          4:0] mul_issue_q;
  logic         [          4:0] mul_take_q;
  logic                         mul_done;

  // Switch phase difference and the step it adds
  logic         [   AngleW-1:0] t_new_q;
  logic signed  [   AngleW-1:0] d_q;
  logic signed  [BG_TRIM_W-1:0] jump_q;
  logic signed  [BG_TRIM_W-1:0] phase_step_q;

  // Carrier and envelope results
  logic                         coast_q;
  logic         [         15:0] theta_q;
  logic signed  [         31:0] err_q;
  logic         [         32:0] mag_early_q;
  logic         [         32:0] mag_late_q;
  logic signed  [         17:0] disc_q;

  // Loop arithmetic outputs
  logic signed  [         31:0] z_re;
  logic signed  [         31:0] z_im;
  logic signed  [         31:0] early_re;
  logic signed  [         31:0] early_im;
  logic signed  [         31:0] late_re;
  logic signed  [         31:0] late_im;
  logic signed  [         15:0] amp              [2*CHANS];
  logic signed  [         47:0] step;
  logic signed  [         47:0] rate;
  logic signed  [         23:0] xenv;
  logic signed  [         15:0] snr;
  logic                         snr_full;
  logic                         lock;
  logic                         lock_before;

  // Output
  bg_grp_hdr_t                  hdr_q;
  logic         [          3:0] out_point_q;

  // Library units
  logic                         cordic_req_valid;
  logic                         cordic_req_ready;
  logic signed  [         31:0] cordic_x;
  logic signed  [         31:0] cordic_y;
  logic                         cordic_rsp_valid;
  logic signed  [         33:0] cordic_rsp_x;
  logic signed  [         33:0] cordic_rsp_y;
  logic         [         15:0] cordic_rsp_angle;
  logic                         cordic_rsp_zero;
  logic                         cordic_rsp_tag;
  logic                         div_req_valid;
  logic                         div_req_ready;
  logic         [         34:0] div_num;
  logic         [         34:0] div_den;
  logic                         div_rsp_valid;
  logic         [         16:0] div_quo;
  logic         [         34:0] div_rem;
  logic                         div_zero;
  logic                         div_overflow;
  logic                         div_tag;

  // Envelope position for the state just loaded
  /* verilator lint_off UNUSEDSIGNAL */  // the clamped position fits in 20 bits
  logic signed  [         23:0] xenv_load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [         19:0] env_pos;
  logic                         init;

  assign init      = token_i[TokenStartBit] || !initialised_i[slot_q];
  assign xenv_load = init ? '0 : state_i[STATE_W-49-:24];
  assign env_pos   = 20'(20'd524288 + 20'(sub_q[31:16]) + 20'(xenv_load));

  // Loop arithmetic
  bg_track_loop #(
      .CHANS(CHANS),
      .STAT_W(STAT_W),
      .STATE_W(STATE_W),
      .STATE_LOCK_BIT(STATE_LOCK_BIT)
  ) u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (state_q == GroupLoad),
      .init_i       (init),
      .state_i      (state_i),
      .loop_word_i  (loop_word_i),
      .lock_word_i  (lock_word_i),
      .count_i      (count_q),
      .sub16_i      (sub_q[31:16]),
      .env_frac_i   (env_frac_q),
      .read_cap_i   (state_q == GroupReadCap),
      .read_index_i (read_index_q),
      .acc_rdata_i  (acc_rdata_i),
      .stat_rdata_i (stat_rdata_i),
      .mul_a_i      (state_q == GroupMulA),
      .mul_b_i      (state_q == GroupMulB),
      .mul_issue_i  (mul_issue_q),
      .mul_take_i   (mul_take_q),
      .mul_done_o   (mul_done),
      .prep1_i      (state_q == GroupPrep1),
      .prep2_i      (state_q == GroupPrep2),
      .z_re_o       (z_re),
      .z_im_o       (z_im),
      .early_re_o   (early_re),
      .early_im_o   (early_im),
      .late_re_o    (late_re),
      .late_im_o    (late_im),
      .amp_o        (amp),
      .err_take_i   (state_q == GroupCordicE),
      .err_i        (err_q),
      .shift_take_i (state_q == GroupCordicEWait),
      .disc_i       (disc_q),
      .update1_i    (state_q == GroupUpdate1),
      .update2_i    (state_q == GroupUpdate2),
      .update3_i    (state_q == GroupUpdate3),
      .update4_i    (state_q == GroupUpdate4),
      .step_o       (step),
      .rate_o       (rate),
      .xenv_o       (xenv),
      .snr_o        (snr),
      .snr_full_o   (snr_full),
      .lock_o       (lock),
      .lock_before_o(lock_before),
      .state_wdata_o(state_wdata_o)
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
  assign acc_req_o = (state_q == GroupRead && read_index_q != ReadStat) ||
      (state_q == GroupOutRead);
  assign acc_addr_o = {slot_q, point_index};
  assign stat_req_o = (state_q == GroupRead) && (read_index_q == ReadStat);
  assign stat_addr_o = slot_q;

  assign slot_re_o = (state_q == GroupIdle) && job_valid_i;
  assign slot_raddr_o = job_slot_i;
  assign job_ready_o = (state_q == GroupIdle);

  // Library units
  always_comb begin
    cordic_req_valid = 1'b0;
    cordic_x         = z_re;
    cordic_y         = z_im;
    case (state_q)
      GroupSwNew: begin
        cordic_req_valid = 1'b1;
        cordic_x         = resp_i[3*RespPartW+:RespPartW];
        cordic_y         = resp_i[2*RespPartW+:RespPartW];
      end
      GroupSwOld: begin
        cordic_req_valid = 1'b1;
        cordic_x         = resp_i[RespPartW+:RespPartW];
        cordic_y         = resp_i[0+:RespPartW];
      end
      GroupCordicZ: cordic_req_valid = !coast_q;
      GroupCordicE: begin
        cordic_req_valid = 1'b1;
        cordic_x         = early_re;
        cordic_y         = early_im;
      end
      GroupCordicL: begin
        cordic_req_valid = 1'b1;
        cordic_x         = late_re;
        cordic_y         = late_im;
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

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= GroupIdle;
      read_index_q <= '0;
      mul_issue_q  <= '0;
      mul_take_q   <= '0;
      out_point_q  <= '0;
    end else begin
      if (mul_done) begin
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
          if (switch_i[slot_q]) begin
            state_q <= GroupSwNew;
          end else begin
            state_q <= (count_q == '0) ? GroupWrite : GroupRead;
          end
        end
        GroupSwNew:       if (cordic_req_ready) state_q <= GroupSwNewWait;
        GroupSwNewWait:   if (cordic_rsp_valid) state_q <= GroupSwOld;
        GroupSwOld:       if (cordic_req_ready) state_q <= GroupSwOldWait;
        GroupSwOldWait:   if (cordic_rsp_valid) state_q <= GroupSwJump;
        GroupSwJump:      state_q <= (count_q == '0) ? GroupWrite : GroupRead;
        GroupRead: begin
          if ((read_index_q == ReadStat) ? stat_gnt_i : acc_gnt_i) begin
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
          if (mul_issue_q == 5'(NumMulB - 1)) begin
            state_q <= GroupMulBWait;
          end
        end
        GroupMulBWait:    if (mul_take_q == 5'(NumMulB)) state_q <= GroupUpdate1;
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
            if (out_point_q == LastPoint) begin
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
          d_q         <= '0;
        end
      end
      GroupLoad: begin
        {g_q, ts_q, seq_q, parity_q, start_q, late_q, phi_q} <= token_i;
        env_index_q                                          <= env_pos[19:16];
        env_frac_q                                           <= env_pos[15:0];
        coast_q                                              <= (count_q == '0);
      end
      GroupSwNewWait:   if (cordic_rsp_valid) t_new_q <= cordic_rsp_angle;
      GroupSwOldWait:   if (cordic_rsp_valid) d_q <= $signed(t_new_q - cordic_rsp_angle);
      GroupCheck: begin
        if (z_re == '0 && z_im == '0) begin
          coast_q <= 1'b1;
        end
      end
      GroupCordicZWait: begin
        if (cordic_rsp_valid) begin
          theta_q <= cordic_rsp_angle;
          err_q   <= $signed({phi_q[31:16] + d_q - cordic_rsp_angle, phi_q[15:0]});
        end
      end
      GroupCordicEWait: if (cordic_rsp_valid) mag_early_q <= cordic_rsp_x[32:0];
      GroupCordicLWait: if (cordic_rsp_valid) mag_late_q <= cordic_rsp_x[32:0];
      GroupDivWait: begin
        if (div_rsp_valid) begin
          disc_q <= div_zero ? '0 : ((mag_late_q < mag_early_q) ? -18'(div_quo) : 18'(div_quo));
        end
      end
      default:          ;
    endcase
  end

  // A switch moves G by -655,360 d on top of the loop's step. d_q is cleared when a job is taken,
  // so jump_q is zero by GroupWrite of a group without a switch, which can follow GroupLoad
  // directly. GroupSwJump gives jump_q a cycle to settle before a switch group's coast write.
  logic signed [AngleW:0] d_neg;

  assign d_neg = -(AngleW + 1)'(d_q);

  always_ff @(posedge clk_i) begin
    jump_q <= (BG_TRIM_W'(d_neg) <<< JumpShiftHi) + (BG_TRIM_W'(d_neg) <<< JumpShiftLo);
    if (state_q == GroupWrite) begin
      phase_step_q <= (coast_q ? '0 : step) + jump_q;
    end
  end

  // Signature rules
  assign sig_cap_o   = (state_q == GroupReadCap) && (read_index_q == ReadStat);
  assign sig_count_o = !coast_q && lock_before;
  assign sig_clear_o = lock_before && !lock;
  assign sig_init_o  = init;
  assign sig_upd_o   = (state_q == GroupWrite) && (init || sig_count_o || sig_clear_o);

  // Weights the group used, after its last beat
  always_comb begin
    nullu_o          = '0;
    nullu_o.slot     = slot_q;
    nullu_o.adaptive = adaptive_i[slot_q];
    nullu_o.fallback = fallback_i[slot_q];
    for (int l = 0; l < BG_CHANS; l++) begin
      nullu_o.u[l].re = gw_i[2*BG_UWGT_W*(2-l)+BG_UWGT_W+:BG_UWGT_W];
      nullu_o.u[l].im = gw_i[2*BG_UWGT_W*(2-l)+:BG_UWGT_W];
    end
  end
  assign nullu_valid_o = (CHANS > 2) && (state_q == GroupDone);

  // State write
  assign state_we_o    = (state_q == GroupWrite);
  assign state_waddr_o = slot_q;

  assign done_o        = (state_q == GroupDone);
  assign done_slot_o   = slot_q;

  // Amplitude
  always_comb begin
    amp_o         = '0;
    amp_o.slot    = slot_q;
    amp_o.amp0.re = amp[0];
    amp_o.amp0.im = amp[1];
    amp_o.amp1.re = amp[2];
    amp_o.amp1.im = amp[3];
    if (CHANS > 2) begin
      amp_o.amp2.re = amp[2*CHANS-2];
      amp_o.amp2.im = amp[2*CHANS-1];
    end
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
    hdr_q.phase_step    = phase_step_q;
    hdr_q.rate          = rate;
    hdr_q.env_err       = 32'(xenv) <<< 2;
    hdr_q.snr           = snr_full ? snr : '0;
    hdr_q.lock          = lock;
    hdr_q.lock_chg      = lock != lock_before;
    hdr_q.carrier_phase = coast_q ? phi_q : {theta_q, 16'd0};
    hdr_q.notch         = notch_i;
    hdr_q.adaptive      = adaptive_i[slot_q];
    hdr_q.fallback      = fallback_i[slot_q];
    hdr_q.sig_switch    = switch_i[slot_q];
    hdr_q.switch_phase  = d_q;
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
    grp_o.last  = (out_point_q == LastPoint);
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
  ))
  else $error("bg_track_group: group beat dropped or changed while waiting");
  group_amp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amp_valid_o && !amp_ready_i |=> amp_valid_o && $stable(
      amp_o
  ))
  else $error("bg_track_group: amplitude beat dropped or changed while waiting");
  group_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !grp_valid_o && !amp_valid_o)
  else $error("bg_track_group: valid output during reset");
  group_div_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_rsp_valid |-> !div_overflow)
  else $error("bg_track_group: divider overflow");
  group_env_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == GroupRead |-> env_index_q >= 4'd2 && env_index_q <= 4'd13)
  else $error("bg_track_group: envelope index outside 2 to 13");
`endif

endmodule

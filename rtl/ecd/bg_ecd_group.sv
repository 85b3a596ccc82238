// Group pipeline of bg_ecd: turns a group's fit into the ECD measurement, runs the slot's ECD
// filter and cycle choice, and builds the update and the record. It holds one group at a time;
// the refit stage in front delivers at most one group every 23 cycles and the pipeline is
// shorter, so the interlock never holds a group back. The slot's state is read in the first
// stage and written in the last, which one group at a time keeps free of hazards.
module bg_ecd_group #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    output logic                                         idle_o,
    input  logic                                         take_i,
    input  bg_ecd_pkg::ecd_hdr_t                         hdr_i,
    input  bg_ecd_pkg::ecd_fit_t                         fit_i,
    input  logic                                         set_we_i,
    input  logic                 [bg_pkg::BG_SLOT_W-1:0] set_slot_i,
    input  logic                                         set_exp_i,
    input  logic                 [                 31:0] set_data_i,
    input  logic                 [ bg_pkg::BG_DIV_W-1:0] div_i,
    input  logic                 [ bg_pkg::BG_INC_W-1:0] inc_i,
    input  logic                                         tb_event_i,
    output logic                                         upd_valid_o,
    output bg_pkg::bg_upd_t                              upd_o,
    output logic                                         rec_valid_o,
    output bg_pkg::bg_rec_t                              rec_o
);

  import bg_pkg::*;
  import bg_ecd_pkg::*;

  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned SlotW = BG_SLOT_W;
  localparam int unsigned Stages = 12;
  localparam int unsigned StateW = $bits(ecd_state_t);
  localparam int signed HalfCycle = 20000;
  localparam int signed Cycle = 40000;

  // Filter shift of a signature switch, rnd(625 d, 2), and the filter's range
  localparam int unsigned SwitchW = 24;
  localparam int unsigned SwitchProdW = 27;
  localparam logic signed [SwitchProdW-1:0] SwitchGain = 27'sd625;
  localparam logic signed [25:0] FiltMax = 26'sd33554431;
  localparam logic signed [25:0] FiltMin = -26'sd33554432;

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], take_i};
    end
  end

  assign idle_o = (stage_q == '0);

  // Slot settings and state memories
  logic       [      31:0] set_word;
  logic       [      31:0] set_exp_word;
  logic       [StateW-1:0] state_word;
  logic                    state_we;
  ecd_state_t              state_wdata;

  bg_ram_tp #(
      .DEPTH(Slots),
      .WIDTH(32)
  ) u_set_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (set_we_i && !set_exp_i),
      .waddr_i(set_slot_i),
      .wdata_i(set_data_i),
      .re_i   (take_i),
      .raddr_i(hdr_i.slot),
      .rdata_o(set_word)
  );

  bg_ram_tp #(
      .DEPTH(Slots),
      .WIDTH($bits(ecd_exp_t))
  ) u_exp_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (set_we_i && set_exp_i),
      .waddr_i(set_slot_i),
      .wdata_i(set_data_i),
      .re_i   (take_i),
      .raddr_i(hdr_i.slot),
      .rdata_o(set_exp_word)
  );

  ecd_hdr_t hdr_q;

  bg_ram_tp #(
      .DEPTH(Slots),
      .WIDTH(StateW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(hdr_q.slot),
      .wdata_i(state_wdata),
      .re_i   (take_i),
      .raddr_i(hdr_i.slot),
      .rdata_o(state_word)
  );

  // Stage 0: group taken, levels sampled
  ecd_fit_t                     fit_q;
  logic          [BG_DIV_W-1:0] div_q;
  logic          [BG_INC_W-1:0] inc_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the E channel's delays take no part in the envelope
  bg_notch_dly_t                notch_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      hdr_q <= hdr_i;
      fit_q <= fit_i;
      div_q <= div_i;
      inc_q <= inc_i;
    end
  end

  assign notch_q = CFG.notch_en ? hdr_q.notch : '0;

  // Stage 1: state and settings read, fit checked
  logic [Slots-1:0] init_done_q;
  logic             init_now;

  assign init_now = hdr_q.start || !init_done_q[hdr_q.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= '0;
    end else if (stage_q[0]) begin
      init_done_q[hdr_q.slot] <= 1'b1;
    end
  end

  logic       [               3:0] set_k;
  logic                            set_en;
  logic       [EcdLoopWeightW-1:0] set_nw;
  logic       [               5:0] set_amin;
  logic       [              15:0] set_hyst;
  ecd_exp_t                        set_exp;
  ecd_state_t                      state_read;

  assign set_k      = (set_word[3:0] > 4'd8) ? 4'd8 : set_word[3:0];
  assign set_en     = set_word[4];
  assign set_nw     = (set_word[9:5] > 5'd16) ? 5'd16 : set_word[9:5];
  assign set_amin   = set_word[15:10];
  assign set_hyst   = set_word[31:16];
  assign set_exp    = ecd_exp_t'(set_exp_word);
  assign state_read = init_now ? '0 : ecd_state_t'(state_word);

  // Notch share times each loop's weight, NS * NW' and NS * (16 - NW'), in 2^-9
  logic signed [EcdShareWeightW-1:0] share_w0;
  logic signed [EcdShareWeightW-1:0] share_w1;

  assign share_w0 = EcdShareWeightW'(set_exp.share) * $signed(EcdShareWeightW'(set_nw));
  assign share_w1 = EcdShareWeightW'(set_exp.share) * $signed(EcdShareWeightW'(5'd16 - set_nw));

  // Delay in 2^-12 samples: the first pass's shift in whole points plus the second quotient
  logic               fit_counts;
  logic signed [16:0] quo_signed;
  logic signed [18:0] tau_signed;

  // SNR gate: SMIN in 0.5 dB against the header's SNR in 2^-8 dB
  logic signed [15:0] snr_floor;
  logic               snr_valid;
  logic               snr_ok;

  // An empty SNR estimate reads 0 dB in the header, so the gate also waits for the group that
  // fills bg_track's estimate: the first one since initialisation with two measured pulses
  assign snr_valid = state_read.snr_valid || (!hdr_q.coast && hdr_q.measured >= 5'd2);
  assign snr_floor = 16'(set_exp.snr_min) <<< 7;
  assign snr_ok = !set_exp.snr_gate || (snr_valid && hdr_q.snr >= snr_floor);
  assign fit_counts = !hdr_q.coast && !fit_q.fail && fit_q.tag.a_pos &&
      (fit_q.tag.a_log >= set_amin) && snr_ok;
  assign quo_signed = fit_q.tag.b_neg ? -$signed({1'b0, fit_q.quo}) : $signed({1'b0, fit_q.quo});
  assign tau_signed = (19'(fit_q.shift) <<< 14) + 19'(quo_signed);

  logic                              s1_counts_q;
  logic signed [               18:0] s1_tau_q;
  ecd_state_t                        s1_state_q;
  logic        [                3:0] s1_k_q;
  logic                              s1_en_q;
  logic signed [EcdShareWeightW-1:0] s1_share_w0_q;
  logic signed [EcdShareWeightW-1:0] s1_share_w1_q;
  logic        [               15:0] s1_hyst_q;
  logic signed [               15:0] s1_exp_q;
  logic signed [        EcdLagW-1:0] s1_lag0_q;
  logic signed [        EcdLagW-1:0] s1_lag1_q;
  logic signed [               35:0] s1_carrier_q;
  logic        [               33:0] s1_period_lo_q;
  logic        [               33:0] s1_period_hi_q;
  logic                              s1_notch_on_q;
  logic signed [        SwitchW-1:0] s1_switch_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      s1_counts_q <= fit_counts;
      s1_tau_q <= tau_signed;
      s1_state_q <= state_read;
      s1_state_q.snr_valid <= snr_valid;
      s1_k_q <= set_k;
      s1_en_q <= set_en;
      s1_share_w0_q <= share_w0;
      s1_share_w1_q <= share_w1;
      s1_hyst_q <= set_hyst;
      s1_exp_q <= set_exp.expected;
      s1_lag0_q <= EcdLagW'(notch_q.group_delay0);
      s1_lag1_q <= EcdLagW'(notch_q.group_delay1);
      s1_carrier_q <= (36'(hdr_q.phase_err) <<< 3) + (36'(hdr_q.phase_err) <<< 1);
      s1_switch_q <= hdr_q.sig_switch ? SwitchW'((SwitchProdW'(hdr_q.switch_phase) * SwitchGain +
                                                  SwitchProdW'(2)) >>> 2) : '0;
      s1_period_lo_q <= 34'(div_q) * 34'(inc_q[23:0]);
      s1_period_hi_q <= 34'(div_q) * 34'(inc_q[47:24]);
      s1_notch_on_q <= |{notch_q.phase_delay0, notch_q.phase_delay1,
                         notch_q.group_delay0, notch_q.group_delay1};
    end
  end

  // Stage 2: loop weights, rounding to 2^-16 samples, filter gain
  function automatic logic [3:0] log2_floor9(logic [9:0] value);
    logic [3:0] result;
    result = '0;
    for (int i = 0; i < 10; i++) begin
      if (value[i]) begin
        result = 4'(i);
      end
    end
    return result;
  endfunction

  // The loop's phase step in 2^-16 samples, rounded half up and held to +-16 samples
  localparam logic signed [bg_pkg::BG_TRIM_W-1:0] StepMax = bg_pkg::BG_TRIM_W'(1048575);
  localparam logic signed [bg_pkg::BG_TRIM_W-1:0] StepMin = -bg_pkg::BG_TRIM_W'(1048576);

  function automatic logic signed [20:0] step_round21(logic signed [bg_pkg::BG_TRIM_W-1:0] step);
    logic signed [bg_pkg::BG_TRIM_W-1:0] rounded;
    rounded = (step + bg_pkg::BG_TRIM_W'(32768)) >>> 16;
    if (rounded > StepMax) return 21'(StepMax);
    if (rounded < StepMin) return 21'(StepMin);
    return rounded[20:0];
  endfunction

  logic        [ 3:0] gain_log;
  logic        [ 3:0] gain_shift;
  /* verilator lint_off UNUSEDSIGNAL */  // the carrier residual is within +-5 samples
  logic signed [35:0] carrier_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain_log      = log2_floor9(10'(s1_state_q.count) + 10'd1);
  assign gain_shift    = (gain_log < s1_k_q) ? gain_log : s1_k_q;
  assign carrier_round = (s1_carrier_q + 36'sd32768) >>> 16;

  logic signed [EcdLagProdW-1:0] s2_weighted0_q;
  logic signed [EcdLagProdW-1:0] s2_weighted1_q;
  logic signed [           20:0] s2_carrier_q;
  logic        [           16:0] s2_frac_q;
  logic signed [           20:0] s2_step_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the period is kept in 2^-16 ns
  logic        [           57:0] s2_period_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            3:0] s2_shift_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      s2_weighted0_q <= EcdLagProdW'(s1_lag0_q) * EcdLagProdW'(s1_share_w0_q);
      s2_weighted1_q <= EcdLagProdW'(s1_lag1_q) * EcdLagProdW'(s1_share_w1_q);
      s2_carrier_q   <= carrier_round[20:0];
      s2_frac_q      <= 17'((33'(hdr_q.g_frac) + 33'd32768) >> 16);
      s2_step_q      <= step_round21(hdr_q.phase_step);
      s2_period_q    <= 58'(s1_period_lo_q) + (58'(s1_period_hi_q) << 24);
      s2_shift_q     <= gain_shift;
    end
  end

  // Stage 3: notch correction of the envelope, carrier TOA
  logic signed [EcdLagSumW-1:0] weighted_sum;

  assign weighted_sum = EcdLagSumW'(s2_weighted0_q) + EcdLagSumW'(s2_weighted1_q);

  logic signed [EcdNotchW-1:0] s3_notch_q;
  logic signed [         21:0] s3_ctoa_q;
  logic signed [         22:0] s3_tau16_q;
  logic        [         31:0] s3_period_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      s3_notch_q  <= EcdNotchW'(weighted_sum >>> EcdShareShift);
      s3_ctoa_q   <= 22'(s2_frac_q) + 22'(s2_step_q);
      s3_period_q <= (s2_period_q[57:48] != '0) ? '1 : s2_period_q[47:16];
      s3_tau16_q  <= 23'(s1_tau_q) <<< 4;
    end
  end

  // Stage 4: envelope minus carrier, envelope TOA
  logic signed [39:0] s4_diff_q;
  logic signed [39:0] s4_etoa_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      s4_diff_q <= 40'(s3_tau16_q) - 40'(s3_notch_q) - 40'(s2_carrier_q);
      s4_etoa_q <= 40'(s2_frac_q) + 40'(s3_tau16_q) - 40'(s3_notch_q);
    end
  end

  // Stage 5: conversion to ECD units, TOA operands
  function automatic logic signed [23:0] clamp24(logic signed [39:0] value);
    if (value > 40'sd8388607) begin
      return 24'sd8388607;
    end else if (value < -40'sd8388608) begin
      return -24'sd8388608;
    end
    return value[23:0];
  endfunction

  logic signed [46:0] s5_scaled_q;
  logic signed [23:0] s5_ctoa_q;
  logic signed [23:0] s5_etoa_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      s5_scaled_q <= 47'(s4_diff_q) * 47'sd125;
      s5_ctoa_q   <= 24'(s3_ctoa_q);
      s5_etoa_q   <= s1_counts_q ? clamp24(s4_etoa_q) : 24'(s3_ctoa_q);
    end
  end

  // Stage 6: ECD measurement, TOA partial products
  logic signed [46:0] scaled_round;
  logic signed [17:0] measure;

  assign scaled_round = (s5_scaled_q + 47'sd1024) >>> 11;

  always_comb begin
    if (scaled_round > 47'sd131071) begin
      measure = 18'sd131071;
    end else if (scaled_round < -47'sd131072) begin
      measure = -18'sd131072;
    end else begin
      measure = scaled_round[17:0];
    end
  end

  logic signed [17:0] s6_measure_q;
  logic signed [40:0] s6_ctoa_lo_q;
  logic signed [40:0] s6_ctoa_hi_q;
  logic signed [40:0] s6_etoa_lo_q;
  logic signed [40:0] s6_etoa_hi_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[5]) begin
      s6_measure_q <= measure;
      s6_ctoa_lo_q <= 41'(s5_ctoa_q) * $signed({25'd0, s3_period_q[15:0]});
      s6_ctoa_hi_q <= 41'(s5_ctoa_q) * $signed({25'd0, s3_period_q[31:16]});
      s6_etoa_lo_q <= 41'(s5_etoa_q) * $signed({25'd0, s3_period_q[15:0]});
      s6_etoa_hi_q <= 41'(s5_etoa_q) * $signed({25'd0, s3_period_q[31:16]});
    end
  end

  // Stage 7: filter step, TOA sums
  logic signed [26:0] s7_step_q;
  logic signed [57:0] s7_ctoa_q;
  logic signed [57:0] s7_etoa_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[6]) begin
      s7_step_q <= (27'(s6_measure_q) <<< 8) - 27'(s1_state_q.filt);
      s7_ctoa_q <= (58'(s6_ctoa_hi_q) <<< 16) + 58'(s6_ctoa_lo_q);
      s7_etoa_q <= (58'(s6_etoa_hi_q) <<< 16) + 58'(s6_etoa_lo_q);
    end
  end

  // Stage 8: filter update, TOAs rounded
  // |et * P| stays below 2^55, so the rounded TOAs always fit 32 bits
  /* verilator lint_off UNUSEDSIGNAL */  // the bits above 31 only repeat the sign
  logic signed [57:0] ctoa_rounded;
  logic signed [57:0] etoa_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctoa_rounded = (s7_ctoa_q + 58'sd8388608) >>> 24;
  assign etoa_rounded = (s7_etoa_q + 58'sd8388608) >>> 24;

  logic signed [26:0] step_shifted;

  assign step_shifted = s7_step_q >>> s2_shift_q;

  logic signed [25:0] s8_filt_q;
  logic        [ 8:0] s8_count_q;
  logic signed [31:0] s8_ctoa_q;
  logic signed [31:0] s8_etoa_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[7]) begin
      if (s1_counts_q) begin
        s8_filt_q  <= 26'(27'(s1_state_q.filt) + step_shifted);
        s8_count_q <= (s1_state_q.count == 9'd256) ? 9'd256 : s1_state_q.count + 9'd1;
      end else begin
        s8_filt_q  <= s1_state_q.filt;
        s8_count_q <= s1_state_q.count;
      end
      s8_ctoa_q <= ctoa_rounded[31:0];
      s8_etoa_q <= etoa_rounded[31:0];
    end
  end

  // Stage 9: distance from the expected ECD, settling
  logic signed [19:0] s9_dist_q;
  logic               s9_settled_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[8]) begin
      s9_dist_q    <= 20'(s8_filt_q >>> 8) - 20'(s1_exp_q);
      s9_settled_q <= s8_count_q >= (9'd1 << s1_k_q);
    end
  end

  // Stage 10: cycle choice
  logic signed [20:0] dist_shifted;
  logic signed [20:0] band;
  logic               outside;
  logic signed [ 3:0] cycles_near;

  assign dist_shifted = 21'(s9_dist_q) + 21'(HalfCycle);
  assign band         = 21'(HalfCycle) + $signed({5'd0, s1_hyst_q});
  assign outside      = (21'(s9_dist_q) > band) || (21'(s9_dist_q) < -band);

  always_comb begin
    cycles_near = '0;
    for (int i = 1; i <= 4; i++) begin
      if (dist_shifted >= 21'(Cycle * i)) begin
        cycles_near = cycles_near + 4'sd1;
      end
    end
    for (int i = 0; i <= 3; i++) begin
      if (dist_shifted < -21'(Cycle * i)) begin
        cycles_near = cycles_near - 4'sd1;
      end
    end
  end

  logic signed [ 3:0] s10_shift_q;
  logic signed [27:0] s10_filt_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[9]) begin
      s10_shift_q <= (s1_counts_q && s1_en_q && s9_settled_q && outside) ? cycles_near : '0;
      s10_filt_q  <= 28'(s8_filt_q) + 28'(s1_switch_q);
    end
  end

  // Stage 11: filter and cycle moved, state written, outputs built
  logic signed [27:0] filt_moved;
  logic signed [17:0] ecd_full;
  logic signed [15:0] ecd_report;

  logic signed [25:0] filt_kept;

  assign filt_moved = s10_filt_q - 28'(s10_shift_q) * 28'sd10240000;
  assign filt_kept = (filt_moved > 28'(FiltMax)) ? FiltMax :
      (filt_moved < 28'(FiltMin)) ? FiltMin : filt_moved[25:0];
  assign ecd_full = 18'(filt_kept >>> 8);
  assign ecd_report = (ecd_full > 18'sd32767) ? 16'sd32767 :
      (ecd_full < -18'sd32768) ? -16'sd32768 : ecd_full[15:0];

  assign state_we = stage_q[10];
  assign state_wdata.filt = filt_kept;
  assign state_wdata.count = s8_count_q;
  assign state_wdata.cycle = s1_state_q.cycle + 8'(s10_shift_q);
  assign state_wdata.snr_valid = s1_state_q.snr_valid;

  bg_upd_t  upd_d;
  ecd_rec_t rec_d;

  always_comb begin
    upd_d                    = '0;
    upd_d.slot               = hdr_q.slot;
    upd_d.seq                = hdr_q.seq;
    upd_d.phase_step         = hdr_q.phase_step;
    upd_d.rate               = hdr_q.rate;
    upd_d.cycle_shift        = 8'(s10_shift_q);

    rec_d                    = '0;
    rec_d.kind               = BG_REC_GROUP;
    rec_d.slot               = hdr_q.slot;
    rec_d.parity             = hdr_q.parity;
    rec_d.seq                = hdr_q.seq;
    rec_d.flags.lock         = hdr_q.lock;
    rec_d.flags.slip         = s10_shift_q != '0;
    rec_d.flags.cancelled    = hdr_q.cancelled;
    rec_d.flags.notch_active = s1_notch_on_q;
    rec_d.flags.late_update  = hdr_q.late;
    rec_d.flags.lost_data    = hdr_q.lost != '0;
    rec_d.flags.coast        = !s1_counts_q;
    rec_d.flags.start        = hdr_q.start;
    rec_d.flags.adaptive     = hdr_q.adaptive;
    rec_d.flags.fallback     = hdr_q.fallback;
    rec_d.flags.sig_switch   = hdr_q.sig_switch;
    rec_d.blanked            = hdr_q.blanked;
    rec_d.lost               = hdr_q.lost;
    rec_d.ns                 = hdr_q.ns;
    rec_d.sec                = hdr_q.sec;
    rec_d.ctoa               = s8_ctoa_q;
    rec_d.etoa               = s8_etoa_q;
    rec_d.ecd                = ecd_report;
    rec_d.cycle              = state_wdata.cycle;
    rec_d.measured           = hdr_q.measured;
    rec_d.snr                = hdr_q.snr;
    rec_d.g_n                = hdr_q.g_n;
  end

  assign upd_valid_o = stage_q[10];
  assign upd_o       = upd_d;

  ecd_rec_t rec_q;
  logic     rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= stage_q[10];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[10]) begin
      rec_q <= rec_d;
    end
  end

  // Time-step bits, reported and cleared in the record's cycle
  logic [Slots-1:0] step_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_seen_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (tb_event_i) begin
          step_seen_q[s] <= 1'b1;
        end else if (rec_valid_q && rec_q.slot == SlotW'(s)) begin
          step_seen_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    ecd_rec_t rec_out;
    rec_out                 = rec_q;
    rec_out.flags.time_step = step_seen_q[rec_q.slot];
    rec_o                   = bg_rec_t'(rec_out);
  end

  assign rec_valid_o = rec_valid_q;

`ifndef SYNTHESIS
  // One group at a time
  a_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> stage_q == '0)
  else $error("bg_ecd_group: group taken while another was in the pipeline");
  // Only a switch group's shift can take the moved filter past its width, where it is clamped
  a_filt_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[10] && !hdr_q.sig_switch |-> (filt_moved[27:25] == '0 || filt_moved[27:25] == '1))
  else $error("bg_ecd_group: moved ECD filter past its width without a switch");
  // The cycle changes exactly when a slip is reported
  a_slip_with_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[10] |-> ((state_wdata.cycle != s1_state_q.cycle) == (s10_shift_q != '0)))
  else $error("bg_ecd_group: cycle change and slip report disagree");
  a_toa_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[7] |-> (ctoa_rounded[57:31] == '0 || ctoa_rounded[57:31] == '1) &&
      (etoa_rounded[57:31] == '0 || etoa_rounded[57:31] == '1))
  else $error("bg_ecd_group: rounded TOA past 32 bits");
  a_shift_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[9] && s1_counts_q && s1_en_q && s9_settled_q && outside |-> cycles_near != '0)
  else $error("bg_ecd_group: settled ECD outside the band without a cycle shift");
`endif

endmodule

// Blanking and cancel decision for the job stream. A window is compared against the KEEP stored
// intervals of every slot at once: an interval of another station that overlaps the window plus
// the guard, from a station whose power exceeds the window's own times the squared ratio, is an
// interferer. The ratio drops to 1 for a station that the window's own power may hold. One
// interferer is cancelled when the canceller may be used and the source is within the cancel
// limit, and any other outcome with interferers blanks the pulse, except for a slot without a
// power, which always passes. Every window that leaves unblanked reports the slots that overlapped
// it, and jobs wait in a FIFO while their decision runs alongside.
module bg_xrate_decide #(
    parameter  bg_pkg::bg_cfg_t CFG          = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             job_t        = bg_pkg::bg_job_t,
    parameter  int unsigned     FE_DELAY_Q4  = bg_pkg::BG_FE_DELAY_Q4,
    parameter  int unsigned     DEPTH        = 8,
    parameter  int unsigned     KEEP         = 4,
    localparam int unsigned     GuardW       = 16,
    localparam int unsigned     StationW     = 8,
    localparam int unsigned     RatioSquareW = 16,
    localparam int unsigned     LimitW       = 7,
    localparam int unsigned     PowerW       = bg_pkg::BG_POWER_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,
    input logic cancel_en_i,
    input logic [GuardW-1:0] guard_i,
    input logic job_valid_i,
    output logic job_ready_o,
    input job_t job_i,
    output logic job_valid_o,
    input logic job_ready_i,
    output job_t job_o,
    input logic [bg_pkg::BG_SLOTS-1:0] en_i,
    input logic [bg_pkg::BG_SLOTS-1:0][StationW-1:0] station_i,
    input logic [bg_pkg::BG_SLOTS-1:0][RatioSquareW-1:0] ratio_square_i,
    input logic [bg_pkg::BG_SLOTS-1:0] allow_i,
    input logic [bg_pkg::BG_SLOTS-1:0][LimitW-1:0] cancel_limit_i,
    input logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0] int_valid_i,
    input logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0] int_code_neg_i,
    input logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0] int_gone_i,
    input logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0][bg_pkg::BG_IDX_W-1:0] int_first_i,
    input logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0][bg_pkg::BG_IDX_W-1:0] int_last_i,
    output logic [bg_pkg::BG_SLOTS-1:0][KEEP-1:0] expire_o,
    input logic [bg_pkg::BG_SLOTS-1:0][PowerW-1:0] power_i,
    input bg_pkg::bg_cplx16_t [bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_CHANS-1:0] cancel_amp_i,
    input logic [bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_SLOTS-1:0] held_i,
    output logic token_o,
    output logic token_start_o,
    output logic [bg_pkg::BG_SLOT_W-1:0] token_slot_o,
    output logic seen_o,
    output logic [bg_pkg::BG_SLOT_W-1:0] seen_slot_o,
    output logic [bg_pkg::BG_SLOTS-1:0] seen_mask_o
);

  import bg_pkg::*;

  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned Entries = KEEP * Slots;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned PtrW = $clog2(KEEP);
  localparam int unsigned IdxW = BG_IDX_W;
  localparam int unsigned ThrW = PowerW + 16;
  localparam int unsigned LimitThrW = PowerW + 2 * LimitW;
  // RATIO^2 and RATIO_CANCEL^2 times P are each made of two partial products in consecutive stages
  localparam int unsigned RatioHalfW = RatioSquareW / 2;
  localparam int unsigned LimitLowW = 4;
  // The cancel limit counts in eighths, so the source power is scaled by 8^2
  localparam int unsigned LimitScale = 6;
  localparam int unsigned FeDelay = FE_DELAY_Q4 / 16;
  localparam int unsigned WindowExtra = 14;
  // Low bits of the 250 kHz index that the offset needs
  localparam int unsigned OffsetW = 16;
  // Entries further back than this from a window start are dropped, so that an interval that
  // has not been refreshed for 2^31 samples can never appear to overlap after the index wraps
  localparam int unsigned ExpireBits = 24;
  // RATIO of 1.0 in 2^-4, the highest ratio used against a held station, squared
  localparam int unsigned RatioOneSquare = 256;

  typedef struct packed {
    logic       blank;
    bg_cancel_t cancel;
  } decision_t;

  // Job payload
  logic take;
  logic pay_ready;
  logic pay_valid;
  job_t pay_job;
  logic dec_valid;
  decision_t dec;
  logic pop;
  logic [$clog2(DEPTH+1)-1:0] pay_count;
  logic pay_full;
  logic pay_empty;
  logic [$clog2(DEPTH+1)-1:0] dec_count;
  logic dec_full;
  logic dec_empty;

  assign job_ready_o = alive_i && pay_ready;
  assign take = job_valid_i && job_ready_o;
  assign pop = job_valid_o && job_ready_i;

  bg_fifo #(
      .T    (job_t),
      .DEPTH(DEPTH)
  ) u_payload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (pay_ready),
      .in_data_i  (job_i),
      .out_valid_o(pay_valid),
      .out_ready_i(pop),
      .out_data_o (pay_job),
      .count_o    (pay_count),
      .full_o     (pay_full),
      .empty_o    (pay_empty)
  );

  // Stage 1: window span and own threshold
  logic s1_valid_q;
  logic s1_window_q;
  logic s1_blanked_q;
  logic s1_start_q;
  logic s1_token_q;
  logic [BG_SLOT_W-1:0] s1_slot_q;
  logic [IdxW-1:0] s1_m0_q;
  logic [BG_TAP_W:0] s1_ntaps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_window_q  <= (job_i.kind == BG_JOB_WINDOW) && !job_i.lost;
      s1_blanked_q <= job_i.blank;
      s1_start_q   <= (job_i.kind == BG_JOB_TOKEN) && job_i.start;
      s1_token_q   <= (job_i.kind == BG_JOB_TOKEN);
      s1_slot_q    <= job_i.slot;
      s1_m0_q      <= job_i.m0;
      s1_ntaps_q   <= job_i.ntaps;
    end
  end

  logic [BG_TAP_W:0] s1_ntaps;
  logic [IdxW-1:0] s1_lo;
  logic [IdxW-1:0] s1_hi;
  logic [RatioSquareW-1:0] s1_ratio_square;
  logic [PowerW+RatioHalfW-1:0] s1_scaled_low;
  logic [PowerW+RatioHalfW-1:0] s1_scaled_high;
  logic [PowerW+LimitW-1:0] s1_limit_scaled;
  logic s1_cleared;
  logic [PowerW-1:0] s1_power;
  logic s1_unmeasured;

  assign s1_ntaps = ((s1_ntaps_q == '0) || (s1_ntaps_q > (BG_TAP_W + 1)'(BG_TAPS)))
                    ? (BG_TAP_W + 1)'(BG_TAPS) : s1_ntaps_q;
  assign s1_lo = (s1_m0_q << 2) - IdxW'(FeDelay) - IdxW'(guard_i);
  assign s1_hi = ((s1_m0_q + IdxW'(WindowExtra) + IdxW'(s1_ntaps)) << 2) + IdxW'(3) - IdxW'(FeDelay)
                 + IdxW'(guard_i);
  assign s1_power = s1_cleared ? '0 : power_i[s1_slot_q];
  assign s1_unmeasured = (s1_power == '0);
  assign s1_ratio_square = ratio_square_i[s1_slot_q];
  assign s1_scaled_low = (PowerW + RatioHalfW)'(s1_power)
                         * (PowerW + RatioHalfW)'(s1_ratio_square[RatioHalfW-1:0]);
  assign s1_scaled_high = (PowerW + RatioHalfW)'(s1_power)
                          * (PowerW + RatioHalfW)'(s1_ratio_square[RatioSquareW-1:RatioHalfW]);
  assign s1_limit_scaled = (PowerW + LimitW)'(s1_power)
                           * (PowerW + LimitW)'(cancel_limit_i[s1_slot_q]);

  logic s2_valid_q;
  logic s2_start_q;
  logic s2_token_q;
  logic s2_window_q;
  logic s2_blanked_q;
  logic s2_unmeasured_q;
  logic [PowerW-1:0] s2_power_q;
  logic s2_capped_q;
  logic [Slots-1:0] s2_held_q;
  logic [BG_SLOT_W-1:0] s2_slot_q;
  logic [OffsetW-1:0] s2_m0_q;
  logic [IdxW-1:0] s2_lo_q;
  logic [IdxW-1:0] s2_hi_q;
  logic [PowerW+RatioHalfW-1:0] s2_scaled_low_q;
  logic [PowerW+RatioHalfW-1:0] s2_scaled_high_q;
  logic [StationW-1:0] s2_station_q;
  logic s2_allow_q;
  logic [PowerW+LimitW-1:0] s2_limit_scaled_q;
  logic [LimitW-1:0] s2_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_start_q        <= s1_start_q;
      s2_token_q        <= s1_token_q;
      s2_window_q       <= s1_window_q;
      s2_blanked_q      <= s1_blanked_q;
      s2_unmeasured_q   <= s1_unmeasured;
      s2_power_q        <= s1_power;
      s2_capped_q       <= (s1_ratio_square >= RatioSquareW'(RatioOneSquare));
      s2_held_q         <= held_i[s1_slot_q];
      s2_slot_q         <= s1_slot_q;
      s2_m0_q           <= s1_m0_q[OffsetW-1:0];
      s2_lo_q           <= s1_lo;
      s2_hi_q           <= s1_hi;
      s2_scaled_low_q   <= s1_scaled_low;
      s2_scaled_high_q  <= s1_scaled_high;
      s2_station_q      <= station_i[s1_slot_q];
      s2_allow_q        <= allow_i[s1_slot_q];
      s2_limit_scaled_q <= s1_limit_scaled;
      s2_limit_q        <= cancel_limit_i[s1_slot_q];
    end
  end

  // Stage 2: overlap of every stored interval, threshold sum, cancel limit partial products
  logic [Slots-1:0][KEEP-1:0] s2_overlap;
  logic [ThrW-1:0] s2_threshold;
  logic [LimitThrW-1:0] s2_limit_low;
  logic [LimitThrW-1:0] s2_limit_high;

  always_comb begin
    expire_o = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int e = 0; e < KEEP; e++) begin
        logic [IdxW-1:0] after_start;
        logic [IdxW-1:0] before_end;
        after_start = int_last_i[s][e] - s2_lo_q;
        before_end = s2_hi_q - int_first_i[s][e];
        s2_overlap[s][e] = int_valid_i[s][e] && (BG_SLOT_W'(s) != s2_slot_q)
                           && (station_i[s] != s2_station_q)
                           && !after_start[IdxW-1] && !before_end[IdxW-1];
        expire_o[s][e] = s2_valid_q && s2_window_q && int_valid_i[s][e] && after_start[IdxW-1]
                         && !(&after_start[IdxW-2:ExpireBits]);
      end
    end
  end

  assign s2_threshold = ThrW'(s2_scaled_low_q) + (ThrW'(s2_scaled_high_q) << RatioHalfW);
  assign s2_limit_low = LimitThrW'(s2_limit_scaled_q) * LimitThrW'(s2_limit_q[LimitLowW-1:0]);
  assign s2_limit_high = LimitThrW'(s2_limit_scaled_q) * LimitThrW'(s2_limit_q[LimitW-1:LimitLowW]);

  logic s3_valid_q;
  logic s3_start_q;
  logic s3_token_q;
  logic [BG_SLOT_W-1:0] s3_slot_q;
  logic s3_window_q;
  logic s3_blanked_q;
  logic s3_unmeasured_q;
  logic [PowerW-1:0] s3_power_q;
  logic s3_capped_q;
  logic [Slots-1:0] s3_held_q;
  logic [OffsetW-1:0] s3_m0_q;
  logic s3_allow_q;
  logic [Slots-1:0][KEEP-1:0] s3_overlap_q;
  logic [ThrW-1:0] s3_threshold_q;
  logic s3_limit_on_q;
  logic [LimitThrW-1:0] s3_limit_low_q;
  logic [LimitThrW-1:0] s3_limit_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_start_q      <= s2_start_q;
      s3_token_q      <= s2_token_q;
      s3_slot_q       <= s2_slot_q;
      s3_window_q     <= s2_window_q;
      s3_blanked_q    <= s2_blanked_q;
      s3_unmeasured_q <= s2_unmeasured_q;
      s3_power_q      <= s2_power_q;
      s3_capped_q     <= s2_capped_q;
      s3_held_q       <= s2_held_q;
      s3_m0_q         <= s2_m0_q;
      s3_allow_q      <= s2_allow_q;
      s3_overlap_q    <= s2_overlap;
      s3_threshold_q  <= s2_threshold;
      s3_limit_on_q   <= (s2_limit_q != '0);
      s3_limit_low_q  <= s2_limit_low;
      s3_limit_high_q <= s2_limit_high;
    end
  end

  // Stage 3: power compare, at ratio 1 against a station that the window's own power may hold
  logic [Entries-1:0] s3_interferer;
  logic [LimitThrW-1:0] s3_limit_threshold;
  logic [Slots-1:0] s3_cleared;
  logic [Slots-1:0] s3_near;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic louder_set;
      logic louder_one;
      logic louder;
      louder_set = ThrW'({power_i[s], 8'd0}) > s3_threshold_q;
      louder_one = power_i[s] > s3_power_q;
      louder = ((s3_held_q[s] && s3_capped_q) ? louder_one : louder_set) && !s3_cleared[s];
      for (int e = 0; e < KEEP; e++) begin
        s3_interferer[KEEP*s+e] = s3_window_q && s3_overlap_q[s][e] && louder;
      end
      s3_near[s] = |s3_overlap_q[s];
    end
  end

  assign s3_limit_threshold = s3_limit_low_q + (s3_limit_high_q << LimitLowW);

  logic s4_valid_q;
  logic s4_start_q;
  logic s4_token_q;
  logic [BG_SLOT_W-1:0] s4_slot_q;
  logic s4_measure_q;
  logic s4_unmeasured_q;
  logic [Slots-1:0] s4_near_q;
  logic [OffsetW-1:0] s4_m0_q;
  logic s4_allow_q;
  logic [Entries-1:0] s4_interferer_q;
  logic s4_limit_on_q;
  logic [LimitThrW-1:0] s4_limit_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_start_q           <= s3_start_q;
      s4_token_q           <= s3_token_q;
      s4_slot_q            <= s3_slot_q;
      s4_measure_q         <= s3_window_q && !s3_blanked_q;
      s4_unmeasured_q      <= s3_unmeasured_q;
      s4_near_q            <= s3_near;
      s4_m0_q              <= s3_m0_q;
      s4_allow_q           <= s3_allow_q;
      s4_interferer_q      <= s3_interferer;
      s4_limit_on_q        <= s3_limit_on_q;
      s4_limit_threshold_q <= s3_limit_threshold;
    end
  end

  // Stage 4: count and select
  logic s4_any;
  logic s4_multi;
  logic [EntryW-1:0] s4_select;

  assign s4_any   = |s4_interferer_q;
  assign s4_multi = |(s4_interferer_q & (s4_interferer_q - 1'b1));

  always_comb begin
    s4_select = '0;
    for (int k = 0; k < Entries; k++) begin
      if (s4_interferer_q[k]) s4_select = s4_select | EntryW'(k);
    end
  end

  logic s5_valid_q;
  logic s5_start_q;
  logic s5_token_q;
  logic [BG_SLOT_W-1:0] s5_slot_q;
  logic s5_measure_q;
  logic s5_unmeasured_q;
  logic [Slots-1:0] s5_near_q;
  logic s5_any_q;
  logic s5_multi_q;
  logic [EntryW-1:0] s5_select_q;
  logic [OffsetW-1:0] s5_m0_q;
  logic s5_allow_q;
  logic s5_limit_on_q;
  logic [LimitThrW-1:0] s5_limit_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_start_q           <= s4_start_q;
      s5_token_q           <= s4_token_q;
      s5_slot_q            <= s4_slot_q;
      s5_measure_q         <= s4_measure_q;
      s5_unmeasured_q      <= s4_unmeasured_q;
      s5_near_q            <= s4_near_q;
      s5_any_q             <= s4_any;
      s5_multi_q           <= s4_multi;
      s5_select_q          <= s4_select;
      s5_m0_q              <= s4_m0_q;
      s5_allow_q           <= s4_allow_q;
      s5_limit_on_q        <= s4_limit_on_q;
      s5_limit_threshold_q <= s4_limit_threshold_q;
    end
  end

  // Stage 5: the single interferer's pulse
  logic [BG_SLOT_W-1:0] s5_source;
  logic [PtrW-1:0] s5_entry;
  logic [OffsetW-1:0] s5_sample;
  logic s5_cancel;
  logic s5_within;
  logic s5_blank;

  assign s5_source = s5_select_q[EntryW-1:PtrW];
  assign s5_entry = s5_select_q[PtrW-1:0];
  // Tap 0 of the source pulse on the 250 kHz grid, floor((16 first + FE_DELAY_Q4) / 64)
  assign s5_sample = OffsetW'(((OffsetW + 6)'({int_first_i[s5_source][s5_entry][OffsetW+1:0], 4'd0})
                               + (OffsetW + 6)'(FE_DELAY_Q4)) >> 6);
  // Above the cancel limit the canceller's residual would exceed the window's own pulse
  assign s5_within = !s5_limit_on_q
                     || (LimitThrW'({power_i[s5_source], LimitScale'(0)}) <= s5_limit_threshold_q);
  // A slot without a power passes whatever overlaps it, since we can't yet tell which is stronger
  assign s5_cancel = CFG.cancel_en && cancel_en_i && s5_allow_q && s5_any_q && !s5_multi_q
                     && !int_gone_i[s5_source][s5_entry] && en_i[s5_source] && s5_within
                     && !s5_unmeasured_q;
  assign s5_blank = s5_any_q && !s5_cancel && !s5_unmeasured_q;

  logic s6_valid_q;
  logic s6_blank_q;
  logic s6_cancel_q;
  logic s6_seen_q;
  logic [BG_SLOT_W-1:0] s6_slot_q;
  logic [Slots-1:0] s6_near_q;
  logic [BG_SLOT_W-1:0] s6_source_q;
  logic s6_code_neg_q;
  logic [OffsetW-1:0] s6_place_q;
  logic [OffsetW-1:0] s6_m0_q;
  bg_cplx16_t [BG_CHANS-1:0] s6_amp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_blank_q    <= s5_blank;
      s6_cancel_q   <= s5_cancel;
      s6_seen_q     <= s5_measure_q && !s5_blank;
      s6_slot_q     <= s5_slot_q;
      s6_near_q     <= s5_near_q;
      s6_source_q   <= s5_source;
      s6_code_neg_q <= int_code_neg_i[s5_source][s5_entry];
      s6_place_q    <= s5_sample;
      s6_m0_q       <= s5_m0_q;
      s6_amp_q      <= cancel_amp_i[s5_source];
    end
  end

  // Stage 6: offset and decision
  decision_t s6_decision;
  logic [OffsetW-1:0] s6_offset;

  assign s6_offset = s6_place_q - s6_m0_q;

  always_comb begin
    s6_decision = '0;
    s6_decision.blank = s6_blank_q;
    if (s6_cancel_q) begin
      s6_decision.cancel.en = 1'b1;
      s6_decision.cancel.slot = s6_source_q;
      s6_decision.cancel.code_neg = s6_code_neg_q;
      s6_decision.cancel.offset = s6_offset;
      s6_decision.cancel.amp0 = s6_amp_q[0];
      s6_decision.cancel.amp1 = s6_amp_q[1];
      s6_decision.cancel.amp2 = s6_amp_q[2];
    end
  end

  // A start token clears its slot's amplitude when it leaves stage 5, after every earlier window
  // has read the table. Windows behind it that read the table before then see the clear through
  // the tokens still in the stages ahead of them, so every window sees exactly the tokens before
  // it in the job stream.
  logic [3:0] ahead_clear;
  logic [3:0][BG_SLOT_W-1:0] ahead_slot;

  assign ahead_clear = {
    s5_valid_q && s5_start_q,
    s4_valid_q && s4_start_q,
    s3_valid_q && s3_start_q,
    s2_valid_q && s2_start_q
  };
  assign ahead_slot = {s5_slot_q, s4_slot_q, s3_slot_q, s2_slot_q};

  always_comb begin
    s1_cleared = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (ahead_clear[k] && (ahead_slot[k] == s1_slot_q)) s1_cleared = 1'b1;
    end
    s3_cleared = '0;
    for (int k = 2; k < 4; k++) begin
      if (ahead_clear[k]) s3_cleared[ahead_slot[k]] = 1'b1;
    end
  end

  // Every token empties its slot's pending set at the same point, and a start token also clears
  // the slot's power, cancel amplitude and held set
  assign token_o = s5_valid_q && s5_token_q;
  assign token_start_o = s5_start_q;
  assign token_slot_o = s5_slot_q;

  // Slots that overlapped a window measured in full or after a cancel, for the held sets
  assign seen_o = s6_valid_q && s6_seen_q;
  assign seen_slot_o = s6_slot_q;
  assign seen_mask_o = s6_near_q;

  // Decisions line up with the payload FIFO, which holds every job still in the stages
  logic dec_ready;

  bg_fifo #(
      .T    (decision_t),
      .DEPTH(DEPTH)
  ) u_decision (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s6_valid_q),
      .in_ready_o (dec_ready),
      .in_data_i  (s6_decision),
      .out_valid_o(dec_valid),
      .out_ready_i(pop),
      .out_data_o (dec),
      .count_o    (dec_count),
      .full_o     (dec_full),
      .empty_o    (dec_empty)
  );

  // Occupancy outputs serve the assertions only
  logic unused_fifo;
  assign unused_fifo = ^{pay_count, pay_full, pay_empty, dec_count, dec_full, dec_empty};

  always_comb begin
    job_o = pay_job;
    job_o.blank = pay_job.blank || dec.blank;
    job_o.cancel = pay_job.blank ? '0 : dec.cancel;
  end
  assign job_valid_o = dec_valid;

`ifndef SYNTHESIS
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !job_valid_o && !job_ready_o)
  else $error("job valid or ready during reset");

  a_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s6_valid_q |-> dec_ready)
  else $error("decision FIFO had no room for a decision");

  a_decision_has_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid |-> pay_valid)
  else $error("decision ready before its job");

  a_job_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("waiting output job was dropped or changed");

  a_job_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ))
  else $error("waiting input job was dropped or changed");

  a_blank_or_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o |-> !(job_o.cancel.en && job_o.blank))
  else $error("job both blanked and cancelled");
`endif

endmodule

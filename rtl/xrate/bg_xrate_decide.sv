// Blanking and cancel decision for the job stream, in ten stages beside a payload FIFO. A window is
// compared against the stored intervals of every slot at once, and an overlapping slot of another
// station is an interferer when the pair's order names it the louder, or, for a pair without an
// order, when its power exceeds the window's own times the squared ratio, or is clamped where the
// own is not, in a relation that is not held. A single interferer is cancelled when the canceller
// may be used, neither its amplitude nor its power was clamped, and it is within the cancel limit,
// which for a held relation weighs the source's power against the cancelled one and gives way in
// the re-measure groups. Any other outcome with interferers blanks the window.
module bg_xrate_decide #(
    parameter  bg_pkg::bg_cfg_t CFG          = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             job_t        = bg_pkg::bg_job_t,
    parameter  int unsigned     FE_DELAY_Q4  = bg_pkg::BG_FE_DELAY_Q4,
    parameter  int unsigned     DEPTH        = 12,
    parameter  int unsigned     KEEP         = 4,
    localparam int unsigned     GuardW       = 16,
    localparam int unsigned     StationW     = 8,
    localparam int unsigned     RatioSquareW = 16,
    localparam int unsigned     LimitSquareW = 14,
    localparam int unsigned     PowerW       = bg_pkg::BG_POWER_W,
    localparam int unsigned     Parity       = 2,
    localparam int unsigned     Slots        = bg_pkg::BG_SLOTS,
    localparam int unsigned     SlotW        = bg_pkg::BG_SLOT_W,
    localparam int unsigned     Chans        = bg_pkg::BG_CHANS,
    localparam int unsigned     IdxW         = bg_pkg::BG_IDX_W,
    localparam int unsigned     PtrW         = $clog2(KEEP)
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
    input logic [Slots-1:0] en_i,
    input logic [Slots-1:0][StationW-1:0] station_i,
    input logic [Slots-1:0][RatioSquareW-1:0] ratio_square_i,
    input logic [Slots-1:0] allow_i,
    input logic [Slots-1:0][LimitSquareW-1:0] limit_square_i,
    input logic [Slots-1:0][KEEP-1:0] int_valid_i,
    input logic [Slots-1:0][KEEP-1:0] int_code_neg_i,
    input logic [Slots-1:0][KEEP-1:0] int_parity_i,
    input logic [Slots-1:0][PtrW-1:0] int_wptr_i,
    input logic [Slots-1:0][KEEP-1:0] int_gone_i,
    input logic [Slots-1:0][KEEP-1:0][IdxW-1:0] int_first_i,
    input logic [Slots-1:0][KEEP-1:0][IdxW-1:0] int_last_i,
    output logic [Slots-1:0][KEEP-1:0] expire_o,
    input logic [Slots-1:0][Parity-1:0][PowerW-1:0] measured_i,
    input logic [Slots-1:0][Parity-1:0][Slots-1:0] held_i,
    input logic [Slots-1:0][Parity-1:0][PowerW-1:0] cancelled_i,
    input logic [Slots-1:0][Parity-1:0][SlotW-1:0] source_i,
    input logic [Slots-1:0][Parity-1:0] arrived_i,
    input logic [Slots-1:0] latest_i,
    input bg_pkg::bg_cplx16_t [Slots-1:0][Parity-1:0][Chans-1:0] cancel_amp_i,
    input logic [Slots-1:0][Parity-1:0] measured_clamped_i,
    input logic [Slots-1:0][Parity-1:0] cancel_clamped_i,
    input logic [Slots-1:0][Slots-1:0] ordered_i,
    input logic [Slots-1:0][Slots-1:0] louder_i,
    output logic token_o,
    output logic token_start_o,
    output logic [SlotW-1:0] token_slot_o,
    output logic seen_o,
    output logic [SlotW-1:0] seen_slot_o,
    output logic [Slots-1:0] seen_mask_o,
    output logic seen_parity_o,
    output logic seen_cancel_o,
    output logic [SlotW-1:0] seen_source_o,
    output logic [IdxW-1:0] seen_lo_o,
    output logic [IdxW-1:0] seen_hi_o
);

  import bg_pkg::*;

  localparam int unsigned Entries = KEEP * Slots;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned ThrW = PowerW + RatioSquareW;
  localparam int unsigned LimitThrW = PowerW + LimitSquareW;
  // RATIO^2 and RATIO_CANCEL^2 times a power are each made of two partial products
  localparam int unsigned RatioHalfW = RatioSquareW / 2;
  localparam int unsigned LimitHalfW = LimitSquareW / 2;
  // The cancel limit counts in eighths, so the source side is scaled by 8^2, and in a held relation
  // by 7^2, (7/4)^2 times the source's power against the cancelled one
  localparam int unsigned LimitScale = 6;
  localparam int unsigned HeldScale = 49;
  localparam int unsigned FeDelay = FE_DELAY_Q4 / 16;
  localparam int unsigned WindowExtra = 14;
  // Low bits of the 250 kHz index that the offset needs
  localparam int unsigned OffsetW = 16;
  // Entries further back than this from a window start are dropped, so that an interval that
  // has not been refreshed for 2^31 samples can never appear to overlap after the index wraps
  localparam int unsigned ExpireBits = 24;
  localparam int unsigned PowerScale = 8;
  // Stages that carry a start token ahead of a reading stage
  localparam int unsigned Stages = 10;
  localparam int unsigned ClearStage = 9;
  // Groups whose sequence is 0 or 1 modulo 16 re-measure a held slot's cancelled power
  localparam int unsigned RemeasureLowBit = 1;
  localparam int unsigned RemeasureHighBit = 3;

  typedef struct packed {
    logic       blank;
    bg_cancel_t cancel;
  } decision_t;

  // Job payload. It is kept in two FIFOs of half the job's width, because synthesis limits the size
  // of a memory that it infers from one FIFO, and the two move together.
  localparam int unsigned JobW = $bits(job_t);
  localparam int unsigned LowW = JobW / 2;
  localparam int unsigned HighW = JobW - LowW;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic take;
  logic pay_ready;
  logic pay_high_ready;
  logic pay_valid;
  logic pay_high_valid;
  logic [LowW-1:0] pay_low;
  logic [HighW-1:0] pay_high;
  job_t pay_job;
  logic dec_valid;
  decision_t dec;
  logic pop;
  logic [CountW-1:0] pay_count;
  logic [CountW-1:0] pay_high_count;
  logic pay_full;
  logic pay_empty;
  logic pay_high_full;
  logic pay_high_empty;
  logic [CountW-1:0] dec_count;
  logic dec_full;
  logic dec_empty;

  assign job_ready_o = alive_i && pay_ready;
  assign take = job_valid_i && job_ready_o;
  assign pop = job_valid_o && job_ready_i;

  bg_fifo #(
      .T    (logic [LowW-1:0]),
      .DEPTH(DEPTH)
  ) u_payload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (pay_ready),
      .in_data_i  (job_i[LowW-1:0]),
      .out_valid_o(pay_valid),
      .out_ready_i(pop),
      .out_data_o (pay_low),
      .count_o    (pay_count),
      .full_o     (pay_full),
      .empty_o    (pay_empty)
  );

  bg_fifo #(
      .T    (logic [HighW-1:0]),
      .DEPTH(DEPTH)
  ) u_payload_high (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (pay_high_ready),
      .in_data_i  (job_i[JobW-1:LowW]),
      .out_valid_o(pay_high_valid),
      .out_ready_i(pop),
      .out_data_o (pay_high),
      .count_o    (pay_high_count),
      .full_o     (pay_high_full),
      .empty_o    (pay_high_empty)
  );

  assign pay_job = job_t'({pay_high, pay_low});

  // Start tokens in the stages ahead, for the table reads of the stages behind them
  logic [Stages:1] stage_valid;
  logic [Stages:1] stage_start;
  logic [Stages:1][SlotW-1:0] stage_slot;

  // Stage 1: window span, own tables and own products
  logic s1_valid_q;
  logic s1_cleared_q;
  logic s1_remeasure_q;
  logic s1_window_q;
  logic s1_blanked_q;
  logic s1_start_q;
  logic s1_token_q;
  logic s1_parity_q;
  logic [SlotW-1:0] s1_slot_q;
  logic [IdxW-1:0] s1_m0_q;
  logic [BG_TAP_W:0] s1_ntaps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
    end
  end

  // A start token in stages 1 to 8 now is in stages 2 to 9 when the job reads its own tables
  logic s0_cleared;

  always_comb begin
    s0_cleared = 1'b0;
    for (int k = 1; k < ClearStage; k++) begin
      if (stage_valid[k] && stage_start[k] && (stage_slot[k] == job_i.slot)) s0_cleared = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_cleared_q   <= s0_cleared;
      s1_remeasure_q <= (job_i.seq[RemeasureHighBit:RemeasureLowBit] == '0);
      s1_window_q    <= (job_i.kind == BG_JOB_WINDOW) && !job_i.lost;
      s1_blanked_q   <= job_i.blank;
      s1_start_q     <= (job_i.kind == BG_JOB_TOKEN) && job_i.start;
      s1_token_q     <= (job_i.kind == BG_JOB_TOKEN);
      s1_parity_q    <= job_i.parity;
      s1_slot_q      <= job_i.slot;
      s1_m0_q        <= job_i.m0;
      s1_ntaps_q     <= job_i.ntaps;
    end
  end

  logic [BG_TAP_W:0] s1_ntaps;
  logic [IdxW-1:0] s1_lo;
  logic [IdxW-1:0] s1_hi;
  logic [RatioSquareW-1:0] s1_ratio_square;
  logic [LimitSquareW-1:0] s1_limit_square;
  logic [Parity-1:0][PowerW-1:0] s1_measured;
  logic [Parity-1:0][PowerW-1:0] s1_cancelled;
  logic [Parity-1:0][SlotW-1:0] s1_source;
  logic [Parity-1:0][Slots-1:0] s1_held;
  logic [Parity-1:0][1:0][PowerW+RatioHalfW-1:0] s1_ratio_part;
  logic [Parity-1:0][1:0][PowerW+LimitHalfW-1:0] s1_limit_measured_part;
  logic [Parity-1:0][1:0][PowerW+LimitHalfW-1:0] s1_limit_cancelled_part;

  assign s1_ntaps = ((s1_ntaps_q == '0) || (s1_ntaps_q > (BG_TAP_W + 1)'(BG_TAPS)))
                    ? (BG_TAP_W + 1)'(BG_TAPS) : s1_ntaps_q;
  assign s1_lo = (s1_m0_q << 2) - IdxW'(FeDelay) - IdxW'(guard_i);
  assign s1_hi = ((s1_m0_q + IdxW'(WindowExtra) + IdxW'(s1_ntaps)) << 2) + IdxW'(3) - IdxW'(FeDelay)
                 + IdxW'(guard_i);
  assign s1_ratio_square = ratio_square_i[s1_slot_q];
  assign s1_limit_square = CFG.cancel_en ? limit_square_i[s1_slot_q] : '0;

  always_comb begin
    for (int q = 0; q < Parity; q++) begin
      s1_measured[q]  = measured_i[s1_slot_q][q];
      s1_cancelled[q] = CFG.cancel_en ? cancelled_i[s1_slot_q][q] : '0;
      s1_source[q]    = source_i[s1_slot_q][q];
      s1_held[q]      = held_i[s1_slot_q][q];
      for (int h = 0; h < 2; h++) begin
        s1_ratio_part[q][h] = (PowerW + RatioHalfW)'(s1_measured[q])
                              * (PowerW + RatioHalfW)'(s1_ratio_square[h*RatioHalfW+:RatioHalfW]);
        s1_limit_measured_part[q][h] = (PowerW + LimitHalfW)'(s1_measured[q])
            * (PowerW + LimitHalfW)'(s1_limit_square[h*LimitHalfW+:LimitHalfW]);
        s1_limit_cancelled_part[q][h] = (PowerW + LimitHalfW)'(s1_cancelled[q])
            * (PowerW + LimitHalfW)'(s1_limit_square[h*LimitHalfW+:LimitHalfW]);
      end
    end
  end

  logic s2_valid_q;
  logic s2_remeasure_q;
  logic s2_start_q;
  logic s2_token_q;
  logic s2_window_q;
  logic s2_blanked_q;
  logic s2_parity_q;
  logic [SlotW-1:0] s2_slot_q;
  logic [OffsetW-1:0] s2_m0_q;
  logic [IdxW-1:0] s2_lo_q;
  logic [IdxW-1:0] s2_hi_q;
  logic [StationW-1:0] s2_station_q;
  logic s2_allow_q;
  logic s2_limit_on_q;
  logic [Parity-1:0] s2_own_powered_q;
  logic [Parity-1:0] s2_own_clamped_q;
  logic [Parity-1:0] s2_has_cancelled_q;
  logic [Parity-1:0][SlotW-1:0] s2_source_q;
  logic [Parity-1:0][Slots-1:0] s2_held_q;
  logic [Parity-1:0][1:0][PowerW+RatioHalfW-1:0] s2_ratio_part_q;
  logic [Parity-1:0][1:0][PowerW+LimitHalfW-1:0] s2_limit_measured_part_q;
  logic [Parity-1:0][1:0][PowerW+LimitHalfW-1:0] s2_limit_cancelled_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_remeasure_q <= s1_remeasure_q;
      s2_start_q     <= s1_start_q;
      s2_token_q     <= s1_token_q;
      s2_window_q    <= s1_window_q;
      s2_blanked_q   <= s1_blanked_q;
      s2_parity_q    <= s1_parity_q;
      s2_slot_q      <= s1_slot_q;
      s2_m0_q        <= s1_m0_q[OffsetW-1:0];
      s2_lo_q        <= s1_lo;
      s2_hi_q        <= s1_hi;
      s2_station_q   <= station_i[s1_slot_q];
      s2_allow_q     <= allow_i[s1_slot_q];
      s2_limit_on_q  <= (s1_limit_square != '0);
      // Own tables cleared by a start token ahead are zeroed here, off the table read
      for (int q = 0; q < Parity; q++) begin
        s2_own_powered_q[q]   <= !s1_cleared_q && (s1_measured[q] != '0);
        s2_own_clamped_q[q]   <= !s1_cleared_q && measured_clamped_i[s1_slot_q][q];
        s2_has_cancelled_q[q] <= !s1_cleared_q && (s1_cancelled[q] != '0);
      end
      s2_source_q               <= s1_cleared_q ? '0 : s1_source;
      s2_held_q                 <= s1_cleared_q ? '0 : s1_held;
      s2_ratio_part_q           <= s1_cleared_q ? '0 : s1_ratio_part;
      s2_limit_measured_part_q  <= s1_cleared_q ? '0 : s1_limit_measured_part;
      s2_limit_cancelled_part_q <= s1_cleared_q ? '0 : s1_limit_cancelled_part;
    end
  end

  // Stage 2: overlap of every stored interval, threshold and limit sums
  logic [Slots-1:0][KEEP-1:0] s2_overlap;
  logic [Parity-1:0][ThrW-1:0] s2_threshold;
  logic [Parity-1:0][LimitThrW-1:0] s2_limit_measured;
  logic [Parity-1:0][LimitThrW-1:0] s2_limit_cancelled;

  always_comb begin
    expire_o = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int e = 0; e < KEEP; e++) begin
        logic [IdxW-1:0] after_start;
        logic [IdxW-1:0] before_end;
        after_start = int_last_i[s][e] - s2_lo_q;
        before_end = s2_hi_q - int_first_i[s][e];
        s2_overlap[s][e] = int_valid_i[s][e] && (SlotW'(s) != s2_slot_q)
                           && (station_i[s] != s2_station_q)
                           && !after_start[IdxW-1] && !before_end[IdxW-1];
        expire_o[s][e] = s2_valid_q && s2_window_q && int_valid_i[s][e] && after_start[IdxW-1]
                         && !(&after_start[IdxW-2:ExpireBits]);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < Parity; q++) begin
      s2_threshold[q] = ThrW'(s2_ratio_part_q[q][0]) + (ThrW'(s2_ratio_part_q[q][1]) << RatioHalfW);
      s2_limit_measured[q] = LimitThrW'(s2_limit_measured_part_q[q][0])
                             + (LimitThrW'(s2_limit_measured_part_q[q][1]) << LimitHalfW);
      s2_limit_cancelled[q] = LimitThrW'(s2_limit_cancelled_part_q[q][0])
                              + (LimitThrW'(s2_limit_cancelled_part_q[q][1]) << LimitHalfW);
    end
  end

  logic s3_valid_q;
  logic s3_remeasure_q;
  logic s3_start_q;
  logic s3_token_q;
  logic s3_window_q;
  logic s3_blanked_q;
  logic s3_parity_q;
  logic [SlotW-1:0] s3_slot_q;
  logic [OffsetW-1:0] s3_m0_q;
  logic s3_allow_q;
  logic s3_limit_on_q;
  logic [IdxW-1:0] s3_lo_q;
  logic [IdxW-1:0] s3_hi_q;
  logic [Parity-1:0] s3_own_powered_q;
  logic [Parity-1:0] s3_own_clamped_q;
  logic [Parity-1:0] s3_has_cancelled_q;
  logic [Parity-1:0][SlotW-1:0] s3_source_q;
  logic [Parity-1:0][Slots-1:0] s3_held_q;
  logic [Parity-1:0][ThrW-1:0] s3_threshold_q;
  logic [Parity-1:0][LimitThrW-1:0] s3_limit_measured_q;
  logic [Parity-1:0][LimitThrW-1:0] s3_limit_cancelled_q;
  logic [Slots-1:0][KEEP-1:0] s3_overlap_q;
  logic [Slots-1:0][KEEP-1:0] s3_entry_parity_q;
  logic [Slots-1:0][PtrW-1:0] s3_wptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_remeasure_q       <= s2_remeasure_q;
      s3_start_q           <= s2_start_q;
      s3_token_q           <= s2_token_q;
      s3_window_q          <= s2_window_q;
      s3_blanked_q         <= s2_blanked_q;
      s3_parity_q          <= s2_parity_q;
      s3_slot_q            <= s2_slot_q;
      s3_m0_q              <= s2_m0_q;
      s3_allow_q           <= s2_allow_q;
      s3_limit_on_q        <= s2_limit_on_q;
      s3_lo_q              <= s2_lo_q;
      s3_hi_q              <= s2_hi_q;
      s3_own_powered_q     <= s2_own_powered_q;
      s3_own_clamped_q     <= s2_own_clamped_q;
      s3_has_cancelled_q   <= s2_has_cancelled_q;
      s3_source_q          <= s2_source_q;
      s3_held_q            <= s2_held_q;
      s3_threshold_q       <= s2_threshold;
      s3_limit_measured_q  <= s2_limit_measured;
      s3_limit_cancelled_q <= s2_limit_cancelled;
      s3_overlap_q         <= s2_overlap;
      s3_entry_parity_q    <= int_parity_i;
      s3_wptr_q            <= int_wptr_i;
    end
  end

  // Stage 3: power compares of every parity pair, the parity of the latest overlapping pulse and
  // the window slot's orders
  logic [Slots-1:0] s3_cleared;
  logic [Slots-1:0][Parity-1:0][Parity-1:0] s3_louder;
  logic [Slots-1:0][Parity-1:0][Parity-1:0] s3_held_pair;
  logic [Slots-1:0][Parity-1:0] s3_power_clamped;
  logic [Slots-1:0][Parity-1:0] s3_powered;
  logic [Slots-1:0][Parity-1:0][PowerW-1:0] s3_other;
  logic [Slots-1:0] s3_pulse_parity;
  logic [Slots-1:0] s3_near;

  always_comb begin
    s3_cleared = '0;
    for (int k = 4; k <= ClearStage; k++) begin
      if (stage_valid[k] && stage_start[k]) s3_cleared[stage_slot[k]] = 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int qy = 0; qy < Parity; qy++) begin
        logic [PowerW-1:0] other;
        logic holds_own;
        other = s3_cleared[s] ? '0 : measured_i[s][qy];
        holds_own = !s3_cleared[s] && held_i[s][qy][s3_slot_q];
        s3_other[s][qy] = other;
        s3_powered[s][qy] = (other != '0);
        s3_power_clamped[s][qy] = !s3_cleared[s] && measured_clamped_i[s][qy];
        for (int qx = 0; qx < Parity; qx++) begin
          s3_louder[s][qx][qy] = ThrW'({other, PowerScale'(0)}) > s3_threshold_q[qx];
          s3_held_pair[s][qx][qy] = s3_held_q[qx][s] && holds_own;
        end
      end
      // Oldest entry first, so that the latest overlapping one sets the parity
      s3_pulse_parity[s] = 1'b0;
      for (int i = 0; i < KEEP; i++) begin
        logic [PtrW-1:0] e;
        e = s3_wptr_q[s] + PtrW'(i);
        if (s3_overlap_q[s][e]) s3_pulse_parity[s] = s3_entry_parity_q[s][e];
      end
      s3_near[s] = |s3_overlap_q[s];
    end
  end

  // An order is a fact about a pair, so a start token ahead of either slot masks it
  logic s3_own_cleared;
  logic [Slots-1:0] s3_ordered;
  logic [Slots-1:0] s3_order_louder;

  assign s3_own_cleared = s3_cleared[s3_slot_q];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      s3_ordered[s] = ordered_i[s3_slot_q][s] && !s3_cleared[s] && !s3_own_cleared;
      s3_order_louder[s] = louder_i[s3_slot_q][s];
    end
  end

  logic s4_valid_q;
  logic s4_remeasure_q;
  logic s4_start_q;
  logic s4_token_q;
  logic s4_window_q;
  logic s4_measure_q;
  logic s4_parity_q;
  logic [SlotW-1:0] s4_slot_q;
  logic [OffsetW-1:0] s4_m0_q;
  logic s4_allow_q;
  logic s4_limit_on_q;
  logic [IdxW-1:0] s4_lo_q;
  logic [IdxW-1:0] s4_hi_q;
  logic [Parity-1:0] s4_own_powered_q;
  logic [Parity-1:0] s4_own_clamped_q;
  logic [Parity-1:0] s4_has_cancelled_q;
  logic [Parity-1:0][SlotW-1:0] s4_source_q;
  logic [Parity-1:0][Slots-1:0] s4_held_q;
  logic [Parity-1:0][LimitThrW-1:0] s4_limit_measured_q;
  logic [Parity-1:0][LimitThrW-1:0] s4_limit_cancelled_q;
  logic [Slots-1:0][KEEP-1:0] s4_overlap_q;
  logic [Slots-1:0][Parity-1:0][Parity-1:0] s4_louder_q;
  logic [Slots-1:0][Parity-1:0][Parity-1:0] s4_held_pair_q;
  logic [Slots-1:0][Parity-1:0] s4_powered_q;
  logic [Slots-1:0][Parity-1:0] s4_power_clamped_q;
  logic [Slots-1:0][Parity-1:0][PowerW-1:0] s4_other_q;
  logic [Slots-1:0] s4_pulse_parity_q;
  logic [Slots-1:0] s4_near_q;
  logic [Slots-1:0] s4_ordered_q;
  logic [Slots-1:0] s4_order_louder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_remeasure_q       <= s3_remeasure_q;
      s4_start_q           <= s3_start_q;
      s4_token_q           <= s3_token_q;
      s4_window_q          <= s3_window_q;
      s4_measure_q         <= s3_window_q && !s3_blanked_q;
      s4_parity_q          <= s3_parity_q;
      s4_slot_q            <= s3_slot_q;
      s4_m0_q              <= s3_m0_q;
      s4_allow_q           <= s3_allow_q;
      s4_limit_on_q        <= s3_limit_on_q;
      s4_lo_q              <= s3_lo_q;
      s4_hi_q              <= s3_hi_q;
      s4_own_powered_q     <= s3_own_powered_q;
      s4_own_clamped_q     <= s3_own_clamped_q;
      s4_has_cancelled_q   <= s3_has_cancelled_q;
      s4_source_q          <= s3_source_q;
      s4_held_q            <= s3_held_q;
      s4_limit_measured_q  <= s3_limit_measured_q;
      s4_limit_cancelled_q <= s3_limit_cancelled_q;
      s4_overlap_q         <= s3_overlap_q;
      s4_louder_q          <= s3_louder;
      s4_held_pair_q       <= s3_held_pair;
      s4_powered_q         <= s3_powered;
      s4_power_clamped_q   <= s3_power_clamped;
      s4_other_q           <= s3_other;
      s4_pulse_parity_q    <= s3_pulse_parity;
      s4_near_q            <= s3_near;
      s4_ordered_q         <= s3_ordered;
      s4_order_louder_q    <= s3_order_louder;
    end
  end

  // Stage 4: relations r1 (p, py), r2 (1 - p, 1 - py) and, when neither is complete, r3. A relation
  // that is not held also holds where y's power is clamped and x's is not, a held relation never
  // holds, and the pair's order, where there is one, decides alone. The
  // interferer's relation is the first complete held one, else the first that holds, else the
  // first complete one.
  logic s4_unmeasured;
  logic [Entries-1:0] s4_interferer;
  logic [Slots-1:0] s4_own_parity;
  logic [Slots-1:0] s4_other_parity;
  logic [Slots-1:0] s4_relation_held;
  logic [Slots-1:0] s4_relation_clamped;
  logic [Slots-1:0][PowerW-1:0] s4_relation_other;

  always_comb begin
    s4_unmeasured = !(|s4_own_powered_q);
    for (int s = 0; s < Slots; s++) begin
      logic p;
      logic py;
      logic qa;
      logic qb;
      logic complete1;
      logic complete2;
      logic complete3;
      logic held1;
      logic held2;
      logic held3;
      logic above1;
      logic above2;
      logic above3;
      logic holds1;
      logic holds2;
      logic holds3;
      logic first;
      logic louder;
      p = s4_parity_q;
      py = s4_pulse_parity_q[s];
      qa = !s4_own_powered_q[0];
      qb = !s4_powered_q[s][0];
      complete1 = s4_own_powered_q[p] && s4_powered_q[s][py];
      complete2 = s4_own_powered_q[!p] && s4_powered_q[s][!py];
      complete3 = !complete1 && !complete2 && s4_own_powered_q[qa] && s4_powered_q[s][qb];
      held1 = complete1 && s4_held_pair_q[s][p][py];
      held2 = complete2 && s4_held_pair_q[s][!p][!py];
      held3 = complete3 && s4_held_pair_q[s][qa][qb];
      above1 = s4_louder_q[s][p][py] || (s4_power_clamped_q[s][py] && !s4_own_clamped_q[p]);
      above2 = s4_louder_q[s][!p][!py] || (s4_power_clamped_q[s][!py] && !s4_own_clamped_q[!p]);
      above3 = s4_louder_q[s][qa][qb] || (s4_power_clamped_q[s][qb] && !s4_own_clamped_q[qa]);
      holds1 = complete1 && !s4_held_pair_q[s][p][py] && above1;
      holds2 = complete2 && !s4_held_pair_q[s][!p][!py] && above2;
      holds3 = complete3 && !s4_held_pair_q[s][qa][qb] && above3;
      first = complete1 && (held1 || (!held2 && (holds1 || !holds2)));
      if (!complete1 && !complete2) begin
        s4_own_parity[s]   = qa;
        s4_other_parity[s] = qb;
      end else if (first) begin
        s4_own_parity[s]   = p;
        s4_other_parity[s] = py;
      end else begin
        s4_own_parity[s]   = !p;
        s4_other_parity[s] = !py;
      end
      s4_relation_held[s] = held1 || held2 || held3;
      s4_relation_other[s] = s4_other_q[s][s4_other_parity[s]];
      s4_relation_clamped[s] = s4_power_clamped_q[s][s4_other_parity[s]];
      louder = s4_ordered_q[s] ? s4_order_louder_q[s] : (holds1 || holds2 || holds3);
      for (int e = 0; e < KEEP; e++) begin
        s4_interferer[KEEP*s+e] = s4_window_q && s4_overlap_q[s][e] && louder;
      end
    end
  end

  logic s5_valid_q;
  logic s5_remeasure_q;
  logic s5_start_q;
  logic s5_token_q;
  logic s5_measure_q;
  logic s5_unmeasured_q;
  logic s5_parity_q;
  logic [SlotW-1:0] s5_slot_q;
  logic [OffsetW-1:0] s5_m0_q;
  logic s5_allow_q;
  logic s5_limit_on_q;
  logic [IdxW-1:0] s5_lo_q;
  logic [IdxW-1:0] s5_hi_q;
  logic [Parity-1:0] s5_has_cancelled_q;
  logic [Parity-1:0][SlotW-1:0] s5_source_q;
  logic [Parity-1:0][LimitThrW-1:0] s5_limit_measured_q;
  logic [Parity-1:0][LimitThrW-1:0] s5_limit_cancelled_q;
  logic [Entries-1:0] s5_interferer_q;
  logic [Slots-1:0] s5_own_parity_q;
  logic [Slots-1:0] s5_relation_held_q;
  logic [Slots-1:0] s5_pulse_parity_q;
  logic [Slots-1:0] s5_near_q;
  logic [Slots-1:0] s5_relation_clamped_q;
  logic [Slots-1:0][PowerW-1:0] s5_relation_other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_remeasure_q        <= s4_remeasure_q;
      s5_start_q            <= s4_start_q;
      s5_token_q            <= s4_token_q;
      s5_measure_q          <= s4_measure_q;
      s5_unmeasured_q       <= s4_unmeasured;
      s5_parity_q           <= s4_parity_q;
      s5_slot_q             <= s4_slot_q;
      s5_m0_q               <= s4_m0_q;
      s5_allow_q            <= s4_allow_q;
      s5_limit_on_q         <= s4_limit_on_q;
      s5_lo_q               <= s4_lo_q;
      s5_hi_q               <= s4_hi_q;
      s5_has_cancelled_q    <= s4_has_cancelled_q;
      s5_source_q           <= s4_source_q;
      s5_limit_measured_q   <= s4_limit_measured_q;
      s5_limit_cancelled_q  <= s4_limit_cancelled_q;
      s5_interferer_q       <= s4_interferer;
      s5_own_parity_q       <= s4_own_parity;
      s5_relation_held_q    <= s4_relation_held;
      s5_pulse_parity_q     <= s4_pulse_parity_q;
      s5_near_q             <= s4_near_q;
      s5_relation_clamped_q <= s4_relation_clamped;
      s5_relation_other_q   <= s4_relation_other;
    end
  end

  // Stage 5: count and select, and the interferer's relation. With one interferer its slot mask is
  // one-hot, which picks the relation without waiting for the encoded select.
  logic s5_any;
  logic s5_multi;
  logic [EntryW-1:0] s5_select;
  logic [Slots-1:0] s5_mask;
  logic s5_qx;
  logic s5_py;
  logic s5_held;
  logic s5_own_limit;
  logic s5_clamped;
  logic [PowerW-1:0] s5_other;

  assign s5_any   = |s5_interferer_q;
  assign s5_multi = |(s5_interferer_q & (s5_interferer_q - 1'b1));

  always_comb begin
    s5_select = '0;
    for (int k = 0; k < Entries; k++) begin
      if (s5_interferer_q[k]) s5_select = s5_select | EntryW'(k);
    end
    for (int s = 0; s < Slots; s++) s5_mask[s] = |s5_interferer_q[KEEP*s+:KEEP];
    s5_other = '0;
    for (int s = 0; s < Slots; s++) begin
      if (s5_mask[s]) s5_other = s5_other | s5_relation_other_q[s];
    end
  end

  assign s5_qx = |(s5_mask & s5_own_parity_q);
  assign s5_py = |(s5_mask & s5_pulse_parity_q);
  assign s5_held = |(s5_mask & s5_relation_held_q);
  assign s5_own_limit = s5_has_cancelled_q[s5_qx] && s5_mask[s5_source_q[s5_qx]] && s5_held;
  assign s5_clamped = |(s5_mask & s5_relation_clamped_q);

  logic s6_valid_q;
  logic s6_remeasure_q;
  logic s6_start_q;
  logic s6_token_q;
  logic s6_measure_q;
  logic s6_unmeasured_q;
  logic s6_parity_q;
  logic [SlotW-1:0] s6_slot_q;
  logic [OffsetW-1:0] s6_m0_q;
  logic s6_allow_q;
  logic s6_limit_on_q;
  logic s6_any_q;
  logic s6_multi_q;
  logic [EntryW-1:0] s6_select_q;
  logic s6_py_q;
  logic s6_held_q;
  logic s6_own_limit_q;
  logic s6_clamped_q;
  logic [PowerW-1:0] s6_other_q;
  logic [IdxW-1:0] s6_lo_q;
  logic [IdxW-1:0] s6_hi_q;
  logic [LimitThrW-1:0] s6_limit_measured_q;
  logic [LimitThrW-1:0] s6_limit_cancelled_q;
  logic [Slots-1:0] s6_near_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_remeasure_q       <= s5_remeasure_q;
      s6_start_q           <= s5_start_q;
      s6_token_q           <= s5_token_q;
      s6_measure_q         <= s5_measure_q;
      s6_unmeasured_q      <= s5_unmeasured_q;
      s6_parity_q          <= s5_parity_q;
      s6_slot_q            <= s5_slot_q;
      s6_m0_q              <= s5_m0_q;
      s6_allow_q           <= s5_allow_q;
      s6_limit_on_q        <= s5_limit_on_q;
      s6_any_q             <= s5_any;
      s6_multi_q           <= s5_multi;
      s6_select_q          <= s5_select;
      s6_py_q              <= s5_py;
      s6_held_q            <= s5_held;
      s6_own_limit_q       <= s5_own_limit;
      s6_clamped_q         <= s5_clamped;
      s6_other_q           <= s5_other;
      s6_lo_q              <= s5_lo_q;
      s6_hi_q              <= s5_hi_q;
      s6_limit_measured_q  <= s5_limit_measured_q[s5_qx];
      s6_limit_cancelled_q <= s5_limit_cancelled_q[s5_qx];
      s6_near_q            <= s5_near_q;
    end
  end

  // Stage 6: the single interferer's pulse, power and cancel amplitude
  logic [SlotW-1:0] s6_source;
  logic [PtrW-1:0] s6_entry;
  logic s6_amp_parity;
  logic s6_amp_clamped;
  logic [OffsetW-1:0] s6_sample;
  logic [LimitThrW-1:0] s6_held_source;
  logic s6_plain_within;
  logic s6_cancellable;

  assign s6_source = s6_select_q[EntryW-1:PtrW];
  assign s6_entry = s6_select_q[PtrW-1:0];

  // A held relation takes the source's amplitude of the relation, a clean one the latest. A start
  // token of a single interferer can't be in the stages ahead, since it would have zeroed the
  // source's power at stage 3.
  assign s6_amp_parity = !s6_held_q ? latest_i[s6_source]
                         : (arrived_i[s6_source][s6_py_q] ? s6_py_q : !s6_py_q);
  // Tap 0 of the source pulse on the 250 kHz grid, floor((16 first + FE_DELAY_Q4) / 64)
  assign s6_sample = OffsetW'(((OffsetW + 6)'({int_first_i[s6_source][s6_entry][OffsetW+1:0], 4'd0})
                               + (OffsetW + 6)'(FE_DELAY_Q4)) >> 6);
  assign s6_amp_clamped = cancel_clamped_i[s6_source][s6_amp_parity];
  assign s6_held_source = LimitThrW'(s6_other_q) * LimitThrW'(HeldScale);
  assign s6_plain_within = LimitThrW'({s6_other_q, LimitScale'(0)}) <= s6_limit_measured_q;
  // A clamped source is refused here, ahead of the limit, so that the re-measure groups blank it
  // as well
  assign s6_cancellable = CFG.cancel_en && cancel_en_i && s6_allow_q && s6_any_q && !s6_multi_q
                          && !int_gone_i[s6_source][s6_entry] && en_i[s6_source]
                          && !s6_unmeasured_q && !s6_clamped_q && !s6_amp_clamped;

  logic s7_valid_q;
  logic s7_remeasure_q;
  logic s7_start_q;
  logic s7_token_q;
  logic s7_measure_q;
  logic s7_unmeasured_q;
  logic s7_parity_q;
  logic [SlotW-1:0] s7_slot_q;
  logic [OffsetW-1:0] s7_m0_q;
  logic s7_any_q;
  logic s7_cancellable_q;
  logic s7_limit_on_q;
  logic s7_held_q;
  logic s7_own_limit_q;
  logic s7_plain_within_q;
  logic [LimitThrW-1:0] s7_held_source_q;
  logic [LimitThrW-1:0] s7_limit_cancelled_q;
  logic [IdxW-1:0] s7_lo_q;
  logic [IdxW-1:0] s7_hi_q;
  logic [SlotW-1:0] s7_source_q;
  logic s7_code_neg_q;
  logic [OffsetW-1:0] s7_place_q;
  bg_cplx16_t [Chans-1:0] s7_amp_q;
  logic [Slots-1:0] s7_near_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_remeasure_q       <= s6_remeasure_q;
      s7_start_q           <= s6_start_q;
      s7_token_q           <= s6_token_q;
      s7_measure_q         <= s6_measure_q;
      s7_unmeasured_q      <= s6_unmeasured_q;
      s7_parity_q          <= s6_parity_q;
      s7_slot_q            <= s6_slot_q;
      s7_m0_q              <= s6_m0_q;
      s7_any_q             <= s6_any_q;
      s7_cancellable_q     <= s6_cancellable;
      s7_limit_on_q        <= s6_limit_on_q;
      s7_held_q            <= s6_held_q;
      s7_own_limit_q       <= s6_own_limit_q;
      s7_plain_within_q    <= s6_plain_within;
      s7_held_source_q     <= s6_held_source;
      s7_limit_cancelled_q <= s6_limit_cancelled_q;
      s7_lo_q              <= s6_lo_q;
      s7_hi_q              <= s6_hi_q;
      s7_source_q          <= s6_source;
      s7_code_neg_q        <= int_code_neg_i[s6_source][s6_entry];
      s7_place_q           <= s6_sample;
      s7_amp_q             <= cancel_amp_i[s6_source][s6_amp_parity];
      s7_near_q            <= s6_near_q;
    end
  end

  // Stage 7: offset and the held limit
  logic [OffsetW-1:0] s7_offset;
  logic s7_held_within;

  assign s7_offset = s7_place_q - s7_m0_q;
  assign s7_held_within = s7_held_source_q <= s7_limit_cancelled_q;

  logic s8_valid_q;
  logic s8_remeasure_q;
  logic s8_start_q;
  logic s8_token_q;
  logic s8_measure_q;
  logic s8_unmeasured_q;
  logic s8_parity_q;
  logic [SlotW-1:0] s8_slot_q;
  logic s8_any_q;
  logic s8_cancellable_q;
  logic s8_limit_on_q;
  logic s8_held_q;
  logic s8_own_limit_q;
  logic s8_plain_within_q;
  logic s8_held_within_q;
  logic [SlotW-1:0] s8_source_q;
  logic s8_code_neg_q;
  logic [OffsetW-1:0] s8_offset_q;
  bg_cplx16_t [Chans-1:0] s8_amp_q;
  logic [Slots-1:0] s8_near_q;
  logic [IdxW-1:0] s8_lo_q;
  logic [IdxW-1:0] s8_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      s8_remeasure_q    <= s7_remeasure_q;
      s8_start_q        <= s7_start_q;
      s8_token_q        <= s7_token_q;
      s8_measure_q      <= s7_measure_q;
      s8_unmeasured_q   <= s7_unmeasured_q;
      s8_parity_q       <= s7_parity_q;
      s8_slot_q         <= s7_slot_q;
      s8_any_q          <= s7_any_q;
      s8_cancellable_q  <= s7_cancellable_q;
      s8_limit_on_q     <= s7_limit_on_q;
      s8_held_q         <= s7_held_q;
      s8_own_limit_q    <= s7_own_limit_q;
      s8_plain_within_q <= s7_plain_within_q;
      s8_held_within_q  <= s7_held_within;
      s8_source_q       <= s7_source_q;
      s8_code_neg_q     <= s7_code_neg_q;
      s8_offset_q       <= s7_offset;
      s8_amp_q          <= s7_amp_q;
      s8_near_q         <= s7_near_q;
      s8_lo_q           <= s7_lo_q;
      s8_hi_q           <= s7_hi_q;
    end
  end

  logic s9_valid_q;
  logic s9_remeasure_q;
  logic s9_start_q;
  logic s9_token_q;
  logic s9_measure_q;
  logic s9_unmeasured_q;
  logic s9_parity_q;
  logic [SlotW-1:0] s9_slot_q;
  logic s9_any_q;
  logic s9_cancellable_q;
  logic s9_limit_on_q;
  logic s9_held_q;
  logic s9_own_limit_q;
  logic s9_plain_within_q;
  logic s9_held_within_q;
  logic [SlotW-1:0] s9_source_q;
  logic s9_code_neg_q;
  logic [OffsetW-1:0] s9_offset_q;
  bg_cplx16_t [Chans-1:0] s9_amp_q;
  logic [Slots-1:0] s9_near_q;
  logic [IdxW-1:0] s9_lo_q;
  logic [IdxW-1:0] s9_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s8_valid_q) begin
      s9_remeasure_q    <= s8_remeasure_q;
      s9_start_q        <= s8_start_q;
      s9_token_q        <= s8_token_q;
      s9_measure_q      <= s8_measure_q;
      s9_unmeasured_q   <= s8_unmeasured_q;
      s9_parity_q       <= s8_parity_q;
      s9_slot_q         <= s8_slot_q;
      s9_any_q          <= s8_any_q;
      s9_cancellable_q  <= s8_cancellable_q;
      s9_limit_on_q     <= s8_limit_on_q;
      s9_held_q         <= s8_held_q;
      s9_own_limit_q    <= s8_own_limit_q;
      s9_plain_within_q <= s8_plain_within_q;
      s9_held_within_q  <= s8_held_within_q;
      s9_source_q       <= s8_source_q;
      s9_code_neg_q     <= s8_code_neg_q;
      s9_offset_q       <= s8_offset_q;
      s9_amp_q          <= s8_amp_q;
      s9_near_q         <= s8_near_q;
      s9_lo_q           <= s8_lo_q;
      s9_hi_q           <= s8_hi_q;
    end
  end

  // Stage 9: cancel limit and outcome
  logic s9_within;
  logic s9_cancel;
  logic s9_blank;

  // Above the cancel limit the canceller's residual would exceed what the cancel leaves of the
  // window's own pulse. A held relation is within it until a cancelled power against the source
  // exists, because its measured power holds the source's pulse and says nothing about the ratio.
  // A refusal of the held limit is never final, because the re-measure groups are cancelled anyway
  // and refresh the cancelled power that a blanked group would leave as it is.
  assign s9_within = !s9_limit_on_q
                     || (s9_held_q ? (!s9_own_limit_q || s9_held_within_q || s9_remeasure_q)
                                   : s9_plain_within_q);
  assign s9_cancel = s9_cancellable_q && s9_within;
  // A slot without a measured power passes whatever overlaps it, since we can't yet tell which
  // station is the stronger
  assign s9_blank = s9_any_q && !s9_cancel && !s9_unmeasured_q;

  logic s10_valid_q;
  logic s10_blank_q;
  logic s10_cancel_q;
  logic s10_seen_q;
  logic s10_parity_q;
  logic [SlotW-1:0] s10_slot_q;
  logic [Slots-1:0] s10_near_q;
  logic [SlotW-1:0] s10_source_q;
  logic s10_code_neg_q;
  logic [OffsetW-1:0] s10_offset_q;
  bg_cplx16_t [Chans-1:0] s10_amp_q;
  logic [IdxW-1:0] s10_lo_q;
  logic [IdxW-1:0] s10_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s9_valid_q) begin
      s10_blank_q    <= s9_blank;
      s10_cancel_q   <= s9_cancel;
      s10_seen_q     <= s9_measure_q && !s9_blank;
      s10_parity_q   <= s9_parity_q;
      s10_slot_q     <= s9_slot_q;
      s10_near_q     <= s9_near_q;
      s10_source_q   <= s9_source_q;
      s10_code_neg_q <= s9_code_neg_q;
      s10_offset_q   <= s9_offset_q;
      s10_amp_q      <= s9_amp_q;
      s10_lo_q       <= s9_lo_q;
      s10_hi_q       <= s9_hi_q;
    end
  end

  // Stage 10: decision
  decision_t s10_decision;

  always_comb begin
    s10_decision = '0;
    s10_decision.blank = s10_blank_q;
    if (s10_cancel_q) begin
      s10_decision.cancel.en = 1'b1;
      s10_decision.cancel.slot = s10_source_q;
      s10_decision.cancel.code_neg = s10_code_neg_q;
      s10_decision.cancel.offset = s10_offset_q;
      s10_decision.cancel.amp0 = s10_amp_q[0];
      s10_decision.cancel.amp1 = s10_amp_q[1];
      s10_decision.cancel.amp2 = s10_amp_q[2];
    end
  end

  // Start tokens ahead of each reading stage. A start token clears its slot's tables when it
  // leaves stage 9, after every earlier window has read them, and windows behind it that read
  // the tables before then see the clear here, so every window sees exactly the tokens before it
  // in the job stream.
  assign stage_valid = {
    s10_valid_q,
    s9_valid_q,
    s8_valid_q,
    s7_valid_q,
    s6_valid_q,
    s5_valid_q,
    s4_valid_q,
    s3_valid_q,
    s2_valid_q,
    s1_valid_q
  };
  assign stage_start = {
    1'b0,
    s9_start_q,
    s8_start_q,
    s7_start_q,
    s6_start_q,
    s5_start_q,
    s4_start_q,
    s3_start_q,
    s2_start_q,
    s1_start_q
  };
  assign stage_slot = {
    s10_slot_q,
    s9_slot_q,
    s8_slot_q,
    s7_slot_q,
    s6_slot_q,
    s5_slot_q,
    s4_slot_q,
    s3_slot_q,
    s2_slot_q,
    s1_slot_q
  };

  // Every token empties its slot's pending set at the same point, and a start token also clears
  // the slot's tables
  assign token_o = s9_valid_q && s9_token_q;
  assign token_start_o = s9_start_q;
  assign token_slot_o = s9_slot_q;

  // Windows measured in full or after a cancel, for the pending state
  assign seen_o = s10_valid_q && s10_seen_q;
  assign seen_slot_o = s10_slot_q;
  assign seen_mask_o = s10_near_q;
  assign seen_parity_o = s10_parity_q;
  assign seen_cancel_o = s10_cancel_q;
  assign seen_source_o = s10_source_q;
  assign seen_lo_o = s10_lo_q;
  assign seen_hi_o = s10_hi_q;

  // Decisions line up with the payload FIFO, which holds every job still in the stages
  logic dec_ready;

  bg_fifo #(
      .T    (decision_t),
      .DEPTH(DEPTH)
  ) u_decision (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s10_valid_q),
      .in_ready_o (dec_ready),
      .in_data_i  (s10_decision),
      .out_valid_o(dec_valid),
      .out_ready_i(pop),
      .out_data_o (dec),
      .count_o    (dec_count),
      .full_o     (dec_full),
      .empty_o    (dec_empty)
  );

  // Occupancy outputs serve the assertions only
  logic unused_fifo;
  assign unused_fifo = ^{
    pay_count,
    pay_full,
    pay_empty,
    pay_high_ready,
    pay_high_valid,
    pay_high_count,
    pay_high_full,
    pay_high_empty,
    dec_count,
    dec_full,
    dec_empty
  };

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) s10_valid_q |-> dec_ready)
  else $error("decision FIFO had no room for a decision");

  a_payload_halves_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pay_high_count == pay_count && pay_high_valid == pay_valid)
  else $error("payload halves out of step");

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

  a_own_limit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s6_valid_q && s6_own_limit_q |-> s6_held_q)
  else $error("held cancel limit outside a held relation");

  for (genvar s = 0; s < Slots; s++) begin : g_held_relation
    a_held_relation_named :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s4_valid_q && s4_relation_held[s] |-> s4_held_q[s4_own_parity[s]][s])
    else $error("held relation with a slot that the window's held set does not name");
  end

  logic s6_source_cleared;

  always_comb begin
    s6_source_cleared = 1'b0;
    for (int k = ClearStage - 2; k <= ClearStage; k++) begin
      if (stage_valid[k] && stage_start[k] && (stage_slot[k] == s6_source)) begin
        s6_source_cleared = 1'b1;
      end
    end
  end

  // The amplitude unit's orders are one fact per pair
  for (genvar s = 0; s < Slots; s++) begin : g_order
    a_order_one_fact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q
                     |-> (ordered_i[s3_slot_q][s] == ordered_i[s][s3_slot_q])
                         && !(louder_i[s3_slot_q][s] && louder_i[s][s3_slot_q])
                         && (!louder_i[s3_slot_q][s] || ordered_i[s3_slot_q][s]))
    else $error("order of a pair read differently from its two slots");
  end

  a_order_not_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_q |-> !ordered_i[s3_slot_q][s3_slot_q])
  else $error("a slot ordered against itself");

  // The clamp marks read with the source's power and amplitude, carried beside the decision
  logic [Stages:7] clamped_q;

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) clamped_q[7] <= s6_clamped_q || s6_amp_clamped;
    if (s7_valid_q) clamped_q[8] <= clamped_q[7];
    if (s8_valid_q) clamped_q[9] <= clamped_q[8];
    if (s9_valid_q) clamped_q[10] <= clamped_q[9];
  end

  a_no_cancel_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s10_valid_q && s10_cancel_q
                   |-> !clamped_q[10])
  else $error("cancel request from a clamped amplitude or power");

  a_interferer_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s6_valid_q && s6_any_q && !s6_multi_q
                   |-> !s6_source_cleared)
  else $error("interferer cleared by a token ahead of its window");
`endif

endmodule

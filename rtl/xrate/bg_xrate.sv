// Cross-rate unit between the scheduler's job queue and the correlator. It keeps the predicted
// pulse intervals and, per group parity, the tracked amplitudes of every slot with the stations
// each amplitude may hold, and decides for each window whether a stronger station of another id
// overlaps it: such a window is blanked, or, with the canceller built and enabled, gets a cancel
// request that the canceller on the correlator's sample feed carries out by subtracting that
// station's reconstructed pulse. With the E channel built, it also passes every predicted interval
// of an enabled slot, with the slot's power, to the nulling unit's gate.
module bg_xrate #(
    parameter  bg_pkg::bg_cfg_t CFG         = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             glb_t       = bg_pkg::bg_glb_t,
    parameter  type             cfgbc_t     = bg_pkg::bg_cfgbc_t,
    parameter  type             xint_t      = bg_pkg::bg_xint_t,
    parameter  type             amp_t       = bg_pkg::bg_amp_t,
    parameter  type             job_t       = bg_pkg::bg_job_t,
    parameter  type             feed_t      = bg_pkg::bg_corr_feed_t,
    parameter  type             gate_t      = bg_pkg::bg_gate_t,
    parameter  int unsigned     FE_DELAY_Q4 = bg_pkg::BG_FE_DELAY_Q4,
    localparam int unsigned     TapPair     = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the guard and the cancel enable of the global settings concern this unit
    input  glb_t                                      glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Config broadcast
    input  logic                                      cfg_valid_i,
    output logic                                      cfg_ready_o,
    input  cfgbc_t                                    cfg_i,
    // Predicted intervals
    input  logic                                      xint_valid_i,
    output logic                                      xint_ready_o,
    input  xint_t                                     xint_i,
    // Tracked amplitudes
    input  logic                                      amp_valid_i,
    output logic                                      amp_ready_o,
    input  amp_t                                      amp_i,
    // Jobs from the scheduler and to the correlator
    input  logic                                      job_valid_i,
    output logic                                      job_ready_o,
    input  job_t                                      job_i,
    output logic                                      job_valid_o,
    input  logic                                      job_ready_i,
    output job_t                                      job_o,
    // Correlator sample feed and cancel taps
    input  logic                                      feed_valid_i,
    input  feed_t                                     feed_i,
    output logic                                      feed_valid_o,
    output feed_t                                     feed_o,
    output logic                                      ctap_bank_o,
    output logic               [bg_pkg::BG_TAP_W-1:0] ctap_addr_o,
    input  bg_pkg::bg_cplx16_t [         TapPair-1:0] ctap_i,
    // Intervals and powers towards the nulling unit
    output gate_t                                     gate_o,
    output logic                                      gate_valid_o
);

  import bg_pkg::*;

  localparam int unsigned Slots = BG_SLOTS;

  // Ready gate, low in reset and in the first cycle after it
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Intervals kept per slot
  localparam int unsigned Keep = 4;
  localparam int unsigned StationW = 8;
  localparam int unsigned CodeW = 16;
  localparam int unsigned RatioSquareW = 16;
  localparam int unsigned GainW = 16;
  localparam int unsigned LimitSquareW = 14;
  localparam int unsigned KeepPtrW = $clog2(Keep);
  localparam int unsigned Parity = 2;

  // Slot settings
  logic [Slots-1:0] en;
  logic [Slots-1:0][StationW-1:0] station;
  logic [Slots-1:0][BG_PULSE_W:0] npulses;
  logic [Slots-1:0][CodeW-1:0] code_a;
  logic [Slots-1:0][CodeW-1:0] code_b;
  logic [Slots-1:0][RatioSquareW-1:0] ratio_square;
  logic [Slots-1:0] allow;
  logic [Slots-1:0][GainW-1:0] gain;
  logic [Slots-1:0][LimitSquareW-1:0] limit_square;
  logic restart;
  logic disable_slot;
  logic [BG_SLOT_W-1:0] event_slot;

  bg_xrate_cfg #(
      .CFG    (CFG),
      .cfgbc_t(cfgbc_t)
  ) u_cfg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alive_i       (alive_q),
      .cfg_valid_i   (cfg_valid_i),
      .cfg_ready_o   (cfg_ready_o),
      .cfg_i         (cfg_i),
      .en_o          (en),
      .station_o     (station),
      .npulses_o     (npulses),
      .code_a_o      (code_a),
      .code_b_o      (code_b),
      .ratio_square_o(ratio_square),
      .allow_o       (allow),
      .gain_o        (gain),
      .limit_square_o(limit_square),
      .restart_o     (restart),
      .disable_o     (disable_slot),
      .event_slot_o  (event_slot)
  );

  // Interval table
  logic [Slots-1:0][Keep-1:0] int_valid;
  logic [Slots-1:0][Keep-1:0] int_code_neg;
  logic [Slots-1:0][Keep-1:0] int_parity;
  logic [Slots-1:0][KeepPtrW-1:0] int_wptr;
  logic [Slots-1:0][Keep-1:0] int_gone;
  logic [Slots-1:0][Keep-1:0][BG_IDX_W-1:0] int_first;
  logic [Slots-1:0][Keep-1:0][BG_IDX_W-1:0] int_last;
  logic [Slots-1:0][Keep-1:0] expire;

  bg_xrate_int #(
      .xint_t(xint_t),
      .KEEP  (Keep)
  ) u_int (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alive_i     (alive_q),
      .xint_valid_i(xint_valid_i),
      .xint_ready_o(xint_ready_o),
      .xint_i      (xint_i),
      .npulses_i   (npulses),
      .code_a_i    (code_a),
      .code_b_i    (code_b),
      .restart_i   (restart),
      .disable_i   (disable_slot),
      .event_slot_i(event_slot),
      .expire_i    (expire),
      .valid_o     (int_valid),
      .code_neg_o  (int_code_neg),
      .parity_o    (int_parity),
      .wptr_o      (int_wptr),
      .gone_o      (int_gone),
      .first_o     (int_first),
      .last_o      (int_last)
  );

  // Amplitude tables
  logic [Slots-1:0][BG_POWER_W-1:0] power;
  logic [Slots-1:0][Parity-1:0][BG_POWER_W-1:0] measured;
  logic [Slots-1:0][Parity-1:0][Slots-1:0] held;
  logic [Slots-1:0][Parity-1:0][BG_POWER_W-1:0] cancelled;
  logic [Slots-1:0][Parity-1:0][BG_SLOT_W-1:0] source;
  logic [Slots-1:0][Parity-1:0] arrived;
  logic [Slots-1:0] latest;
  bg_cplx16_t [Slots-1:0][Parity-1:0][BG_CHANS-1:0] cancel_amp;
  logic token;
  logic token_start;
  logic [BG_SLOT_W-1:0] token_slot;
  logic seen;
  logic [BG_SLOT_W-1:0] seen_slot;
  logic [Slots-1:0] seen_mask;
  logic seen_parity;
  logic seen_cancel;
  logic [BG_SLOT_W-1:0] seen_source;
  logic [BG_IDX_W-1:0] seen_lo;
  logic [BG_IDX_W-1:0] seen_hi;
  logic [Slots-1:0][Parity-1:0] measured_clamped;
  logic [Slots-1:0][Parity-1:0] cancel_clamped;
  logic [Slots-1:0][Slots-1:0] ordered;
  logic [Slots-1:0][Slots-1:0] louder;

  bg_xrate_amp #(
      .CFG  (CFG),
      .amp_t(amp_t)
  ) u_amp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alive_i           (alive_q),
      .amp_valid_i       (amp_valid_i),
      .amp_ready_o       (amp_ready_o),
      .amp_i             (amp_i),
      .gain_i            (gain),
      .token_i           (token),
      .token_start_i     (token_start),
      .token_slot_i      (token_slot),
      .seen_i            (seen),
      .seen_slot_i       (seen_slot),
      .seen_mask_i       (seen_mask),
      .seen_parity_i     (seen_parity),
      .seen_cancel_i     (seen_cancel),
      .seen_source_i     (seen_source),
      .seen_lo_i         (seen_lo),
      .seen_hi_i         (seen_hi),
      .power_o           (power),
      .measured_o        (measured),
      .held_o            (held),
      .cancelled_o       (cancelled),
      .source_o          (source),
      .arrived_o         (arrived),
      .latest_o          (latest),
      .cancel_amp_o      (cancel_amp),
      .measured_clamped_o(measured_clamped),
      .cancel_clamped_o  (cancel_clamped),
      .ordered_o         (ordered),
      .louder_o          (louder)
  );

  // Decision
  bg_xrate_decide #(
      .CFG        (CFG),
      .job_t      (job_t),
      .FE_DELAY_Q4(FE_DELAY_Q4),
      .KEEP       (Keep)
  ) u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alive_i           (alive_q),
      .cancel_en_i       (glb_i.cancel_en),
      .guard_i           (glb_i.xrate_guard),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
      .job_i             (job_i),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .job_o             (job_o),
      .en_i              (en),
      .station_i         (station),
      .ratio_square_i    (ratio_square),
      .allow_i           (allow),
      .limit_square_i    (limit_square),
      .int_valid_i       (int_valid),
      .int_code_neg_i    (int_code_neg),
      .int_parity_i      (int_parity),
      .int_wptr_i        (int_wptr),
      .int_gone_i        (int_gone),
      .int_first_i       (int_first),
      .int_last_i        (int_last),
      .expire_o          (expire),
      .measured_i        (measured),
      .held_i            (held),
      .cancelled_i       (cancelled),
      .source_i          (source),
      .arrived_i         (arrived),
      .latest_i          (latest),
      .cancel_amp_i      (cancel_amp),
      .measured_clamped_i(measured_clamped),
      .cancel_clamped_i  (cancel_clamped),
      .ordered_i         (ordered),
      .louder_i          (louder),
      .token_o           (token),
      .token_start_o     (token_start),
      .token_slot_o      (token_slot),
      .seen_o            (seen),
      .seen_slot_o       (seen_slot),
      .seen_mask_o       (seen_mask),
      .seen_parity_o     (seen_parity),
      .seen_cancel_o     (seen_cancel),
      .seen_source_o     (seen_source),
      .seen_lo_o         (seen_lo),
      .seen_hi_o         (seen_hi)
  );

  // Canceller, or a wire when it is not built
  if (CFG.cancel_en) begin : g_cancel
    bg_xrate_cancel #(
        .feed_t(feed_t)
    ) u_cancel (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .feed_valid_i(feed_valid_i),
        .feed_i      (feed_i),
        .feed_valid_o(feed_valid_o),
        .feed_o      (feed_o),
        .ctap_bank_o (ctap_bank_o),
        .ctap_addr_o (ctap_addr_o),
        .ctap_i      (ctap_i)
    );
  end else begin : g_wire
    logic unused_ctap;
    assign unused_ctap = ^ctap_i;
    assign feed_valid_o = feed_valid_i;
    assign feed_o = feed_i;
    assign ctap_bank_o = 1'b0;
    assign ctap_addr_o = '0;
  end

  // Gate stream: the interval as it arrives, with EN and P of its slot in the handshake cycle
  if (CFG.e_en) begin : g_gate
    logic xint_take;

    assign xint_take = xint_valid_i && xint_ready_o;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gate_valid_o <= 1'b0;
      end else begin
        gate_valid_o <= xint_take && en[xint_i.slot];
      end
    end

    always_ff @(posedge clk_i) begin
      if (xint_take) begin
        gate_o.slot  <= xint_i.slot;
        gate_o.first <= xint_i.first;
        gate_o.last  <= xint_i.last;
        gate_o.power <= power[xint_i.slot];
      end
    end
  end else begin : g_no_gate
    logic unused_power;
    assign unused_power = ^power;
    assign gate_o = '0;
    assign gate_valid_o = 1'b0;
  end

`ifndef SYNTHESIS
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cfg_ready_o && !xint_ready_o && !amp_ready_o
                   && !job_ready_o && !job_valid_o)
  else $error("ready or valid output during reset");

  a_xint_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xint_valid_i && !xint_ready_o |=> xint_valid_i && $stable(
      xint_i
  ))
  else $error("waiting predicted interval was dropped or changed");

  a_amp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amp_valid_i && !amp_ready_o |=> amp_valid_i && $stable(
      amp_i
  ))
  else $error("waiting amplitude was dropped or changed");

  a_no_gate_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !gate_valid_o)
  else $error("gate valid during reset");

  a_gate_follows_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_valid_o |-> $past(
      xint_valid_i && xint_ready_o
  ) && gate_o.slot == $past(
      xint_i.slot
  ))
  else $error("gate beat without an interval in the cycle before");
`endif

endmodule

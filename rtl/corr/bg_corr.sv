// Correlator: 16 complex MAC lanes shared between tracking windows (DELAY mode, 16 delay points
// of both loops per window, and of the E channel when it is built) and acquisition chunks (SUM16,
// SUM8 and SUM4 tap sums). Windows are fed from a 256-entry ring of 250 kHz samples through the
// canceller hook, with coefficients from a per-window copy of the slot's template. Tracking has
// priority, and acquisition yields between chunks.
module bg_corr #(
    parameter  bg_pkg::bg_cfg_t CFG       = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             bb_t      = bg_pkg::bg_bb_t,
    parameter  type             job_t     = bg_pkg::bg_job_t,
    parameter  type             rsp_t     = bg_pkg::bg_corr_rsp_t,
    parameter  type             tpl_req_t = bg_pkg::bg_tpl_req_t,
    parameter  type             tpl_rsp_t = bg_pkg::bg_tpl_rsp_t,
    parameter  type             acq_req_t = bg_pkg::bg_acq_req_t,
    parameter  type             acq_smp_t = bg_pkg::bg_acq_smp_t,
    parameter  type             acq_rsp_t = bg_pkg::bg_acq_rsp_t,
    parameter  type             feed_t    = bg_pkg::bg_corr_feed_t,
    parameter  type             err_t     = bg_pkg::bg_err_t,
    localparam int unsigned     TapPair   = 2,
    localparam int unsigned     BeatSums  = 4,
    localparam int unsigned     SumCountW = 3,
    localparam int unsigned     OutBanks  = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Baseband samples
    input  bb_t                                       bb_i,
    input  logic                                      bb_valid_i,
    output logic                                      bb_ready_o,
    // Tracking jobs and results
    input  job_t                                      job_i,
    input  logic                                      job_valid_i,
    output logic                                      job_ready_o,
    output rsp_t                                      rsp_o,
    output logic                                      rsp_valid_o,
    input  logic                                      rsp_ready_i,
    // Template host port
    input  tpl_req_t                                  tpl_req_i,
    input  logic                                      tpl_req_valid_i,
    output logic                                      tpl_req_ready_o,
    output tpl_rsp_t                                  tpl_rsp_o,
    output logic                                      tpl_rsp_valid_o,
    // Acquisition
    input  acq_req_t                                  acq_req_i,
    input  logic                                      acq_req_valid_i,
    output logic                                      acq_req_ready_o,
    input  acq_smp_t                                  acq_smp_i,
    input  logic                                      acq_smp_valid_i,
    output logic                                      acq_smp_ready_o,
    output acq_rsp_t                                  acq_rsp_o,
    output logic                                      acq_rsp_valid_o,
    input  logic                                      acq_rsp_ready_i,
    // Canceller hook
    output feed_t                                     feed_o,
    output logic                                      feed_valid_o,
    input  feed_t                                     feed_i,
    input  logic                                      feed_valid_i,
    input  logic                                      ctap_bank_i,
    input  logic               [bg_pkg::BG_TAP_W-1:0] ctap_addr_i,
    output bg_pkg::bg_cplx16_t [         TapPair-1:0] ctap_o,
    // Errors
    output err_t                                      err_o
);

  import bg_pkg::*;

  localparam int unsigned FirstMacIndex = BG_POINTS - 1;
  localparam logic [BG_CHAN_W-1:0] LastChan = CFG.e_en ? BG_CHAN_W'(BG_CHANS - 1)
                                                      : BG_CHAN_W'(BG_LOOPS - 1);

  // Ready gate, low in reset and in the first cycle after it
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign bb_ready_o = alive_q;

  // Template RAM and loader
  logic ld_valid;
  logic ld_ready;
  logic [BG_SLOT_W-1:0] ld_slot;
  logic [BG_TAP_W:0] ld_ntaps;
  logic ld_neg;
  logic ld_cancel;
  logic [BG_SLOT_W-1:0] ld_cslot;
  logic ld_bank;
  logic ld_done;
  logic feed_rel_valid;
  logic feed_rel_bank;
  logic back_rel_valid;
  logic back_rel_bank;
  logic cf_re;
  logic cf_bank;
  logic [BG_TAP_W-1:0] cf_tap;
  bg_cplx16_t cf;

  bg_corr_tpl #(
      .CFG      (CFG),
      .tpl_req_t(tpl_req_t),
      .tpl_rsp_t(tpl_rsp_t)
  ) u_tpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alive_i        (alive_q),
      .tpl_req_i      (tpl_req_i),
      .tpl_req_valid_i(tpl_req_valid_i),
      .tpl_req_ready_o(tpl_req_ready_o),
      .tpl_rsp_o      (tpl_rsp_o),
      .tpl_rsp_valid_o(tpl_rsp_valid_o),
      .ld_valid_i     (ld_valid),
      .ld_ready_o     (ld_ready),
      .ld_slot_i      (ld_slot),
      .ld_ntaps_i     (ld_ntaps),
      .ld_neg_i       (ld_neg),
      .ld_cancel_i    (ld_cancel),
      .ld_cslot_i     (ld_cslot),
      .ld_bank_o      (ld_bank),
      .ld_done_o      (ld_done),
      .rel_a_valid_i  (back_rel_valid),
      .rel_a_bank_i   (back_rel_bank),
      .rel_b_valid_i  (feed_rel_valid),
      .rel_b_bank_i   (feed_rel_bank),
      .cf_re_i        (cf_re),
      .cf_bank_i      (cf_bank),
      .cf_tap_i       (cf_tap),
      .cf_o           (cf),
      .ctap_bank_i    (ctap_bank_i),
      .ctap_addr_i    (ctap_addr_i),
      .ctap_o         (ctap_o)
  );

  // Ring and window sequencer
  logic desc_valid;
  logic desc_ready;
  job_t desc_job;
  bg_res_e desc_res;
  logic desc_bank;
  logic [OutBanks-1:0] obank_free;
  feed_t feed_out;
  logic feed_out_valid;
  logic track_done;
  logic acq_active;
  logic acq_allow;
  logic track_ready;

  bg_corr_feed #(
      .CFG   (CFG),
      .bb_t  (bb_t),
      .job_t (job_t),
      .feed_t(feed_t),
      .err_t (err_t)
  ) u_feed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alive_i      (alive_q),
      .bb_i         (bb_i),
      .bb_valid_i   (bb_valid_i),
      .job_i        (job_i),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .ld_valid_o   (ld_valid),
      .ld_ready_i   (ld_ready),
      .ld_slot_o    (ld_slot),
      .ld_ntaps_o   (ld_ntaps),
      .ld_neg_o     (ld_neg),
      .ld_cancel_o  (ld_cancel),
      .ld_cslot_o   (ld_cslot),
      .ld_bank_i    (ld_bank),
      .ld_done_i    (ld_done),
      .rel_valid_o  (feed_rel_valid),
      .rel_bank_o   (feed_rel_bank),
      .desc_valid_o (desc_valid),
      .desc_ready_i (desc_ready),
      .desc_job_o   (desc_job),
      .desc_res_o   (desc_res),
      .desc_bank_o  (desc_bank),
      .obank_free_i (obank_free),
      .feed_o       (feed_out),
      .feed_valid_o (feed_out_valid),
      .done_i       (track_done),
      .acq_active_i (acq_active),
      .acq_allow_o  (acq_allow),
      .track_ready_o(track_ready),
      .err_o        (err_o)
  );

  // Canceller hook, a wire inside the unit when the canceller is not built
  feed_t back;
  logic  back_valid;

  if (CFG.cancel_en) begin : g_hook
    assign feed_o = feed_out;
    assign feed_valid_o = feed_out_valid;
    assign back = feed_i;
    assign back_valid = feed_valid_i;
  end else begin : g_no_hook
    logic unused_feed;
    assign unused_feed = ^{feed_i, feed_valid_i};
    assign feed_o = '0;
    assign feed_valid_o = 1'b0;
    assign back = feed_out;
    assign back_valid = feed_out_valid;
  end

  // Returned beat to datapath operation
  logic back_mark;
  logic back_last;
  logic back_obank;
  logic back_mac;
  logic back_final;

  assign back_mark = back.tag[3];
  assign back_last = back.tag[2];
  assign back_obank = back.tag[1];
  assign back_mac = !back_mark && (back.index >= 7'(FirstMacIndex));
  assign back_final = back_last && (back.chan == LastChan);
  assign track_done = back_valid && (back_mark || back_final);
  assign back_rel_valid = back_valid && !back_mark && back_final;
  assign back_rel_bank = back.bank;

  // The cancel request only matters to the canceller
  logic unused_back;
  assign unused_back = ^{back.cancel, back.tag[0]};

  // Acquisition sequencer
  logic acq_op_valid;
  bg_acq_mode_e acq_op_mode;
  bg_cplx16_t [BeatSums-1:0] acq_op_smp;
  logic acq_op_push;
  logic acq_op_sum;
  logic acq_op_last;
  logic coef_load;
  bg_cplx16_t [BG_LANES-1:0] coef;
  logic sum_valid;
  bg_cplx40_t [BeatSums-1:0] sum;
  logic [SumCountW-1:0] sum_count;
  logic sum_last;

  bg_corr_acq #(
      .acq_req_t(acq_req_t),
      .acq_smp_t(acq_smp_t),
      .acq_rsp_t(acq_rsp_t)
  ) u_acq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alive_i        (alive_q),
      .acq_req_i      (acq_req_i),
      .acq_req_valid_i(acq_req_valid_i),
      .acq_req_ready_o(acq_req_ready_o),
      .acq_smp_i      (acq_smp_i),
      .acq_smp_valid_i(acq_smp_valid_i),
      .acq_smp_ready_o(acq_smp_ready_o),
      .acq_rsp_o      (acq_rsp_o),
      .acq_rsp_valid_o(acq_rsp_valid_o),
      .acq_rsp_ready_i(acq_rsp_ready_i),
      .allow_i        (acq_allow),
      .active_o       (acq_active),
      .op_valid_o     (acq_op_valid),
      .op_mode_o      (acq_op_mode),
      .op_smp_o       (acq_op_smp),
      .op_push_o      (acq_op_push),
      .op_sum_o       (acq_op_sum),
      .op_last_o      (acq_op_last),
      .coef_load_o    (coef_load),
      .coef_o         (coef),
      .sum_valid_i    (sum_valid),
      .sum_i          (sum),
      .sum_count_i    (sum_count),
      .sum_last_i     (sum_last)
  );

  // Datapath input: a returned tracking beat or an acquisition operation, never both
  logic op_valid;
  logic op_delay;
  bg_acq_mode_e op_mode;
  bg_cplx16_t [BeatSums-1:0] op_smp;
  logic op_push;

  always_comb begin
    op_valid = back_valid || acq_op_valid;
    op_delay = back_valid;
    op_mode  = back_valid ? BG_ACQ_SUM16 : acq_op_mode;
    op_push  = back_valid ? !back_mark : acq_op_push;
    op_smp   = acq_op_smp;
    if (back_valid) op_smp[0] = back.s;
  end

  logic dump_valid;
  logic [BG_CHAN_W-1:0] dump_chan;
  logic dump_bank;
  bg_cplx40_t [BG_LANES-1:0] dump_acc;
  logic engine_done;

  bg_corr_engine u_engine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (op_valid),
      .in_delay_i  (op_delay),
      .in_mode_i   (op_mode),
      .in_smp_i    (op_smp),
      .in_push_i   (op_push),
      .in_mac_i    (back_valid && back_mac),
      .in_first_i  (back.index == 7'(FirstMacIndex)),
      .in_dump_i   (!back_mark && back_last),
      .in_chan_i   (back.chan),
      .in_obank_i  (back_obank),
      .in_done_i   (back_mark || back_final),
      .in_tbank_i  (back.bank),
      .in_tap_i    (BG_TAP_W'(back.index - 7'(FirstMacIndex))),
      .in_sum_i    (acq_op_sum),
      .in_last_i   (acq_op_last),
      .cf_re_o     (cf_re),
      .cf_bank_o   (cf_bank),
      .cf_tap_o    (cf_tap),
      .cf_i        (cf),
      .coef_load_i (coef_load),
      .coef_i      (coef),
      .dump_valid_o(dump_valid),
      .dump_chan_o (dump_chan),
      .dump_bank_o (dump_bank),
      .dump_acc_o  (dump_acc),
      .done_o      (engine_done),
      .acq_valid_o (sum_valid),
      .acq_sum_o   (sum),
      .acq_count_o (sum_count),
      .acq_last_o  (sum_last)
  );

  // Result buffer
  bg_corr_out #(
      .CFG  (CFG),
      .job_t(job_t),
      .rsp_t(rsp_t)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_job_i  (desc_job),
      .desc_res_i  (desc_res),
      .desc_bank_i (desc_bank),
      .obank_free_o(obank_free),
      .dump_valid_i(dump_valid),
      .dump_chan_i (dump_chan),
      .dump_bank_i (dump_bank),
      .dump_acc_i  (dump_acc),
      .done_i      (engine_done),
      .rsp_o       (rsp_o),
      .rsp_valid_o (rsp_valid_o),
      .rsp_ready_i (rsp_ready_i)
  );

`ifndef SYNTHESIS
  // Assertions
  a_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(back_valid && acq_op_valid))
  else $error("bg_corr: tracking beat and acquisition operation collide");
  a_acq_yields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_ready |-> !acq_op_valid || acq_active)
  else $error("bg_corr: acquisition started while tracking was ready");
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !job_ready_o && !bb_ready_o && !rsp_valid_o
                                              && !tpl_req_ready_o && !acq_req_ready_o)
  else $error("bg_corr: handshake during reset");
  a_beat_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      back_valid && !back_mark |-> back.index <= 7'(BG_TAPS + FirstMacIndex - 1))
  else $error("bg_corr: returned beat index out of range");
  a_beat_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      back_valid && !back_mark |-> back.chan <= LastChan)
  else $error("bg_corr: returned beat channel out of range");
`endif

endmodule

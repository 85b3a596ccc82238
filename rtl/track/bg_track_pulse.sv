// Pulse path of the tracking unit. Each correlator beat is scaled, rotated by the channel's notch
// phasor and the pulse's carrier alignment, weighted, combined over the channels and added into the
// slot's group accumulator, all in a pipeline that takes one beat per cycle and stalls as a whole
// only when the PPM buffer is full. The notch phasors and the weight set are chosen per slot at the
// group's first window and used for the whole group; a first window that needs adaptive weights
// waits at the input until the weight engine has them. Point 8 of each accumulated pulse also
// updates the slot's statistics and signature, and the beat that ends a group leaves the pipeline
// as a job for the group engine.
module bg_track_pulse #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type rsp_t = bg_pkg::bg_corr_rsp_t,
    parameter type ppm_t = bg_pkg::bg_ppm_req_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned ACC_ADDR_W = SLOT_W + bg_pkg::BG_POINT_W,
    parameter int unsigned CHANS = 2,
    parameter int unsigned STAT_W = 172,
    parameter int unsigned GW_W = 108
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Correlator results
    input  rsp_t                              rsp_i,
    input  logic                              rsp_valid_i,
    output logic                              rsp_ready_o,
    // Slot settings and rotations
    input  logic             [     SLOTS-1:0] data_accum_i,
    input  logic             [           3:0] spacing_mod_i  [SLOTS],
    output logic                              weight_re_o,
    output logic             [    SLOT_W-1:0] weight_raddr_o,
    output logic                              weight_free_o,
    input  logic             [          31:0] weight0_i,
    input  logic             [          31:0] weight1_i,
    input  logic             [          31:0] weight2_i,
    input  bg_pkg::bg_uwgt_t [           2:0] uwgt_i,
    output logic                              phase_re_o,
    output logic             [    SLOT_W-1:0] phase_raddr_o,
    input  logic             [          31:0] phase_i,
    input  bg_pkg::bg_time_t                  ts_i,
    input  logic signed      [          15:0] rot_re_i       [CHANS],
    input  logic signed      [          15:0] rot_im_i       [CHANS],
    // Notch phasors and delays latched per slot
    output logic                              notch_we_o,
    output logic             [    SLOT_W-1:0] notch_slot_o,
    output logic                              rot_re_o,
    output logic             [    SLOT_W-1:0] rot_raddr_o,
    input  logic             [  CHANS*32-1:0] rot_rdata_i,
    // Adaptive weights of the group's first window
    input  logic             [     SLOTS-1:0] null_en_i,
    input  logic                              mat_ident_i,
    output logic                              wgt_req_o,
    input  logic                              wgt_done_i,
    input  logic                              wgt_adaptive_i,
    input  logic                              wgt_fallback_i,
    input  logic                              wgt_switch_i,
    output logic                              first_take_o,
    output logic                              first_need_o,
    output logic             [     SLOTS-1:0] start_o,
    output logic             [     SLOTS-1:0] adaptive_o,
    output logic             [     SLOTS-1:0] fallback_o,
    output logic             [     SLOTS-1:0] switch_o,
    output logic                              gw_we_o,
    output logic             [    SLOT_W-1:0] gw_waddr_o,
    output logic             [      GW_W-1:0] gw_wdata_o,
    // Token handoff and group interlock
    output logic                              token_valid_o,
    input  logic                              token_busy_i,
    input  logic             [     SLOTS-1:0] pending_i,
    output logic                              close_valid_o,
    output logic             [    SLOT_W-1:0] close_slot_o,
    // Accumulator memory
    output logic                              acc_re_o,
    output logic             [ACC_ADDR_W-1:0] acc_raddr_o,
    input  logic             [          63:0] acc_rdata_i,
    output logic                              acc_we_o,
    output logic             [ACC_ADDR_W-1:0] acc_waddr_o,
    output logic             [          63:0] acc_wdata_o,
    // Statistics memory
    output logic                              stat_re_o,
    output logic             [    SLOT_W-1:0] stat_raddr_o,
    input  logic             [    STAT_W-1:0] stat_rdata_i,
    output logic                              stat_we_o,
    output logic             [    SLOT_W-1:0] stat_waddr_o,
    output logic             [    STAT_W-1:0] stat_wdata_o,
    // Closed group
    output logic                              job_valid_o,
    output logic             [    SLOT_W-1:0] job_slot_o,
    output logic             [           4:0] job_measured_o,
    output logic             [           4:0] job_blanked_o,
    output logic             [           4:0] job_lost_o,
    output logic                              job_cancelled_o,
    output logic             [          31:0] job_sub_o,
    // Data pulses
    output ppm_t                              ppm_o,
    output logic                              ppm_valid_o,
    input  logic                              ppm_ready_i
);

  import bg_pkg::*;

  localparam int unsigned Stages = 13;
  localparam int unsigned CntW = 5;
  localparam int unsigned SumW = 28;
  localparam int unsigned SigSumW = 30;
  localparam int unsigned QW = 60;
  localparam int unsigned YW = 28;
  localparam int unsigned Parts = 2 * CHANS;
  localparam bit Signature = (CHANS > 2);
  localparam int unsigned SigParts = 2 * BG_CHANS;
  localparam int unsigned SigW = Signature ? SigParts * SigSumW : 0;
  localparam int unsigned WaitMax = 200;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [BG_POINT_W-1:0] point;
    logic                  accum;
    logic                  data;
    logic                  stat;
    logic                  ends;
    logic                  fresh;
    logic                  first;
    logic                  adaptive;
    logic                  parity;
    logic [BG_PULSE_W-1:0] pulse;
    logic [3:0]            spacing_mod;
    logic [BG_SEQ_W-1:0]   seq;
    logic [BG_FRAC_W-1:0]  sub;
  } meta_t;

  // Pipeline control
  logic               live_q;
  logic               advance;
  logic               accept;
  logic               is_token;
  logic  [SLOT_W-1:0] in_slot;
  logic               in_open;
  logic               in_accum;
  logic               in_ends;
  logic               in_first;
  logic               in_adaptive;
  logic               need_wgt;
  logic               wgt_wait;
  logic               ppm_full;
  logic  [  Stages:1] valid_q;
  meta_t              meta_q         [1:Stages];

  // Per-slot group state
  logic  [ SLOTS-1:0] open_q;
  logic  [ SLOTS-1:0] fresh_q;
  logic  [ SLOTS-1:0] first_q;
  logic  [ SLOTS-1:0] cancelled_q;
  logic  [ SLOTS-1:0] start_q;
  logic  [ SLOTS-1:0] adaptive_q;
  logic  [ SLOTS-1:0] fallback_q;
  logic  [ SLOTS-1:0] switch_q;
  logic  [  CntW-1:0] measured_q     [   SLOTS];
  logic  [  CntW-1:0] blanked_q      [   SLOTS];
  logic  [  CntW-1:0] lost_q         [   SLOTS];

  // Weights of the waiting first window
  logic               wgt_got_q;
  logic               wgt_adaptive_q;
  logic               wgt_fallback_q;
  logic               wgt_switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Input classification
  assign in_slot  = rsp_i.job.slot;
  assign is_token = (rsp_i.res == BG_RES_TOKEN);
  assign in_open  = open_q[in_slot];
  assign in_first = !is_token && in_open && first_q[in_slot];
  assign in_accum = (rsp_i.res == BG_RES_OK) && (!rsp_i.job.data || data_accum_i[in_slot]);
  assign in_ends  = !is_token && rsp_i.job.last && rsp_i.last;

  // A first window of a slot with NULL set and a matrix that is not the identity waits for the
  // weight engine; every other beat passes at once. Once the engine has started, the beat keeps
  // waiting for it even if a broadcast or a publication changes NULL or the choice meanwhile.
  logic wgt_started_q;

  assign need_wgt = Signature && rsp_valid_i && in_first &&
      (wgt_started_q || (null_en_i[in_slot] && !mat_ident_i));
  assign wgt_wait = need_wgt && !wgt_got_q;
  assign wgt_req_o = wgt_wait;
  assign in_adaptive = in_first ? (need_wgt && wgt_adaptive_q) : adaptive_q[in_slot];

  assign rsp_ready_o = live_q && advance && !token_busy_i && !wgt_wait &&
      !(rsp_valid_i && is_token && pending_i[in_slot]);
  assign accept = rsp_valid_i && rsp_ready_o;
  assign token_valid_o = accept && is_token;
  assign close_valid_o = accept && in_open && in_ends;
  assign close_slot_o = in_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wgt_got_q      <= 1'b0;
      wgt_started_q  <= 1'b0;
      wgt_adaptive_q <= 1'b0;
      wgt_fallback_q <= 1'b0;
      wgt_switch_q   <= 1'b0;
    end else if (accept) begin
      wgt_got_q     <= 1'b0;
      wgt_started_q <= 1'b0;
    end else if (wgt_done_i) begin
      wgt_got_q      <= 1'b1;
      wgt_adaptive_q <= wgt_adaptive_i;
      wgt_fallback_q <= wgt_fallback_i;
      wgt_switch_q   <= wgt_switch_i;
    end else if (wgt_req_o) begin
      wgt_started_q <= 1'b1;
    end
  end

  // The group's first window latches the published notch set and the weight choice for its slot
  assign notch_we_o = accept && in_first;
  assign notch_slot_o = in_slot;
  assign rot_re_o = accept && !is_token && (rsp_i.point == '0);
  assign rot_raddr_o = in_slot;
  assign first_take_o = notch_we_o;
  assign first_need_o = need_wgt;
  assign start_o = start_q;
  assign adaptive_o = adaptive_q;
  assign fallback_o = fallback_q;
  assign switch_o = switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      fresh_q     <= '0;
      first_q     <= '0;
      cancelled_q <= '0;
      start_q     <= '0;
      adaptive_q  <= '0;
      fallback_q  <= '0;
      switch_q    <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        measured_q[s] <= '0;
        blanked_q[s]  <= '0;
        lost_q[s]     <= '0;
      end
    end else if (accept) begin
      if (is_token) begin
        open_q[in_slot]      <= 1'b1;
        fresh_q[in_slot]     <= 1'b1;
        first_q[in_slot]     <= 1'b1;
        cancelled_q[in_slot] <= 1'b0;
        start_q[in_slot]     <= rsp_i.job.start;
        adaptive_q[in_slot]  <= 1'b0;
        fallback_q[in_slot]  <= 1'b0;
        switch_q[in_slot]    <= 1'b0;
        measured_q[in_slot]  <= '0;
        blanked_q[in_slot]   <= '0;
        lost_q[in_slot]      <= '0;
      end else if (in_open) begin
        first_q[in_slot] <= 1'b0;
        if (first_q[in_slot]) begin
          adaptive_q[in_slot] <= need_wgt && wgt_adaptive_q;
          fallback_q[in_slot] <= need_wgt && wgt_fallback_q;
          switch_q[in_slot]   <= need_wgt && wgt_switch_q;
        end
        if (rsp_i.res == BG_RES_BLANK) begin
          blanked_q[in_slot] <= blanked_q[in_slot] + 1'b1;
        end
        if (rsp_i.res == BG_RES_LOST) begin
          lost_q[in_slot] <= lost_q[in_slot] + 1'b1;
        end
        if (rsp_i.res == BG_RES_OK && rsp_i.job.cancel.en) begin
          cancelled_q[in_slot] <= 1'b1;
        end
        if (in_accum && rsp_i.last) begin
          measured_q[in_slot] <= measured_q[in_slot] + 1'b1;
          fresh_q[in_slot]    <= 1'b0;
        end
        if (in_ends) begin
          open_q[in_slot] <= 1'b0;
        end
      end
    end
  end

  // Stage 1: input register
  logic signed [BG_ACC_W-1:0] c_s1     [Parts];
  logic signed [        15:0] rot_s1   [Parts];
  logic signed [        15:0] rot_win_q[Parts];
  logic signed [        15:0] rot_held [Parts];
  logic signed [        15:0] rot_cur  [Parts];
  logic signed [BG_ACC_W-1:0] c_in     [Parts];

  assign c_in[0] = rsp_i.c0.re;
  assign c_in[1] = rsp_i.c0.im;
  assign c_in[2] = rsp_i.c1.re;
  assign c_in[3] = rsp_i.c1.im;
  if (CHANS > 2) begin : g_c2_in
    assign c_in[4] = rsp_i.c2.re;
    assign c_in[5] = rsp_i.c2.im;
  end else begin : g_no_c2_in
    logic unused_c2;
    assign unused_c2 = ^{rsp_i.c2, weight2_i, uwgt_i, null_en_i, mat_ident_i, wgt_done_i,
                         wgt_adaptive_i, wgt_fallback_i, wgt_switch_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], accept && !is_token && in_open};
    end
  end

  assign weight_re_o    = accept;
  assign weight_raddr_o = in_slot;
  // Another read may use the port when no beat is taken and stage 1 moves on, so the word read for
  // the beat in stage 1 is no longer needed
  assign weight_free_o  = advance && !accept;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_q[1].slot        <= in_slot;
      meta_q[1].point       <= rsp_i.point;
      meta_q[1].accum       <= in_accum && (rsp_i.res == BG_RES_OK);
      meta_q[1].data        <= (rsp_i.res == BG_RES_OK) && rsp_i.job.data && CFG.ppm_en;
      meta_q[1].stat        <= in_accum && (rsp_i.point == BG_POINT_W'(8));
      meta_q[1].ends        <= in_ends;
      meta_q[1].fresh       <= fresh_q[in_slot];
      meta_q[1].first       <= first_q[in_slot];
      meta_q[1].adaptive    <= in_adaptive;
      meta_q[1].parity      <= rsp_i.job.parity;
      meta_q[1].pulse       <= rsp_i.job.pulse;
      meta_q[1].spacing_mod <= spacing_mod_i[in_slot];
      meta_q[1].seq         <= rsp_i.job.seq;
      meta_q[1].sub         <= rsp_i.job.sub;
      for (int l = 0; l < CHANS; l++) begin
        c_s1[2*l]     <= c_in[2*l];
        c_s1[2*l+1]   <= c_in[2*l+1];
        rot_s1[2*l]   <= rot_re_i[l];
        rot_s1[2*l+1] <= rot_im_i[l];
      end
      for (int k = 2; k <= Stages; k++) begin
        meta_q[k] <= meta_q[k-1];
      end
    end
  end

  // A window's phasors: the published set for the group's first window, the slot's latched set
  // for the others, chosen at point 0 and kept for the window's other points
  for (genvar i = 0; i < Parts; i++) begin : g_rot_held
    assign rot_held[i] = rot_rdata_i[16*(Parts-1-i)+:16];
  end

  always_comb begin
    if (meta_q[1].point != '0) begin
      rot_cur = rot_win_q;
    end else if (meta_q[1].first) begin
      rot_cur = rot_s1;
    end else begin
      rot_cur = rot_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[1] && meta_q[1].point == '0) begin
      rot_win_q <= rot_cur;
    end
  end

  // Weight set of the beat: the programmed weights sign-extended to Q3.15 or the adaptive ones
  logic signed [BG_UWGT_W-1:0] w_sel[Parts];

  always_comb begin
    w_sel[0] = BG_UWGT_W'($signed(weight0_i[15:0]));
    w_sel[1] = BG_UWGT_W'($signed(weight0_i[31:16]));
    w_sel[2] = BG_UWGT_W'($signed(weight1_i[15:0]));
    w_sel[3] = BG_UWGT_W'($signed(weight1_i[31:16]));
    if (CHANS > 2) begin
      w_sel[CHANS*2-2] = BG_UWGT_W'($signed(weight2_i[15:0]));
      w_sel[CHANS*2-1] = BG_UWGT_W'($signed(weight2_i[31:16]));
      if (meta_q[1].adaptive) begin
        for (int l = 0; l < CHANS; l++) begin
          w_sel[2*l]   = uwgt_i[l].re;
          w_sel[2*l+1] = uwgt_i[l].im;
        end
      end
    end
  end

  // The group's weight set goes to the weight status once, at its first window
  assign gw_we_o    = advance && valid_q[1] && meta_q[1].first;
  assign gw_waddr_o = meta_q[1].slot;

  always_comb begin
    gw_wdata_o = '0;
    for (int l = 0; l < CHANS; l++) begin
      gw_wdata_o[2*BG_UWGT_W*(2-l)+BG_UWGT_W+:BG_UWGT_W] = w_sel[2*l];
      gw_wdata_o[2*BG_UWGT_W*(2-l)+:BG_UWGT_W]           = w_sel[2*l+1];
    end
  end

  // Stages 2 to 10: the combining datapath
  localparam int unsigned BW = 27;
  logic signed [YW-1:0] y_s10   [       2];
  logic signed [  23:0] point8_q[   Parts];
  logic signed [BW-1:0] sig_b_q [SigParts];

  bg_track_combine #(
      .CHANS(CHANS)
  ) u_combine (
      .clk_i        (clk_i),
      .advance_i    (advance),
      .c_i          (c_s1),
      .rot_i        (rot_cur),
      .w_i          (w_sel),
      .pulse_i      (meta_q[1].pulse),
      .spacing_mod_i(meta_q[1].spacing_mod),
      .point8_take_i(valid_q[1] && meta_q[1].stat),
      .sig_take_i   (valid_q[6] && meta_q[6].stat),
      .y_o          (y_s10),
      .point8_o     (point8_q),
      .sig_b_o      (sig_b_q)
  );

  // Accumulator read for the beat entering stage 10
  logic        acc_first_q;
  logic [63:0] acc_hold_q;
  logic [63:0] acc_old;

  assign acc_re_o    = advance && valid_q[9] && meta_q[9].accum;
  assign acc_raddr_o = {meta_q[9].slot, meta_q[9].point};
  assign acc_old     = acc_first_q ? acc_rdata_i : acc_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_first_q <= 1'b0;
    end else begin
      acc_first_q <= acc_re_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_first_q) begin
      acc_hold_q <= acc_rdata_i;
    end
  end

  // PPM beat from stage 10
  assign phase_re_o    = advance && valid_q[9];
  assign phase_raddr_o = meta_q[9].slot;

  ppm_t ppm_beat;
  logic ppm_push;

  always_comb begin
    ppm_beat           = '0;
    ppm_beat.slot      = meta_q[10].slot;
    ppm_beat.seq       = meta_q[10].seq;
    ppm_beat.parity    = meta_q[10].parity;
    ppm_beat.ts        = ts_i;
    ppm_beat.pulse     = meta_q[10].pulse;
    ppm_beat.sub       = meta_q[10].sub;
    ppm_beat.ref_phase = phase_i;
    ppm_beat.point     = meta_q[10].point;
    ppm_beat.last      = (meta_q[10].point == '1);
    ppm_beat.c.re      = 32'(y_s10[0]);
    ppm_beat.c.im      = 32'(y_s10[1]);
  end

  assign ppm_push = valid_q[10] && meta_q[10].data && !ppm_full;
  assign advance  = !(valid_q[10] && meta_q[10].data && ppm_full);

  if (CFG.ppm_en) begin : g_ppm
    logic ppm_in_ready;
    logic unused_ppm;
    logic [2:0] ppm_count;
    logic ppm_empty;
    assign unused_ppm = ^{ppm_in_ready, ppm_count, ppm_empty};
    bg_fifo #(
        .T    (ppm_t),
        .DEPTH(4)
    ) u_ppm_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ppm_push),
        .in_ready_o (ppm_in_ready),
        .in_data_i  (ppm_beat),
        .out_valid_o(ppm_valid_o),
        .out_ready_i(ppm_ready_i),
        .out_data_o (ppm_o),
        .count_o    (ppm_count),
        .full_o     (ppm_full),
        .empty_o    (ppm_empty)
    );
  end else begin : g_no_ppm
    // Data pulses end here when the demodulator is left out
    logic unused_ppm;
    assign unused_ppm  = ^{ppm_beat, ppm_push, ppm_ready_i};
    assign ppm_full    = 1'b0;
    assign ppm_valid_o = 1'b0;
    assign ppm_o       = '0;
  end

  // Stage 11: accumulator sum and partial squares
  // Squares split y at bit 13: hh, hl, ll per component
  logic signed [BG_GRP_W-1:0] sum_s11    [2];
  logic signed [        29:0] sq_hh_s11  [2];
  logic signed [        28:0] sq_hl_s11  [2];
  logic signed [        27:0] sq_ll_s11  [2];
  logic signed [BG_GRP_W-1:0] acc_old_re;
  logic signed [BG_GRP_W-1:0] acc_old_im;

  assign acc_old_re = acc_old[63:32];
  assign acc_old_im = acc_old[31:0];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (meta_q[10].fresh) begin
        sum_s11[0] <= 32'(y_s10[0]);
        sum_s11[1] <= 32'(y_s10[1]);
      end else begin
        sum_s11[0] <= acc_old_re + 32'(y_s10[0]);
        sum_s11[1] <= acc_old_im + 32'(y_s10[1]);
      end
      for (int c = 0; c < 2; c++) begin
        sq_hh_s11[c] <= $signed(y_s10[c][YW-1:13]) * $signed(y_s10[c][YW-1:13]);
        sq_hl_s11[c] <= $signed(y_s10[c][YW-1:13]) * $signed({1'b0, y_s10[c][12:0]});
        sq_ll_s11[c] <= $signed({1'b0, y_s10[c][12:0]}) * $signed({1'b0, y_s10[c][12:0]});
      end
    end
  end

  assign acc_we_o    = advance && valid_q[11] && meta_q[11].accum;
  assign acc_waddr_o = {meta_q[11].slot, meta_q[11].point};
  assign acc_wdata_o = {sum_s11[0], sum_s11[1]};

  // Statistics read for the point-8 beat entering stage 11
  logic              stat_first_q;
  logic [STAT_W-1:0] stat_hold_q;
  logic [STAT_W-1:0] stat_old_s12;

  assign stat_re_o    = advance && valid_q[10] && meta_q[10].stat;
  assign stat_raddr_o = meta_q[10].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_first_q <= 1'b0;
    end else begin
      stat_first_q <= stat_re_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_first_q) begin
      stat_hold_q <= stat_rdata_i;
    end
  end

  // Stage 12: squares
  logic [QW-1:0] sq_s12[2];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int c = 0; c < 2; c++) begin
        sq_s12[c] <= QW'((QW'(sq_hh_s11[c]) <<< 26) + (QW'(sq_hl_s11[c]) <<< 14) +
                         QW'(sq_ll_s11[c]));
      end
      stat_old_s12 <= stat_first_q ? stat_rdata_i : stat_hold_q;
    end
  end

  // Stage 13: statistics update
  // Layout from the top: Q, then A per channel and part, then S per channel and part
  localparam int unsigned ALsb = SigW;
  logic [QW-1:0] q_old;
  logic [STAT_W-1:0] stat_s13;

  assign q_old = stat_old_s12[STAT_W-1-:QW];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (meta_q[12].fresh) begin
        stat_s13[STAT_W-1-:QW] <= sq_s12[0] + sq_s12[1];
        for (int i = 0; i < Parts; i++) begin
          stat_s13[ALsb+SumW*(Parts-1-i)+:SumW] <= SumW'(point8_q[i]);
        end
        if (Signature) begin
          for (int i = 0; i < SigParts; i++) begin
            stat_s13[SigSumW*(SigParts-1-i)+:SigSumW] <= SigSumW'(sig_b_q[i]);
          end
        end
      end else begin
        stat_s13[STAT_W-1-:QW] <= q_old + sq_s12[0] + sq_s12[1];
        for (int i = 0; i < Parts; i++) begin
          stat_s13[ALsb+SumW*(Parts-1-i)+:SumW] <=
              $signed(stat_old_s12[ALsb+SumW*(Parts-1-i)+:SumW]) + SumW'(point8_q[i]);
        end
        if (Signature) begin
          for (int i = 0; i < SigParts; i++) begin
            stat_s13[SigSumW*(SigParts-1-i)+:SigSumW] <=
                $signed(stat_old_s12[SigSumW*(SigParts-1-i)+:SigSumW]) + SigSumW'(sig_b_q[i]);
          end
        end
      end
    end
  end

  assign stat_we_o       = advance && valid_q[13] && meta_q[13].stat;
  assign stat_waddr_o    = meta_q[13].slot;
  assign stat_wdata_o    = stat_s13;

  // Closed group leaves after its last writes
  assign job_valid_o     = advance && valid_q[13] && meta_q[13].ends;
  assign job_slot_o      = meta_q[13].slot;
  assign job_measured_o  = measured_q[meta_q[13].slot];
  assign job_blanked_o   = blanked_q[meta_q[13].slot];
  assign job_lost_o      = lost_q[meta_q[13].slot];
  assign job_cancelled_o = cancelled_q[meta_q[13].slot];
  assign job_sub_o       = meta_q[13].sub;

`ifndef SYNTHESIS
  logic [BG_POINT_W-1:0] next_point_q;
  logic                  in_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_point_q <= '0;
      in_window_q  <= 1'b0;
    end else if (rsp_valid_i && rsp_ready_o && rsp_i.res == BG_RES_OK) begin
      next_point_q <= rsp_i.point + 1'b1;
      in_window_q  <= !rsp_i.last;
    end
  end

  pulse_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && !rsp_ready_o |=> rsp_valid_i && $stable(
      rsp_i
  ))
  else $error("bg_track_pulse: correlator result dropped or changed while waiting");
  pulse_window_points_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && in_window_q |-> rsp_i.res == BG_RES_OK &&
                   rsp_i.point == next_point_q)
  else $error("bg_track_pulse: window point out of order");
  pulse_window_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && !in_window_q && rsp_i.res == BG_RES_OK |-> rsp_i.point == '0)
  else $error("bg_track_pulse: window does not start at point 0");
  pulse_window_last_on_15 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && rsp_i.res == BG_RES_OK |-> rsp_i.last == (rsp_i.point == '1))
  else $error("bg_track_pulse: last flag not on point 15");
  pulse_single_beat_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && rsp_i.res != BG_RES_OK |-> rsp_i.last)
  else $error("bg_track_pulse: result without points longer than one beat");
  pulse_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i |-> 32'(rsp_i.job.slot) < 32'(CFG.num_slots))
  else $error("bg_track_pulse: slot beyond the built slots");
  pulse_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_ready_o)
  else $error("bg_track_pulse: ready during reset");

  // A first window waits for its weights at most WaitMax cycles
  int unsigned wait_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= 0;
    end else begin
      wait_count_q <= wgt_wait ? wait_count_q + 1 : 0;
    end
  end

  pulse_weight_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count_q <= WaitMax)
  else $error("first window waited more than %0d cycles for its weights", WaitMax);
  pulse_weight_done_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wgt_done_i |-> wgt_wait)
  else $error("bg_track_pulse: weights delivered without a request");
`endif

endmodule

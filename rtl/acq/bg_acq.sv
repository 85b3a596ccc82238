// Acquisition unit. Both loops' 62.5 kHz baseband is folded modulo two group intervals into one
// bank of a ping-pong pair; when the programmed fold count is reached the banks swap and a pass
// correlates the full bank in chunks through the correlator's acquisition port, for every offset
// and both code hypotheses. The eight strongest local maxima go into a peak table that is frozen
// until software re-arms it, and a handoff projects a chosen peak to a start time for a slot.
module bg_acq #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_BUILD,
    parameter type bb_t = bg_pkg::bg_bb_t,
    parameter type acq_cfg_t = bg_pkg::bg_acq_cfg_t,
    parameter type acq_stat_t = bg_pkg::bg_acq_stat_t,
    parameter type hreq_t = bg_pkg::bg_handoff_req_t,
    parameter type hrsp_t = bg_pkg::bg_handoff_t,
    parameter type acq_req_t = bg_pkg::bg_acq_req_t,
    parameter type acq_smp_t = bg_pkg::bg_acq_smp_t,
    parameter type acq_rsp_t = bg_pkg::bg_acq_rsp_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // 62.5 kHz baseband
    input  logic      bb_valid_i,
    output logic      bb_ready_o,
    input  bb_t       bb_i,
    // Null matrix from bg_null
    input  mat_t      mat_i,
    input  logic      mat_valid_i,
    // Settings and status
    input  acq_cfg_t  cfg_i,
    output acq_stat_t stat_o,
    // Handoff
    input  logic      hreq_valid_i,
    output logic      hreq_ready_o,
    input  hreq_t     hreq_i,
    output logic      hrsp_valid_o,
    input  logic      hrsp_ready_i,
    output hrsp_t     hrsp_o,
    // Correlator acquisition port
    output logic      acq_req_valid_o,
    input  logic      acq_req_ready_i,
    output acq_req_t  acq_req_o,
    output logic      acq_smp_valid_o,
    input  logic      acq_smp_ready_i,
    output acq_smp_t  acq_smp_o,
    input  logic      acq_rsp_valid_i,
    output logic      acq_rsp_ready_o,
    input  acq_rsp_t  acq_rsp_i
);

  import bg_pkg::*;
  import bg_acq_pkg::*;

  localparam int unsigned FoldDepth = int'(CFG.fold_depth);
  localparam int unsigned LenW = $clog2(FoldDepth) + 1;
  localparam int unsigned SubAddrW = $clog2(FoldDepth / ACQ_SUBS);
  localparam int unsigned WordW = ACQ_WORD_W;
  localparam logic [BG_SAMPLE_W-1:0] AcqDelay = BG_SAMPLE_W'(BG_FE_ACQ_DELAY_Q4 / 16);

  // Alive flag
  logic alive_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic beat;
  logic [BG_SAMPLE_W-1:0] now_q;
  logic unused_m_high;

  // Sample indices stay below 2^64, so the 62.5 kHz index never uses its top four bits
  assign unused_m_high = ^bb_i.m[BG_SAMPLE_W-1:ACQ_ORIGIN_W];

  // The front end does not look at the ready, so beats are taken from the first cycle after reset
  assign bb_ready_o = rst_ni;
  assign beat = bb_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (beat) begin
      now_q <= {bb_i.m[ACQ_ORIGIN_W-1:0], 4'd0};
    end
  end

  // Start check
  logic [ACQ_PULSES_W-1:0] pulses_in;
  logic [ ACQ_FOLDS_W-1:0] folds_in;
  logic [            19:0] span_in;
  logic                    gri_low;
  logic                    gri_high;
  logic                    span_long;
  logic                    start_ok;
  logic                    start_go;
  logic                    start_refused;

  assign pulses_in = (cfg_i.pulses == '0) ? 5'd1 : (cfg_i.pulses > 5'd16) ? 5'd16 : cfg_i.pulses;
  assign folds_in = (cfg_i.folds < 7'd16) ? 7'd16 : (cfg_i.folds > 7'd64) ? 7'd64 : cfg_i.folds;
  assign span_in = 20'(pulses_in - 1'b1) * 20'(cfg_i.spacing);
  assign gri_low = (cfg_i.gri < 24'd120) || (cfg_i.gri == 24'd120 && cfg_i.gri_frac == '0);
  assign gri_high = (27'(cfg_i.gri) > 27'(8 * FoldDepth))
      || (27'(cfg_i.gri) == 27'(8 * FoldDepth) && cfg_i.gri_frac != '0);
  assign span_long = (24'(span_in) > cfg_i.gri)
      || (24'(span_in) == cfg_i.gri && cfg_i.gri_frac == '0);
  assign start_ok = !gri_low && !gri_high && !span_long;
  assign start_go = cfg_i.start && start_ok;
  assign start_refused = cfg_i.start && !start_ok;

  // Latched settings
  typedef struct packed {
    bg_acq_mode_e                         mode;
    logic [ACQ_GRI_W-1:0]                 gri;
    logic [BG_FRAC_W-1:0]                 gri_frac;
    logic [ACQ_FOLDS_W-1:0]               folds;
    logic [ACQ_PULSES_W-1:0]              pulses;
    logic [ACQ_SPACING_W-1:0]             spacing;
    logic [ACQ_CODES-1:0][ACQ_CODE_W-1:0] codes;
    logic [BG_LANES-1:0][ACQ_TAP_W-1:0]   taps;
  } set_t;

  set_t set_q;
  logic running_q;
  logic err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q     <= '0;
      running_q <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      if (start_go) begin
        set_q.mode     <= cfg_i.mode;
        set_q.gri      <= cfg_i.gri;
        set_q.gri_frac <= cfg_i.gri_frac;
        set_q.folds    <= folds_in;
        set_q.pulses   <= pulses_in;
        set_q.spacing  <= cfg_i.spacing;
        set_q.codes    <= {cfg_i.code_sb, cfg_i.code_sa, cfg_i.code_mb, cfg_i.code_ma};
        set_q.taps     <= cfg_i.taps;
        running_q      <= 1'b1;
        err_q          <= 1'b0;
      end else if (cfg_i.stop) begin
        running_q <= 1'b0;
      end
      if (start_refused) begin
        err_q <= 1'b1;
      end
    end
  end

  logic [LenW-1:0] lint;
  logic [ACQ_LFRAC_W-1:0] lfrac;
  logic [LenW-1:0] len;
  logic [ACQ_SHIFT_W-1:0] shift;

  assign lint  = LenW'(set_q.gri[23:3]);
  assign lfrac = {set_q.gri[2:0], set_q.gri_frac};
  assign len   = lint + LenW'(lfrac != '0);
  assign shift = (set_q.folds <= 7'd16) ? 3'd4 : (set_q.folds <= 7'd32) ? 3'd5 : 3'd6;

  // Pass control
  logic                    abort;
  logic                    pass_q;
  logic [  ACQ_PASS_W-1:0] pass_num_q;
  logic                    pass_bank_q;
  logic [ACQ_ORIGIN_W-1:0] pass_origin_q;
  logic                    launch;
  logic                    engine_busy;
  logic                    seq_busy;
  logic                    accum_busy;
  logic                    peak_busy;
  logic                    fold_done;
  logic                    fold_done_bank;
  logic [ACQ_ORIGIN_W-1:0] fold_done_origin;
  logic                    pass_end;

  assign abort = pass_q && (cfg_i.start ? start_ok : cfg_i.stop);
  assign engine_busy = pass_q || seq_busy || accum_busy || peak_busy;
  // A start or stop in the cycle of the swap drops the pass, because the settings change with it
  assign launch = fold_done && !start_go && !cfg_i.stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q        <= 1'b0;
      pass_num_q    <= '0;
      pass_bank_q   <= 1'b0;
      pass_origin_q <= '0;
    end else begin
      if (abort || pass_end) begin
        pass_q <= 1'b0;
      end
      if (launch) begin
        pass_q        <= 1'b1;
        pass_num_q    <= pass_num_q + 1'b1;
        pass_bank_q   <= fold_done_bank;
        pass_origin_q <= fold_done_origin;
      end
    end
  end

  // Fold buffers
  logic                              rd_bank;
  logic                              rd_loop;
  logic [ACQ_SUBS-1:0]               rd_en;
  logic [ACQ_SUBS-1:0][SubAddrW-1:0] rd_addr;
  logic [ACQ_SUBS-1:0][   WordW-1:0] rd_data;

  bg_acq_fold #(
      .CFG  (CFG),
      .bb_t (bb_t),
      .mat_t(mat_t)
  ) u_fold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bb_valid_i   (beat),
      .bb_i         (bb_i),
      .mat_i        (mat_i),
      .mat_valid_i  (mat_valid_i),
      .run_i        (running_q && !(cfg_i.stop && !cfg_i.start)),
      .restart_i    (start_go),
      .lint_i       (lint),
      .lfrac_i      (lfrac),
      .folds_i      (set_q.folds),
      .swap_ok_i    (!engine_busy && !start_go),
      .done_o       (fold_done),
      .done_bank_o  (fold_done_bank),
      .done_origin_o(fold_done_origin),
      .rd_bank_i    (rd_bank),
      .rd_loop_i    (rd_loop),
      .rd_en_i      (rd_en),
      .rd_addr_i    (rd_addr),
      .rd_data_o    (rd_data)
  );

  // Pass sequencer
  logic       desc_valid;
  acq_chunk_t desc;
  logic       scan_done;

  bg_acq_seq #(
      .CFG      (CFG),
      .acq_req_t(acq_req_t),
      .acq_smp_t(acq_smp_t),
      .desc_t   (acq_chunk_t)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (launch),
      .abort_i        (abort),
      .bank_i         (pass_bank_q),
      .len_i          (len),
      .mode_i         (set_q.mode),
      .pulses_i       (set_q.pulses),
      .spacing_i      (set_q.spacing),
      .gri_i          ({set_q.gri, set_q.gri_frac}),
      .codes_i        (set_q.codes),
      .taps_i         (set_q.taps),
      .shift_i        (shift),
      .busy_o         (seq_busy),
      .rd_bank_o      (rd_bank),
      .rd_loop_o      (rd_loop),
      .rd_en_o        (rd_en),
      .rd_addr_o      (rd_addr),
      .rd_data_i      (rd_data),
      .acq_req_valid_o(acq_req_valid_o),
      .acq_req_ready_i(acq_req_ready_i),
      .acq_req_o      (acq_req_o),
      .acq_smp_valid_o(acq_smp_valid_o),
      .acq_smp_ready_i(acq_smp_ready_i),
      .acq_smp_o      (acq_smp_o),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .scan_done_i    (scan_done)
  );

  // Block accumulators
  logic      item_valid;
  acq_item_t item;

  bg_acq_accum #(
      .acq_rsp_t(acq_rsp_t)
  ) u_accum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alive_i        (alive_q),
      .live_i         (pass_q && !abort),
      .abort_i        (abort),
      .mode_i         (set_q.mode),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .acq_rsp_valid_i(acq_rsp_valid_i),
      .acq_rsp_ready_o(acq_rsp_ready_o),
      .acq_rsp_i      (acq_rsp_i),
      .item_valid_o   (item_valid),
      .item_o         (item),
      .scan_done_o    (scan_done),
      .busy_o         (accum_busy)
  );

  // Local maxima and the running list
  bg_acq_peak_t [BG_PEAKS-1:0] list;
  logic                        list_done;

  bg_acq_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (launch || abort),
      .item_valid_i(item_valid && pass_q),
      .item_i      (item),
      .peaks_o     (list),
      .done_o      (list_done),
      .busy_o      (peak_busy)
  );

  assign pass_end = list_done && pass_q && !abort;

  // Peak table, frozen at done
  logic                                           done_q;
  logic                                           done_evt_q;
  logic         [ ACQ_PASS_W-1:0]                 table_pass_q;
  logic         [  ACQ_GRI_W-1:0]                 table_gri_q;
  logic         [  BG_FRAC_W-1:0]                 table_frac_q;
  logic         [BG_SAMPLE_W-1:0]                 table_origin_q;
  logic         [  ACQ_CODES-1:0][ACQ_CODE_W-1:0] table_codes_q;
  bg_acq_peak_t [   BG_PEAKS-1:0]                 table_q;
  logic                                           rearm;
  logic                                           refused_evt_q;

  assign rearm = cfg_i.rearm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= 1'b0;
      done_evt_q     <= 1'b0;
      refused_evt_q  <= 1'b0;
      table_pass_q   <= '0;
      table_gri_q    <= '0;
      table_frac_q   <= '0;
      table_origin_q <= '0;
      table_codes_q  <= '0;
      table_q        <= '0;
    end else begin
      done_evt_q    <= 1'b0;
      refused_evt_q <= start_refused;
      if (rearm) begin
        done_q <= 1'b0;
      end
      if (pass_end && (!done_q || rearm)) begin
        done_q         <= 1'b1;
        done_evt_q     <= 1'b1;
        table_pass_q   <= pass_num_q;
        table_gri_q    <= set_q.gri;
        table_frac_q   <= set_q.gri_frac;
        table_origin_q <= {pass_origin_q, 4'd0} - AcqDelay;
        table_codes_q  <= set_q.codes;
        table_q        <= list;
      end
    end
  end

  // Handoff
  bg_acq_handoff #(
      .hreq_t(hreq_t),
      .hrsp_t(hrsp_t)
  ) u_handoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alive_i     (alive_q),
      .now_i       (now_q),
      .done_i      (done_q),
      .pass_i      (table_pass_q),
      .peaks_i     (table_q),
      .origin_i    (table_origin_q),
      .gri_i       (table_gri_q),
      .gri_frac_i  (table_frac_q),
      .codes_i     (table_codes_q),
      .hreq_valid_i(hreq_valid_i),
      .hreq_ready_o(hreq_ready_o),
      .hreq_i      (hreq_i),
      .hrsp_valid_o(hrsp_valid_o),
      .hrsp_ready_i(hrsp_ready_i),
      .hrsp_o      (hrsp_o)
  );

  // Status
  always_comb begin
    stat_o               = '0;
    stat_o.busy          = running_q || engine_busy;
    stat_o.done          = done_q;
    stat_o.err_depth     = err_q;
    stat_o.pass          = pass_num_q;
    stat_o.done_evt      = done_evt_q;
    stat_o.refused_evt   = refused_evt_q;
    stat_o.peak_pass     = table_pass_q;
    stat_o.peak_gri      = table_gri_q;
    stat_o.peak_gri_frac = table_frac_q;
    stat_o.peak_origin   = table_origin_q;
    stat_o.peaks         = table_q;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (BG_FE_ACQ_DELAY_Q4 % 16 == 0)
    else $error("bg_acq: the acquisition delay must be whole input samples");
    assert (FoldDepth % 4 == 0 && FoldDepth >= 64)
    else $error("bg_acq: fold depth must be a multiple of four and at least 64");
  end
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !bb_ready_o && !hreq_ready_o && !hrsp_valid_o
                                               && !acq_req_valid_o && !acq_smp_valid_o
                                               && !acq_rsp_ready_o)
  else $error("bg_acq: handshake during reset");
  a_launch_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> !engine_busy)
  else $error("bg_acq: pass launched while the engine is busy");
  a_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_i |-> bb_ready_o)
  else $error("bg_acq: beat while not ready");
`endif

endmodule

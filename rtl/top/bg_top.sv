// burgundy-eloran top level
//
// The time base strobes the converter and stamps each sample, the front end (with the notch bank
// on its real stream) turns both loops into 250 kHz and 62.5 kHz baseband, and the scheduler
// issues pulse windows that the cross-rate unit marks for blanking or cancelling before the
// correlator reduces them to delay points. Tracking and the ECD close the loops per group and send
// one update back to the scheduler and one record to the host, data pulses go through bg_ppm, and
// the acquisition unit folds the 62.5 kHz stream and correlates it in the correlator's idle time.
// With the E channel, bg_null turns the three channels' covariance into the null matrix that
// tracking and acquisition apply, leaving out the predicted pulses that bg_xrate reports.
module bg_top #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_BUILD
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Converter
    output logic                        adc_sample_o,
    input  logic                        adc_valid_i,
    input  logic [bg_pkg::BG_ADC_W-1:0] adc_a_i,
    input  logic [bg_pkg::BG_ADC_W-1:0] adc_b_i,
    input  logic [bg_pkg::BG_ADC_W-1:0] adc_e_i,
    // Register slave
    input  logic [                15:0] s_axil_awaddr,
    input  logic [                 2:0] s_axil_awprot,
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [                31:0] s_axil_wdata,
    input  logic [                 3:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [                15:0] s_axil_araddr,
    input  logic [                 2:0] s_axil_arprot,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [                31:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    // Ring master
    output logic [                 3:0] m_axi_awid,
    output logic [  CFG.axi_addr_w-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [                63:0] m_axi_wdata,
    output logic [                 7:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic [                 3:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    // The host gates its readies with the synchronized reset, so no response is taken in reset
    /* verilator lint_off SYNCASYNCNET */
    output logic                        m_axi_bready,
    /* verilator lint_on SYNCASYNCNET */
    // PPS and interrupt
    output logic                        pps_o,
    output logic [                 4:0] pps_fine_o,
    output logic                        irq_o
);

  import bg_pkg::*;

  logic                              rst_sync_n;

  bg_glb_t                           glb;
  bg_tb_cmd_t                        tb_cmd;
  bg_tb_stat_t                       tb_stat;
  bg_err_t                           tbase_err;
  bg_err_t                           sched_err;
  bg_err_t                           corr_err;
  bg_notch_dly_t                     notch_dly;
  logic            [BG_SAMPLE_W-1:0] notch_dly_n;
  bg_notch_stat_t                    notch_stat;

  // Samples and ticks
  bg_sample_t                        sample;
  logic                              sample_valid;
  logic                              sample_ready;
  bg_tick_t                          tick;
  logic                              tick_valid;
  logic                              tick_ready;

  // Notch hook
  bg_real_t                          notch_out;
  logic                              notch_out_valid;
  logic                              notch_out_ready;
  bg_real_t                          notch_back;
  logic                              notch_back_valid;
  logic                              notch_back_ready;

  // Baseband
  bg_bb_t                            bb;
  logic                              bb_valid;
  logic                              bb_ready_corr;
  logic                              bb_ready_sched;

  // Commit and config broadcast
  bg_grant_t                         grant;
  logic                              grant_valid;
  logic                              grant_ready;
  bg_commit_t                        commit;
  logic                              commit_valid;
  logic                              commit_ready;
  logic            [   BG_SLOTS-1:0] commit_pending;
  bg_cfgbc_t                         cfgbc;
  logic                              cfgbc_valid;
  logic                              cfgbc_ready_sched;
  logic                              cfgbc_ready_track;
  logic                              cfgbc_ready_ecd;
  logic                              cfgbc_ready;

  // Jobs, results, groups, updates, records
  bg_job_t                           job;
  logic                              job_valid;
  logic                              job_ready;
  bg_corr_rsp_t                      rsp;
  logic                              rsp_valid;
  logic                              rsp_ready;
  bg_grp_t                           grp;
  logic                              grp_valid;
  logic                              grp_ready;
  bg_upd_t                           upd;
  logic                              upd_valid;
  logic                              upd_ready;
  bg_rec_t                           rec;
  logic                              rec_valid;
  logic                              rec_ready;

  // Templates
  bg_tpl_req_t                       tpl_req;
  logic                              tpl_req_valid;
  logic                              tpl_req_ready;
  bg_tpl_rsp_t                       tpl_rsp;
  logic                              tpl_rsp_valid;

  // Correlator feed and cancel taps through the cross-rate unit
  bg_corr_feed_t                     feed_out;
  logic                              feed_out_valid;
  bg_corr_feed_t                     feed_back;
  logic                              feed_back_valid;
  logic                              ctap_bank;
  logic            [   BG_TAP_W-1:0] ctap_addr;
  bg_cplx16_t      [            1:0] ctap;
  // Jobs past the cross-rate unit
  bg_job_t                           xjob;
  logic                              xjob_valid;
  logic                              xjob_ready;
  logic                              cfgbc_ready_xrate;
  // Predicted intervals and amplitudes
  bg_xint_t                          xint;
  logic                              xint_valid;
  logic                              xint_ready;
  bg_amp_t                           amp;
  logic                              amp_valid;
  logic                              amp_ready;
  // Data pulses
  bg_ppm_req_t                       ppm_req;
  logic                              ppm_req_valid;
  logic                              ppm_req_ready;
  bg_rec_t                           pulse_rec;
  logic                              pulse_rec_valid;
  logic                              pulse_rec_ready;
  // Acquisition
  bg_bb_t                            acq_bb;
  logic                              acq_bb_valid;
  logic                              acq_bb_ready;
  bg_acq_cfg_t                       acq_cfg;
  bg_acq_stat_t                      acq_stat;
  bg_handoff_req_t                   hreq;
  logic                              hreq_valid;
  logic                              hreq_ready;
  bg_handoff_t                       hrsp;
  logic                              hrsp_valid;
  logic                              hrsp_ready;
  bg_acq_req_t                       acq_req;
  logic                              acq_req_valid;
  logic                              acq_req_ready;
  bg_acq_smp_t                       acq_smp;
  logic                              acq_smp_valid;
  logic                              acq_smp_ready;
  bg_acq_rsp_t                       acq_rsp;
  logic                              gate_valid;
  bg_gate_t                          gate;
  logic                              null_mat_valid;
  bg_null_mat_t                      null_mat;
  bg_null_stat_t                     null_stat;
  logic                              nullu_valid;
  bg_null_u_t                        nullu;
  logic                              acq_rsp_valid;
  logic                              acq_rsp_ready;

  bg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Broadcast ready of all four receivers
  assign cfgbc_ready = cfgbc_ready_sched & cfgbc_ready_track & cfgbc_ready_ecd & cfgbc_ready_xrate;

  bg_host #(
      .CFG(CFG)
  ) u_host (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .irq_o            (irq_o),
      .glb_o            (glb),
      .tb_cmd_o         (tb_cmd),
      .tb_stat_i        (tb_stat),
      .tick_valid_i     (tick_valid),
      .tick_i           (tick),
      .tbase_err_i      (tbase_err),
      .sched_err_i      (sched_err),
      .corr_err_i       (corr_err),
      .grant_valid_i    (grant_valid),
      .grant_ready_o    (grant_ready),
      .grant_i          (grant),
      .commit_valid_o   (commit_valid),
      .commit_ready_i   (commit_ready),
      .commit_o         (commit),
      .commit_pending_o (commit_pending),
      .cfgbc_valid_o    (cfgbc_valid),
      .cfgbc_ready_i    (cfgbc_ready),
      .cfgbc_o          (cfgbc),
      .tpl_req_valid_o  (tpl_req_valid),
      .tpl_req_ready_i  (tpl_req_ready),
      .tpl_req_o        (tpl_req),
      .tpl_rsp_valid_i  (tpl_rsp_valid),
      .tpl_rsp_i        (tpl_rsp),
      .rec_valid_i      (rec_valid),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec),
      .pulse_rec_valid_i(pulse_rec_valid),
      .pulse_rec_ready_o(pulse_rec_ready),
      .pulse_rec_i      (pulse_rec),
      .notch_stat_i     (notch_stat),
      .acq_cfg_o        (acq_cfg),
      .acq_stat_i       (acq_stat),
      .hreq_valid_o     (hreq_valid),
      .hreq_ready_i     (hreq_ready),
      .hreq_o           (hreq),
      .hrsp_valid_i     (hrsp_valid),
      .hrsp_ready_o     (hrsp_ready),
      .hrsp_i           (hrsp),
      .null_stat_i      (null_stat),
      .nullu_valid_i    (nullu_valid),
      .nullu_i          (nullu)
  );

  bg_tbase #(
      .CFG(CFG)
  ) u_tbase (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .glb_i         (glb),
      .cmd_i         (tb_cmd),
      .adc_sample_o  (adc_sample_o),
      .adc_valid_i   (adc_valid_i),
      .adc_a_i       (adc_a_i),
      .adc_b_i       (adc_b_i),
      .adc_e_i       (adc_e_i),
      .sample_valid_o(sample_valid),
      .sample_ready_i(sample_ready),
      .sample_o      (sample),
      .tick_valid_o  (tick_valid),
      .tick_ready_i  (tick_ready),
      .tick_o        (tick),
      .stat_o        (tb_stat),
      .pps_o         (pps_o),
      .pps_fine_o    (pps_fine_o),
      .err_o         (tbase_err)
  );

  bg_fe #(
      .CFG(CFG)
  ) u_fe (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .glb_i         (glb),
      .sample_valid_i(sample_valid),
      .sample_ready_o(sample_ready),
      .sample_i      (sample),
      .notch_valid_o (notch_out_valid),
      .notch_ready_i (notch_out_ready),
      .notch_o       (notch_out),
      .notch_valid_i (notch_back_valid),
      .notch_ready_o (notch_back_ready),
      .notch_i       (notch_back),
      .bb_valid_o    (bb_valid),
      .bb_ready_i    (bb_ready_corr & bb_ready_sched),
      .bb_o          (bb),
      .acq_valid_o   (acq_bb_valid),
      .acq_ready_i   (acq_bb_ready),
      .acq_o         (acq_bb)
  );

  // Notch bank on the real stream, or a wire in a build without it
  if (CFG.notch_en) begin : g_notch
    bg_notch #(
        .CFG(CFG)
    ) u_notch (
        .clk_i      (clk),
        .rst_ni     (rst_sync_n),
        .glb_i      (glb),
        .in_valid_i (notch_out_valid),
        .in_ready_o (notch_out_ready),
        .in_i       (notch_out),
        .out_valid_o(notch_back_valid),
        .out_ready_i(notch_back_ready),
        .out_o      (notch_back),
        .dly_o      (notch_dly),
        .dly_n_o    (notch_dly_n),
        .stat_o     (notch_stat)
    );
  end else begin : g_no_notch
    assign notch_back       = notch_out;
    assign notch_back_valid = notch_out_valid;
    assign notch_out_ready  = notch_back_ready;
    assign notch_dly        = '0;
    assign notch_dly_n      = '0;
    assign notch_stat       = '0;
  end

  bg_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .sched_en_i      (glb.sched_en),
      .commit_pending_i(commit_pending),
      .tick_valid_i    (tick_valid),
      .tick_ready_o    (tick_ready),
      .tick_i          (tick),
      .bb_valid_i      (bb_valid),
      .bb_ready_o      (bb_ready_sched),
      .bb_i            (bb),
      .upd_valid_i     (upd_valid),
      .upd_ready_o     (upd_ready),
      .upd_i           (upd),
      .grant_valid_o   (grant_valid),
      .grant_ready_i   (grant_ready),
      .grant_o         (grant),
      .commit_valid_i  (commit_valid),
      .commit_ready_o  (commit_ready),
      .commit_i        (commit),
      .cfgbc_valid_i   (cfgbc_valid),
      .cfgbc_ready_o   (cfgbc_ready_sched),
      .cfgbc_i         (cfgbc),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .xint_valid_o    (xint_valid),
      .xint_ready_i    (xint_ready),
      .xint_o          (xint),
      .err_o           (sched_err)
  );

  bg_xrate #(
      .CFG(CFG)
  ) u_xrate (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .glb_i       (glb),
      .cfg_valid_i (cfgbc_valid),
      .cfg_ready_o (cfgbc_ready_xrate),
      .cfg_i       (cfgbc),
      .xint_valid_i(xint_valid),
      .xint_ready_o(xint_ready),
      .xint_i      (xint),
      .amp_valid_i (amp_valid),
      .amp_ready_o (amp_ready),
      .amp_i       (amp),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .job_valid_o (xjob_valid),
      .job_ready_i (xjob_ready),
      .job_o       (xjob),
      .feed_valid_i(feed_out_valid),
      .feed_i      (feed_out),
      .feed_valid_o(feed_back_valid),
      .feed_o      (feed_back),
      .ctap_bank_o (ctap_bank),
      .ctap_addr_o (ctap_addr),
      .ctap_i      (ctap),
      .gate_valid_o(gate_valid),
      .gate_o      (gate)
  );

  // Adaptive nulling on the 250 kHz stream; without the E channel it publishes nothing
  bg_null #(
      .CFG(CFG)
  ) u_null (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .glb_i       (glb),
      .bb_i        (bb),
      .bb_valid_i  (bb_valid),
      .gate_i      (gate),
      .gate_valid_i(gate_valid),
      .mat_o       (null_mat),
      .mat_valid_o (null_mat_valid),
      .stat_o      (null_stat)
  );

  bg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .bb_valid_i     (acq_bb_valid),
      .bb_ready_o     (acq_bb_ready),
      .bb_i           (acq_bb),
      .mat_i          (null_mat),
      .mat_valid_i    (null_mat_valid),
      .cfg_i          (acq_cfg),
      .stat_o         (acq_stat),
      .hreq_valid_i   (hreq_valid),
      .hreq_ready_o   (hreq_ready),
      .hreq_i         (hreq),
      .hrsp_valid_o   (hrsp_valid),
      .hrsp_ready_i   (hrsp_ready),
      .hrsp_o         (hrsp),
      .acq_req_valid_o(acq_req_valid),
      .acq_req_ready_i(acq_req_ready),
      .acq_req_o      (acq_req),
      .acq_smp_valid_o(acq_smp_valid),
      .acq_smp_ready_i(acq_smp_ready),
      .acq_smp_o      (acq_smp),
      .acq_rsp_valid_i(acq_rsp_valid),
      .acq_rsp_ready_o(acq_rsp_ready),
      .acq_rsp_i      (acq_rsp)
  );

  bg_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .bb_i           (bb),
      .bb_valid_i     (bb_valid),
      .bb_ready_o     (bb_ready_corr),
      .job_i          (xjob),
      .job_valid_i    (xjob_valid),
      .job_ready_o    (xjob_ready),
      .rsp_o          (rsp),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .tpl_req_i      (tpl_req),
      .tpl_req_valid_i(tpl_req_valid),
      .tpl_req_ready_o(tpl_req_ready),
      .tpl_rsp_o      (tpl_rsp),
      .tpl_rsp_valid_o(tpl_rsp_valid),
      .acq_req_i      (acq_req),
      .acq_req_valid_i(acq_req_valid),
      .acq_req_ready_o(acq_req_ready),
      .acq_smp_i      (acq_smp),
      .acq_smp_valid_i(acq_smp_valid),
      .acq_smp_ready_o(acq_smp_ready),
      .acq_rsp_o      (acq_rsp),
      .acq_rsp_valid_o(acq_rsp_valid),
      .acq_rsp_ready_i(acq_rsp_ready),
      .feed_o         (feed_out),
      .feed_valid_o   (feed_out_valid),
      .feed_i         (feed_back),
      .feed_valid_i   (feed_back_valid),
      .ctap_bank_i    (ctap_bank),
      .ctap_addr_i    (ctap_addr),
      .ctap_o         (ctap),
      .err_o          (corr_err)
  );

  bg_track #(
      .CFG(CFG)
  ) u_track (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
      .rsp_i        (rsp),
      .rsp_valid_i  (rsp_valid),
      .rsp_ready_o  (rsp_ready),
      .cfg_i        (cfgbc),
      .cfg_valid_i  (cfgbc_valid),
      .cfg_ready_o  (cfgbc_ready_track),
      .glb_i        (glb),
      .notch_i      (notch_dly),
      .notch_n_i    (notch_dly_n),
      .grp_o        (grp),
      .grp_valid_o  (grp_valid),
      .grp_ready_i  (grp_ready),
      .ppm_o        (ppm_req),
      .ppm_valid_o  (ppm_req_valid),
      .ppm_ready_i  (ppm_req_ready),
      .amp_o        (amp),
      .amp_valid_o  (amp_valid),
      .amp_ready_i  (amp_ready),
      .mat_i        (null_mat),
      .mat_valid_i  (null_mat_valid),
      .nullu_o      (nullu),
      .nullu_valid_o(nullu_valid)
  );

  // Data pulses, or nothing in a build without bg_ppm: bg_track then sends none
  if (CFG.ppm_en) begin : g_ppm
    bg_ppm #(
        .CFG(CFG)
    ) u_ppm (
        .clk_i      (clk),
        .rst_ni     (rst_sync_n),
        .glb_i      (glb),
        .req_valid_i(ppm_req_valid),
        .req_ready_o(ppm_req_ready),
        .req_i      (ppm_req),
        .rec_valid_o(pulse_rec_valid),
        .rec_ready_i(pulse_rec_ready),
        .rec_o      (pulse_rec)
    );
  end else begin : g_no_ppm
    /* verilator lint_off UNUSEDSIGNAL */
    // bg_track holds the data-pulse stream at zero in this build
    logic unused_ppm;
    assign unused_ppm      = ppm_req_valid ^ (^ppm_req) ^ pulse_rec_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    assign ppm_req_ready   = 1'b1;
    assign pulse_rec_valid = 1'b0;
    assign pulse_rec       = '0;
  end

  bg_ecd #(
      .CFG(CFG)
  ) u_ecd (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .grp_i      (grp),
      .grp_valid_i(grp_valid),
      .grp_ready_o(grp_ready),
      .cfg_i      (cfgbc),
      .cfg_valid_i(cfgbc_valid),
      .cfg_ready_o(cfgbc_ready_ecd),
      .glb_i      (glb),
      .inc_i      (tb_stat.inc),
      .tb_event_i (tb_stat.stepped),
      .upd_o      (upd),
      .upd_valid_o(upd_valid),
      .upd_ready_i(upd_ready),
      .rec_o      (rec),
      .rec_valid_o(rec_valid)
  );

`ifndef SYNTHESIS
  // Records must never wait: the host drops them itself when its FIFO is full
  a_rec_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_sync_n) rec_valid |-> rec_ready)
  else $error("bg_top: group record waited for the host");
  // Every consumer of the 250 kHz stream always accepts it
  a_bb_always_taken :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      bb_valid |-> (bb_ready_corr && bb_ready_sched))
  else $error("bg_top: 250 kHz beat not taken by the correlator or the scheduler");
  a_tick_always_taken :
  assert property (@(posedge clk) disable iff (!rst_sync_n) tick_valid |-> tick_ready)
  else $error("bg_top: time-base tick not taken");
  // The acquisition unit takes every 62.5 kHz sample
  a_acq_bb_always_taken :
  assert property (@(posedge clk) disable iff (!rst_sync_n) acq_bb_valid |-> acq_bb_ready)
  else $error("bg_top: 62.5 kHz beat not taken by the acquisition unit");
  // Pulse records never wait either
  a_pulse_rec_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_sync_n) pulse_rec_valid |-> pulse_rec_ready)
  else $error("bg_top: pulse record waited for the host");
  // A broadcast beat finds all four receivers ready, or one of them would take it twice
  a_cfgbc_always_taken :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      cfgbc_valid |-> (cfgbc_ready_sched && cfgbc_ready_track && cfgbc_ready_ecd &&
                       cfgbc_ready_xrate))
  else $error("configuration broadcast met a receiver that was not ready");
`endif

endmodule

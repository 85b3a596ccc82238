// bg_host: AXI4-Lite registers, per-slot shadow words and commit, slot status, template access,
// acquisition settings and handoff, the nulling registers, the ring writer on AXI4 and the
// interrupt. The slave's access engine serves one access at a time on an internal bus to the
// register blocks below.
module bg_host #(
    parameter bg_pkg::bg_cfg_t CFG          = bg_pkg::BG_CFG_BUILD,
    parameter type             glb_t        = bg_pkg::bg_glb_t,
    parameter type             tb_cmd_t     = bg_pkg::bg_tb_cmd_t,
    parameter type             tb_stat_t    = bg_pkg::bg_tb_stat_t,
    parameter type             tick_t       = bg_pkg::bg_tick_t,
    parameter type             err_t        = bg_pkg::bg_err_t,
    parameter type             grant_t      = bg_pkg::bg_grant_t,
    parameter type             commit_t     = bg_pkg::bg_commit_t,
    parameter type             cfgbc_t      = bg_pkg::bg_cfgbc_t,
    parameter type             rec_t        = bg_pkg::bg_rec_t,
    parameter type             tpl_req_t    = bg_pkg::bg_tpl_req_t,
    parameter type             tpl_rsp_t    = bg_pkg::bg_tpl_rsp_t,
    parameter type             notch_stat_t = bg_pkg::bg_notch_stat_t,
    parameter type             acq_cfg_t    = bg_pkg::bg_acq_cfg_t,
    parameter type             acq_stat_t   = bg_pkg::bg_acq_stat_t,
    parameter type             hreq_t       = bg_pkg::bg_handoff_req_t,
    parameter type             hrsp_t       = bg_pkg::bg_handoff_t,
    parameter type             null_stat_t  = bg_pkg::bg_null_stat_t,
    parameter type             null_u_t     = bg_pkg::bg_null_u_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Register slave
    input  logic        [bg_host_pkg::RegAddrW-1:0] s_axil_awaddr,
    input  logic        [                      2:0] s_axil_awprot,
    input  logic                                    s_axil_awvalid,
    output logic                                    s_axil_awready,
    input  logic        [bg_host_pkg::RegDataW-1:0] s_axil_wdata,
    input  logic        [bg_host_pkg::RegStrbW-1:0] s_axil_wstrb,
    input  logic                                    s_axil_wvalid,
    output logic                                    s_axil_wready,
    output logic        [                      1:0] s_axil_bresp,
    output logic                                    s_axil_bvalid,
    input  logic                                    s_axil_bready,
    input  logic        [bg_host_pkg::RegAddrW-1:0] s_axil_araddr,
    input  logic        [                      2:0] s_axil_arprot,
    input  logic                                    s_axil_arvalid,
    output logic                                    s_axil_arready,
    output logic        [bg_host_pkg::RegDataW-1:0] s_axil_rdata,
    output logic        [                      1:0] s_axil_rresp,
    output logic                                    s_axil_rvalid,
    input  logic                                    s_axil_rready,
    // Ring master
    output logic        [  bg_host_pkg::AxiIdW-1:0] m_axi_awid,
    output logic        [       CFG.axi_addr_w-1:0] m_axi_awaddr,
    output logic        [                      7:0] m_axi_awlen,
    output logic        [                      2:0] m_axi_awsize,
    output logic        [                      1:0] m_axi_awburst,
    output logic        [                      3:0] m_axi_awcache,
    output logic        [                      2:0] m_axi_awprot,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic        [bg_host_pkg::AxiDataW-1:0] m_axi_wdata,
    output logic        [bg_host_pkg::AxiStrbW-1:0] m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    input  logic        [  bg_host_pkg::AxiIdW-1:0] m_axi_bid,
    input  logic        [                      1:0] m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    output logic                                    irq_o,
    // Settings and time base
    output glb_t                                    glb_o,
    output tb_cmd_t                                 tb_cmd_o,
    input  tb_stat_t                                tb_stat_i,
    input  logic                                    tick_valid_i,
    input  tick_t                                   tick_i,
    input  err_t                                    tbase_err_i,
    input  err_t                                    sched_err_i,
    input  err_t                                    corr_err_i,
    // Commit
    input  logic                                    grant_valid_i,
    output logic                                    grant_ready_o,
    input  grant_t                                  grant_i,
    output logic                                    commit_valid_o,
    input  logic                                    commit_ready_i,
    output commit_t                                 commit_o,
    output logic        [     bg_pkg::BG_SLOTS-1:0] commit_pending_o,
    output logic                                    cfgbc_valid_o,
    input  logic                                    cfgbc_ready_i,
    output cfgbc_t                                  cfgbc_o,
    // Templates
    output logic                                    tpl_req_valid_o,
    input  logic                                    tpl_req_ready_i,
    output tpl_req_t                                tpl_req_o,
    input  logic                                    tpl_rsp_valid_i,
    input  tpl_rsp_t                                tpl_rsp_i,
    // Records
    input  logic                                    rec_valid_i,
    output logic                                    rec_ready_o,
    input  rec_t                                    rec_i,
    input  logic                                    pulse_rec_valid_i,
    output logic                                    pulse_rec_ready_o,
    input  rec_t                                    pulse_rec_i,
    // Notch bank report
    input  notch_stat_t                             notch_stat_i,
    // Acquisition and handoff
    output acq_cfg_t                                acq_cfg_o,
    input  acq_stat_t                               acq_stat_i,
    output logic                                    hreq_valid_o,
    input  logic                                    hreq_ready_i,
    output hreq_t                                   hreq_o,
    input  logic                                    hrsp_valid_i,
    output logic                                    hrsp_ready_o,
    input  hrsp_t                                   hrsp_i,
    // Nulling status and the weights of each group
    input  null_stat_t                              null_stat_i,
    input  logic                                    nullu_valid_i,
    input  null_u_t                                 nullu_i
);

  import bg_pkg::*;
  import bg_host_pkg::*;

  logic bus_valid;
  bg_host_req_t bus_req;
  logic regs_rsp_valid;
  bg_host_rsp_t regs_rsp;
  logic irq_rsp_valid;
  bg_host_rsp_t irq_rsp;
  logic ring_rsp_valid;
  bg_host_rsp_t ring_rsp;
  logic slot_rsp_valid;
  bg_host_rsp_t slot_rsp;
  logic acq_rsp_valid;
  bg_host_rsp_t acq_rsp;
  logic null_rsp_valid;
  bg_host_rsp_t null_rsp;
  glb_t regs_glb;
  bg_null_cfg_t null_cfg;
  logic wgt_rd_en;
  logic [31:0] wgt_rd_data;

  logic [BG_SAMPLE_W-1:0] sample_n;
  logic [23:0] start_lead;
  logic [BG_SLOTS-1:0] enabled;
  logic [BG_SLOTS-1:0] commit_err;
  logic [BG_SLOTS-1:0] lock_state;
  logic [BG_SLOTS-1:0] lock_event;
  logic [BG_SLOTS-1:0] slip_event;
  logic ring_thresh;
  logic ring_err;
  logic ring_ovf;
  logic stat_rd_en;
  logic [BG_SLOT_W-1:0] stat_rd_slot;
  logic [2:0] stat_rd_word;
  logic [31:0] stat_rd_data;
  logic [BG_SLOTS-1:0] configured;
  logic ho_claim;
  logic [BG_SLOT_W-1:0] ho_claim_slot;
  logic ho_ram_req;
  logic ho_ram_gnt;
  logic ho_ram_we;
  logic [BG_SLOT_W+BG_WORD_W-1:0] ho_ram_addr;
  logic [31:0] ho_ram_wdata;
  logic [31:0] shadow_rdata;
  logic ho_commit;
  logic ho_refused;

  // Slave and access engine
  bg_host_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .bus_valid_o     (bus_valid),
      .bus_req_o       (bus_req),
      .regs_rsp_valid_i(regs_rsp_valid),
      .regs_rsp_i      (regs_rsp),
      .irq_rsp_valid_i (irq_rsp_valid),
      .irq_rsp_i       (irq_rsp),
      .ring_rsp_valid_i(ring_rsp_valid),
      .ring_rsp_i      (ring_rsp),
      .slot_rsp_valid_i(slot_rsp_valid),
      .slot_rsp_i      (slot_rsp),
      .acq_rsp_valid_i (acq_rsp_valid),
      .acq_rsp_i       (acq_rsp),
      .null_rsp_valid_i(null_rsp_valid),
      .null_rsp_i      (null_rsp)
  );

  // Global, time base, notch, PPM and ECD registers
  bg_host_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bus_valid_i (bus_valid),
      .bus_req_i   (bus_req),
      .rsp_valid_o (regs_rsp_valid),
      .rsp_o       (regs_rsp),
      .glb_o       (regs_glb),
      .tb_cmd_o    (tb_cmd_o),
      .tb_stat_i   (tb_stat_i),
      .tick_valid_i(tick_valid_i),
      .tick_i      (tick_i),
      .tbase_err_i (tbase_err_i),
      .sched_err_i (sched_err_i),
      .corr_err_i  (corr_err_i),
      .notch_stat_i(notch_stat_i),
      .sample_n_o  (sample_n),
      .start_lead_o(start_lead)
  );

  // Nulling registers
  bg_host_null #(
      .CFG        (CFG),
      .null_stat_t(null_stat_t),
      .null_u_t   (null_u_t)
  ) u_null (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bus_valid_i  (bus_valid),
      .bus_req_i    (bus_req),
      .rsp_valid_o  (null_rsp_valid),
      .rsp_o        (null_rsp),
      .null_cfg_o   (null_cfg),
      .null_stat_i  (null_stat_i),
      .nullu_valid_i(nullu_valid_i),
      .nullu_i      (nullu_i)
  );

  always_comb begin
    glb_o = regs_glb;
    glb_o.null_cfg = null_cfg;
  end

  // Acquisition registers and handoff
  bg_host_acq #(
      .CFG       (CFG),
      .acq_cfg_t (acq_cfg_t),
      .acq_stat_t(acq_stat_t),
      .hreq_t    (hreq_t),
      .hrsp_t    (hrsp_t)
  ) u_acq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_valid_i      (bus_valid),
      .bus_req_i        (bus_req),
      .rsp_valid_o      (acq_rsp_valid),
      .rsp_o            (acq_rsp),
      .acq_cfg_o        (acq_cfg_o),
      .acq_stat_i       (acq_stat_i),
      .hreq_valid_o     (hreq_valid_o),
      .hreq_ready_i     (hreq_ready_i),
      .hreq_o           (hreq_o),
      .hrsp_valid_i     (hrsp_valid_i),
      .hrsp_ready_o     (hrsp_ready_o),
      .hrsp_i           (hrsp_i),
      .slot_enabled_i   (enabled),
      .slot_pending_i   (commit_pending_o),
      .slot_configured_i(configured),
      .claim_o          (ho_claim),
      .claim_slot_o     (ho_claim_slot),
      .ram_req_o        (ho_ram_req),
      .ram_gnt_i        (ho_ram_gnt),
      .ram_we_o         (ho_ram_we),
      .ram_addr_o       (ho_ram_addr),
      .ram_wdata_o      (ho_ram_wdata),
      .ram_rdata_i      (shadow_rdata),
      .commit_req_o     (ho_commit),
      .refused_o        (ho_refused)
  );

  // Interrupts
  bg_host_irq u_irq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_valid_i      (bus_valid),
      .bus_req_i        (bus_req),
      .rsp_valid_o      (irq_rsp_valid),
      .rsp_o            (irq_rsp),
      .lock_event_i     (lock_event),
      .slip_event_i     (slip_event),
      .lock_state_i     (lock_state),
      .commit_err_i     (commit_err),
      .ring_thresh_i    (ring_thresh),
      .ring_err_i       (ring_err),
      .ring_ovf_i       (ring_ovf),
      .acq_done_i       (acq_stat_i.done_evt),
      .acq_refused_i    (acq_stat_i.refused_evt),
      .handoff_refused_i(ho_refused),
      .tbase_err_i      (tbase_err_i),
      .sched_err_i      (sched_err_i),
      .corr_err_i       (corr_err_i),
      .irq_o            (irq_o)
  );

  // Shadow words, commit and templates
  bg_host_slot #(
      .CFG      (CFG),
      .grant_t  (grant_t),
      .commit_t (commit_t),
      .cfgbc_t  (cfgbc_t),
      .tpl_req_t(tpl_req_t),
      .tpl_rsp_t(tpl_rsp_t)
  ) u_slot (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bus_valid_i    (bus_valid),
      .bus_req_i      (bus_req),
      .rsp_valid_o    (slot_rsp_valid),
      .rsp_o          (slot_rsp),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .grant_i        (grant_i),
      .commit_valid_o (commit_valid_o),
      .commit_ready_i (commit_ready_i),
      .commit_o       (commit_o),
      .cfgbc_valid_o  (cfgbc_valid_o),
      .cfgbc_ready_i  (cfgbc_ready_i),
      .cfgbc_o        (cfgbc_o),
      .sample_n_i     (sample_n),
      .start_lead_i   (start_lead),
      .tpl_req_valid_o(tpl_req_valid_o),
      .tpl_req_ready_i(tpl_req_ready_i),
      .tpl_req_o      (tpl_req_o),
      .tpl_rsp_valid_i(tpl_rsp_valid_i),
      .tpl_rsp_i      (tpl_rsp_i),
      .pending_o      (commit_pending_o),
      .enabled_o      (enabled),
      .commit_err_o   (commit_err),
      .stat_rd_en_o   (stat_rd_en),
      .stat_rd_slot_o (stat_rd_slot),
      .stat_rd_word_o (stat_rd_word),
      .stat_rd_data_i (stat_rd_data),
      .wgt_rd_en_o    (wgt_rd_en),
      .wgt_rd_data_i  (wgt_rd_data),
      .ho_claim_i     (ho_claim),
      .ho_claim_slot_i(ho_claim_slot),
      .ho_ram_req_i   (ho_ram_req),
      .ho_ram_gnt_o   (ho_ram_gnt),
      .ho_ram_we_i    (ho_ram_we),
      .ho_ram_addr_i  (ho_ram_addr),
      .ho_ram_wdata_i (ho_ram_wdata),
      .ram_rdata_o    (shadow_rdata),
      .ho_commit_i    (ho_commit),
      .configured_o   (configured)
  );

  // Slot status from group records
  bg_host_status #(
      .CFG  (CFG),
      .rec_t(rec_t)
  ) u_status (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_valid_i   (rec_valid_i && rec_ready_o),
      .rec_i         (rec_i),
      .rd_en_i       (stat_rd_en),
      .rd_slot_i     (stat_rd_slot),
      .rd_word_i     (stat_rd_word),
      .rd_data_o     (stat_rd_data),
      .slot_enabled_i(enabled),
      .lock_state_o  (lock_state),
      .lock_event_o  (lock_event),
      .slip_event_o  (slip_event)
  );

  // Weights of each slot's last group
  bg_host_wgt #(
      .CFG     (CFG),
      .null_u_t(null_u_t)
  ) u_wgt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .nullu_valid_i(nullu_valid_i),
      .nullu_i      (nullu_i),
      .rd_en_i      (wgt_rd_en),
      .rd_slot_i    (stat_rd_slot),
      .rd_word_i    (stat_rd_word),
      .rd_data_o    (wgt_rd_data)
  );

  // Ring writer
  bg_host_ring #(
      .CFG  (CFG),
      .rec_t(rec_t)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_valid_i      (bus_valid),
      .bus_req_i        (bus_req),
      .rsp_valid_o      (ring_rsp_valid),
      .rsp_o            (ring_rsp),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready_o),
      .rec_i            (rec_i),
      .pulse_rec_valid_i(pulse_rec_valid_i),
      .pulse_rec_ready_o(pulse_rec_ready_o),
      .pulse_rec_i      (pulse_rec_i),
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
      .thresh_o         (ring_thresh),
      .err_o            (ring_err),
      .ovf_o            (ring_ovf)
  );

`ifndef SYNTHESIS
  a_no_rsp_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {regs_rsp_valid, irq_rsp_valid, ring_rsp_valid, slot_rsp_valid, acq_rsp_valid, null_rsp_valid}
  ))
  else $error("bg_host: two register blocks answered in one cycle");
`endif

endmodule

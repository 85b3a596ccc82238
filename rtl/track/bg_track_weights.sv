// Weight store of the tracking unit: the programmed weights for every window and, with the E
// channel, the weight engine with its adaptive weights, the weights each group used and the
// responses of switch groups. The engine borrows the programmed-weight port in cycles in which the
// pulse path takes no beat.
module bg_track_weights #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned GW_W = 2 * bg_pkg::BG_UWGT_W * bg_pkg::BG_CHANS,
    parameter int unsigned STAT_W = 408,
    parameter int unsigned SIG_S_W = 180,
    parameter int unsigned RESP_W = 4 * bg_track_null_pkg::NULL_RESP_W
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Programmed weights from the config broadcast
    /* verilator lint_off UNUSEDSIGNAL */  // last is not needed
    input  cfgbc_t                                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   cfg_take_i,
    // Weights for the pulse path
    input  logic                                                   weight_re_i,
    input  logic             [                         SLOT_W-1:0] weight_raddr_i,
    input  logic                                                   weight_free_i,
    output logic             [                               31:0] weight0_o,
    output logic             [                               31:0] weight1_o,
    output logic             [                               31:0] weight2_o,
    output bg_pkg::bg_uwgt_t [               bg_pkg::BG_CHANS-1:0] uwgt_o,
    // Published matrices, the fallback limit and the matrix choice
    input  mat_t                                                   mat_i,
    input  logic                                                   mat_valid_i,
    input  logic             [bg_track_null_pkg::NULL_SHIFT_W-1:0] den_e_i,
    input  logic             [               bg_pkg::BG_IDX_W-1:0] m0_i,
    output logic                                                   mat_ident_o,
    // Weights of a waiting first window
    input  logic                                                   req_i,
    input  logic             [                         SLOT_W-1:0] req_slot_i,
    input  logic             [                          SLOTS-1:0] locked_i,
    input  logic             [                          SLOTS-1:0] init_i,
    output logic                                                   done_o,
    output logic                                                   adaptive_o,
    output logic                                                   fallback_o,
    output logic                                                   switch_o,
    // The group's first window, which fixes the group's matrix
    input  logic                                                   first_take_i,
    input  logic                                                   first_need_i,
    input  logic             [                         SLOT_W-1:0] first_slot_i,
    // Signature update from the group engine
    input  logic                                                   sig_cap_i,
    /* verilator lint_off UNUSEDSIGNAL */  // S is the low 180 bits of the group's statistics
    input  logic             [                         STAT_W-1:0] sig_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   sig_upd_i,
    input  logic             [                         SLOT_W-1:0] sig_slot_i,
    input  logic                                                   sig_init_i,
    input  logic                                                   sig_count_i,
    input  logic                                                   sig_clear_i,
    // Weights each group used
    input  logic                                                   gw_we_i,
    input  logic             [                         SLOT_W-1:0] gw_waddr_i,
    input  logic             [                           GW_W-1:0] gw_wdata_i,
    input  logic                                                   gw_re_i,
    input  logic             [                         SLOT_W-1:0] gw_raddr_i,
    output logic             [                           GW_W-1:0] gw_rdata_o,
    output logic             [                         RESP_W-1:0] resp_rdata_o
);

  import bg_pkg::*;

  // Shared read port of the programmed weights
  logic              null_wgt_re;
  logic [SLOT_W-1:0] null_wgt_raddr;
  logic              weight_port_re;
  logic [SLOT_W-1:0] weight_port_raddr;
  logic [       1:0] word_we;

  assign weight_port_re    = weight_re_i || null_wgt_re;
  assign weight_port_raddr = null_wgt_re ? null_wgt_raddr : weight_raddr_i;

  assign word_we[0]        = cfg_take_i && (cfg_i.word == BG_SW_WEIGHT0);
  assign word_we[1]        = cfg_take_i && (cfg_i.word == BG_SW_WEIGHT1);

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(32)
  ) u_weight0_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_we[0]),
      .waddr_i(cfg_i.slot),
      .wdata_i(cfg_i.data),
      .re_i   (weight_port_re),
      .raddr_i(weight_port_raddr),
      .rdata_o(weight0_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(32)
  ) u_weight1_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_we[1]),
      .waddr_i(cfg_i.slot),
      .wdata_i(cfg_i.data),
      .re_i   (weight_port_re),
      .raddr_i(weight_port_raddr),
      .rdata_o(weight1_o)
  );

  // E channel: its programmed weight, the adaptive weights and the weight engine
  if (CFG.e_en) begin : g_null
    logic                    wgt_done;
    logic                    wgt_adaptive;
    logic     [  SLOT_W-1:0] wgt_slot;
    bg_uwgt_t [BG_CHANS-1:0] wgt_u;
    logic                    resp_we;
    logic     [  SLOT_W-1:0] resp_slot;
    logic     [  RESP_W-1:0] resp_wdata;

    bg_ram_tp #(
        .DEPTH(SLOTS),
        .WIDTH(32)
    ) u_weight2_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (word_we[1]),
        .waddr_i(cfg_i.slot),
        .wdata_i(cfg_i.ext),
        .re_i   (weight_port_re),
        .raddr_i(weight_port_raddr),
        .rdata_o(weight2_o)
    );

    bg_ram_tp #(
        .DEPTH(SLOTS),
        .WIDTH($bits(wgt_u))
    ) u_uwgt_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wgt_done && wgt_adaptive),
        .waddr_i(wgt_slot),
        .wdata_i(wgt_u),
        .re_i   (weight_re_i),
        .raddr_i(weight_raddr_i),
        .rdata_o(uwgt_o)
    );

    // Weights each group used, for the weight status after the group
    bg_ram_tp #(
        .DEPTH(SLOTS),
        .WIDTH(GW_W)
    ) u_gw_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (gw_we_i),
        .waddr_i(gw_waddr_i),
        .wdata_i(gw_wdata_i),
        .re_i   (gw_re_i),
        .raddr_i(gw_raddr_i),
        .rdata_o(gw_rdata_o)
    );

    // Responses of each slot's last switch group, for the group engine
    bg_ram_tp #(
        .DEPTH(SLOTS),
        .WIDTH(RESP_W)
    ) u_resp_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (resp_we),
        .waddr_i(resp_slot),
        .wdata_i(resp_wdata),
        .re_i   (gw_re_i),
        .raddr_i(gw_raddr_i),
        .rdata_o(resp_rdata_o)
    );

    bg_track_null #(
        .mat_t  (mat_t),
        .SLOTS  (SLOTS),
        .SLOT_W (SLOT_W),
        .SIG_S_W(SIG_S_W),
        .RESP_W (RESP_W)
    ) u_null (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wgt_re_o    (null_wgt_re),
        .wgt_raddr_o (null_wgt_raddr),
        .wgt_free_i  (weight_free_i),
        .wgt_rdata_i ('{weight0_o, weight1_o, weight2_o}),
        .mat_i       (mat_i),
        .mat_valid_i (mat_valid_i),
        .den_e_i     (den_e_i),
        .m0_i        (m0_i),
        .mat_ident_o (mat_ident_o),
        .req_i       (req_i),
        .req_slot_i  (req_slot_i),
        .locked_i    (locked_i),
        .init_i      (init_i),
        .done_o      (wgt_done),
        .adaptive_o  (wgt_adaptive),
        .fallback_o  (fallback_o),
        .switch_o    (switch_o),
        .done_slot_o (wgt_slot),
        .u_o         (wgt_u),
        .resp_we_o   (resp_we),
        .resp_slot_o (resp_slot),
        .resp_o      (resp_wdata),
        .first_take_i(first_take_i),
        .first_need_i(first_need_i),
        .first_slot_i(first_slot_i),
        .sig_cap_i   (sig_cap_i),
        .sig_s_i     (sig_stat_i[SIG_S_W-1:0]),
        .sig_upd_i   (sig_upd_i),
        .sig_slot_i  (sig_slot_i),
        .sig_init_i  (sig_init_i),
        .sig_count_i (sig_count_i),
        .sig_clear_i (sig_clear_i)
    );

    assign done_o     = wgt_done;
    assign adaptive_o = wgt_adaptive;
  end else begin : g_no_null
    // Programmed weights only
    assign weight2_o      = '0;
    assign uwgt_o         = '0;
    assign gw_rdata_o     = '0;
    assign resp_rdata_o   = '0;
    assign switch_o       = 1'b0;
    assign mat_ident_o    = 1'b1;
    assign done_o         = 1'b0;
    assign adaptive_o     = 1'b0;
    assign fallback_o     = 1'b0;
    assign null_wgt_re    = 1'b0;
    assign null_wgt_raddr = '0;
    logic unused_null;
    assign unused_null = ^{cfg_i.ext, mat_i, mat_valid_i, den_e_i, m0_i, req_i, req_slot_i,
                           locked_i, init_i, first_take_i, first_need_i, first_slot_i, sig_cap_i,
                           sig_stat_i, sig_upd_i, sig_slot_i, sig_init_i, sig_count_i, sig_clear_i,
                           gw_we_i, gw_waddr_i, gw_wdata_i, gw_re_i, gw_raddr_i, weight_free_i};
  end

`ifndef SYNTHESIS
  track_weight_port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(null_wgt_re && weight_re_i))
  else $error("bg_track_weights: weight engine and pulse path read the weights in one cycle");
`endif

endmodule

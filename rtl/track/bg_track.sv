// Tracking unit: per-pulse combining and group accumulation, then one carrier, envelope, SNR and
// lock update per group. The pulse path and the group engine share the accumulator and statistics
// memories; the pulse path has the read ports whenever it needs them and the engine takes the
// cycles in between. A slot's next token waits until the engine has finished its last group. In
// the build with the E channel a weight engine gives slots with NULL set adaptive weights.
module bg_track #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type rsp_t = bg_pkg::bg_corr_rsp_t,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter type glb_t = bg_pkg::bg_glb_t,
    parameter type notch_t = bg_pkg::bg_notch_dly_t,
    parameter type grp_t = bg_pkg::bg_grp_t,
    parameter type ppm_t = bg_pkg::bg_ppm_req_t,
    parameter type amp_t = bg_pkg::bg_amp_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    parameter type nullu_t = bg_pkg::bg_null_u_t
) (
    input logic clk_i,
    input logic rst_ni,
    input rsp_t rsp_i,
    input logic rsp_valid_i,
    output logic rsp_ready_o,
    input cfgbc_t cfg_i,
    input logic cfg_valid_i,
    output logic cfg_ready_o,
    input glb_t glb_i,
    input notch_t notch_i,
    input logic [bg_pkg::BG_SAMPLE_W-1:0] notch_n_i,
    output grp_t grp_o,
    output logic grp_valid_o,
    input logic grp_ready_i,
    output ppm_t ppm_o,
    output logic ppm_valid_o,
    input logic ppm_ready_i,
    output amp_t amp_o,
    output logic amp_valid_o,
    input logic amp_ready_i,
    input mat_t mat_i,
    input logic mat_valid_i,
    output nullu_t nullu_o,
    output logic nullu_valid_o
);

  import bg_pkg::*;

  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned SlotW = BG_SLOT_W;
  localparam int unsigned AccAddrW = SlotW + BG_POINT_W;
  localparam int unsigned Chans = CFG.e_en ? BG_CHANS : BG_LOOPS;
  localparam int unsigned CountW = 5;
  localparam int unsigned JobCountW = $clog2(Slots + 1);

  // Statistics word: Q, then A per channel and part, then S of the E channel's signature
  localparam int unsigned StatQW = 60;
  localparam int unsigned StatSumW = 28;
  localparam int unsigned SigSumW = 30;
  localparam int unsigned SigSW = 2 * BG_CHANS * SigSumW;
  localparam int unsigned StatW = StatQW + 2 * StatSumW * Chans + (CFG.e_en ? SigSW : 0);
  localparam int unsigned GwW = 2 * BG_UWGT_W * BG_CHANS;
  localparam int unsigned RespW = 4 * bg_track_null_pkg::NULL_RESP_W;
  localparam int unsigned TokenW = 243;
  localparam int unsigned StateW = 100;
  localparam int unsigned StateLockBit = 10;

  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [CountW-1:0]    measured;
    logic [CountW-1:0]    blanked;
    logic [CountW-1:0]    lost;
    logic                 cancelled;
    logic [BG_FRAC_W-1:0] sub;
  } job_t;

  // Slot settings
  logic             cfg_take;
  logic [Slots-1:0] data_accum;
  logic [Slots-1:0] null_en;
  logic [      3:0] spacing_mod[Slots];
  logic             slot_re;
  logic [SlotW-1:0] slot_raddr;
  logic [     31:0] loop_word;
  logic [     31:0] lock_word;

  bg_track_settings #(
      .CFG    (CFG),
      .cfgbc_t(cfgbc_t),
      .SLOTS  (Slots),
      .SLOT_W (SlotW)
  ) u_settings (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_ready_o  (cfg_ready_o),
      .cfg_take_o   (cfg_take),
      .data_accum_o (data_accum),
      .null_en_o    (null_en),
      .spacing_mod_o(spacing_mod),
      .slot_re_i    (slot_re),
      .slot_raddr_i (slot_raddr),
      .loop_word_o  (loop_word),
      .lock_word_o  (lock_word)
  );

  // Notch rotation, the set chosen by the start of the beat's window
  notch_t                     notch_pub;
  logic signed [        15:0] rot_re    [Chans];
  logic signed [        15:0] rot_im    [Chans];
  logic        [Chans*32-1:0] rot_wdata;

  for (genvar l = 0; l < Chans; l++) begin : g_rot_wdata
    assign rot_wdata[32*(Chans-1-l)+:32] = {rot_re[l], rot_im[l]};
  end

  bg_track_notch #(
      .notch_t(notch_t),
      .CHANS  (Chans)
  ) u_notch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .notch_i   (notch_i),
      .notch_n_i (notch_n_i),
      .dc_shift_i(glb_i.dc_shift),
      .m0_i      (rsp_i.job.m0),
      .notch_o   (notch_pub),
      .rot_re_o  (rot_re),
      .rot_im_o  (rot_im)
  );

  // Pulse path
  logic                    weight_re;
  logic     [   SlotW-1:0] weight_raddr;
  logic                    wgt_free;
  logic     [        31:0] weight0;
  logic     [        31:0] weight1;
  logic     [        31:0] weight2;
  bg_uwgt_t [         2:0] uwgt;
  logic                    phase_re;
  logic     [   SlotW-1:0] phase_raddr;
  logic     [       127:0] phase_rdata;
  logic                    notch_we;
  logic     [   SlotW-1:0] notch_slot;
  logic                    rot_read;
  logic     [   SlotW-1:0] rot_raddr;
  logic     [Chans*32-1:0] rot_rdata;
  logic                    token_valid;
  logic                    token_busy;
  logic     [   Slots-1:0] pending_q;
  logic     [   Slots-1:0] initialised_q;
  logic                    close_valid;
  logic     [   SlotW-1:0] close_slot;
  logic                    pulse_acc_re;
  logic     [AccAddrW-1:0] pulse_acc_raddr;
  logic     [        63:0] acc_rdata;
  logic                    acc_we;
  logic     [AccAddrW-1:0] acc_waddr;
  logic     [        63:0] acc_wdata;
  logic                    pulse_stat_re;
  logic     [   SlotW-1:0] pulse_stat_raddr;
  logic     [   StatW-1:0] stat_rdata;
  logic                    stat_we;
  logic     [   SlotW-1:0] stat_waddr;
  logic     [   StatW-1:0] stat_wdata;
  logic                    job_push;
  job_t                    job_in;
  logic                    job_in_ready;
  logic                    mat_ident;
  logic                    wgt_req;
  logic                    wgt_done;
  logic                    wgt_adaptive;
  logic                    wgt_fallback;
  logic                    first_take;
  logic                    first_need;
  logic     [   Slots-1:0] group_start;
  logic     [   Slots-1:0] adaptive;
  logic     [   Slots-1:0] fallback;
  logic                    wgt_switch;
  logic     [   Slots-1:0] sig_switch;
  logic     [   RespW-1:0] resp_rdata;
  logic                    gw_we;
  logic     [   SlotW-1:0] gw_waddr;
  logic     [     GwW-1:0] gw_wdata;
  logic     [     GwW-1:0] gw_rdata;

  bg_track_pulse #(
      .CFG       (CFG),
      .rsp_t     (rsp_t),
      .ppm_t     (ppm_t),
      .SLOTS     (Slots),
      .SLOT_W    (SlotW),
      .ACC_ADDR_W(AccAddrW),
      .CHANS     (Chans),
      .STAT_W    (StatW),
      .GW_W      (GwW)
  ) u_pulse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rsp_i          (rsp_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_ready_o    (rsp_ready_o),
      .data_accum_i   (data_accum),
      .spacing_mod_i  (spacing_mod),
      .weight_re_o    (weight_re),
      .weight_raddr_o (weight_raddr),
      .weight_free_o  (wgt_free),
      .weight0_i      (weight0),
      .weight1_i      (weight1),
      .weight2_i      (weight2),
      .uwgt_i         (uwgt),
      .phase_re_o     (phase_re),
      .phase_raddr_o  (phase_raddr),
      .phase_i        (phase_rdata[31:0]),
      .ts_i           (phase_rdata[127:32]),
      .rot_re_i       (rot_re),
      .rot_im_i       (rot_im),
      .notch_we_o     (notch_we),
      .notch_slot_o   (notch_slot),
      .rot_re_o       (rot_read),
      .rot_raddr_o    (rot_raddr),
      .rot_rdata_i    (rot_rdata),
      .null_en_i      (null_en),
      .mat_ident_i    (mat_ident),
      .wgt_req_o      (wgt_req),
      .wgt_done_i     (wgt_done),
      .wgt_adaptive_i (wgt_adaptive),
      .wgt_fallback_i (wgt_fallback),
      .wgt_switch_i   (wgt_switch),
      .first_take_o   (first_take),
      .first_need_o   (first_need),
      .start_o        (group_start),
      .adaptive_o     (adaptive),
      .fallback_o     (fallback),
      .switch_o       (sig_switch),
      .gw_we_o        (gw_we),
      .gw_waddr_o     (gw_waddr),
      .gw_wdata_o     (gw_wdata),
      .token_valid_o  (token_valid),
      .token_busy_i   (token_busy),
      .pending_i      (pending_q),
      .close_valid_o  (close_valid),
      .close_slot_o   (close_slot),
      .acc_re_o       (pulse_acc_re),
      .acc_raddr_o    (pulse_acc_raddr),
      .acc_rdata_i    (acc_rdata),
      .acc_we_o       (acc_we),
      .acc_waddr_o    (acc_waddr),
      .acc_wdata_o    (acc_wdata),
      .stat_re_o      (pulse_stat_re),
      .stat_raddr_o   (pulse_stat_raddr),
      .stat_rdata_i   (stat_rdata),
      .stat_we_o      (stat_we),
      .stat_waddr_o   (stat_waddr),
      .stat_wdata_o   (stat_wdata),
      .job_valid_o    (job_push),
      .job_slot_o     (job_in.slot),
      .job_measured_o (job_in.measured),
      .job_blanked_o  (job_in.blanked),
      .job_lost_o     (job_in.lost),
      .job_cancelled_o(job_in.cancelled),
      .job_sub_o      (job_in.sub),
      .ppm_o          (ppm_o),
      .ppm_valid_o    (ppm_valid_o),
      .ppm_ready_i    (ppm_ready_i)
  );

  // Token store
  logic              token_we;
  logic [ SlotW-1:0] token_waddr;
  logic [TokenW-1:0] token_wdata;
  logic              phase_we;
  logic [ SlotW-1:0] phase_waddr;
  logic [     127:0] phase_wdata;

  bg_track_token #(
      .rsp_t  (rsp_t),
      .SLOT_W (SlotW),
      .TOKEN_W(TokenW)
  ) u_token (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .token_valid_i(token_valid),
      .rsp_i        (rsp_i),
      .busy_o       (token_busy),
      .token_we_o   (token_we),
      .token_waddr_o(token_waddr),
      .token_wdata_o(token_wdata),
      .phase_we_o   (phase_we),
      .phase_waddr_o(phase_waddr),
      .phase_wdata_o(phase_wdata)
  );

  // Closed groups, at most one per slot
  logic job_valid;
  logic [JobCountW-1:0] job_count;
  logic job_full;
  logic job_empty;
  logic job_ready;
  job_t job_out;

  bg_fifo #(
      .T    (job_t),
      .DEPTH(Slots)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_push),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job_out),
      .count_o    (job_count),
      .full_o     (job_full),
      .empty_o    (job_empty)
  );

  // Group engine
  logic   [  TokenW-1:0] token_rdata;
  logic   [  StateW-1:0] state_rdata;
  logic                  state_we;
  logic   [   SlotW-1:0] state_waddr;
  logic   [  StateW-1:0] state_wdata;
  logic                  done;
  logic   [   SlotW-1:0] done_slot;
  logic                  group_acc_req;
  logic   [AccAddrW-1:0] group_acc_addr;
  logic                  group_acc_gnt;
  logic                  group_stat_req;
  logic   [   SlotW-1:0] group_stat_addr;
  logic                  group_stat_gnt;
  notch_t                notch_rdata;
  logic                  sig_cap;
  logic                  sig_upd;
  logic                  sig_init;
  logic                  sig_count;
  logic                  sig_clear;

  bg_track_group #(
      .grp_t         (grp_t),
      .notch_t       (notch_t),
      .amp_t         (amp_t),
      .nullu_t       (nullu_t),
      .CHANS         (Chans),
      .SLOTS         (Slots),
      .SLOT_W        (SlotW),
      .ACC_ADDR_W    (AccAddrW),
      .STAT_W        (StatW),
      .GW_W          (GwW),
      .RESP_W        (RespW),
      .TOKEN_W       (TokenW),
      .STATE_W       (StateW),
      .STATE_LOCK_BIT(StateLockBit)
  ) u_group (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_slot_i     (job_out.slot),
      .job_measured_i (job_out.measured),
      .job_blanked_i  (job_out.blanked),
      .job_lost_i     (job_out.lost),
      .job_cancelled_i(job_out.cancelled),
      .job_sub_i      (job_out.sub),
      .slot_re_o      (slot_re),
      .slot_raddr_o   (slot_raddr),
      .token_i        (token_rdata),
      .loop_word_i    (loop_word),
      .lock_word_i    (lock_word),
      .state_i        (state_rdata),
      .notch_i        (notch_rdata),
      .gw_i           (gw_rdata),
      .adaptive_i     (adaptive),
      .fallback_i     (fallback),
      .switch_i       (sig_switch),
      .resp_i         (resp_rdata),
      .sig_cap_o      (sig_cap),
      .sig_upd_o      (sig_upd),
      .sig_init_o     (sig_init),
      .sig_count_o    (sig_count),
      .sig_clear_o    (sig_clear),
      .state_we_o     (state_we),
      .state_waddr_o  (state_waddr),
      .state_wdata_o  (state_wdata),
      .initialised_i  (initialised_q),
      .done_o         (done),
      .done_slot_o    (done_slot),
      .acc_req_o      (group_acc_req),
      .acc_addr_o     (group_acc_addr),
      .acc_gnt_i      (group_acc_gnt),
      .acc_rdata_i    (acc_rdata),
      .stat_req_o     (group_stat_req),
      .stat_addr_o    (group_stat_addr),
      .stat_gnt_i     (group_stat_gnt),
      .stat_rdata_i   (stat_rdata),
      .grp_o          (grp_o),
      .grp_valid_o    (grp_valid_o),
      .grp_ready_i    (grp_ready_i),
      .amp_o          (amp_o),
      .amp_valid_o    (amp_valid_o),
      .amp_ready_i    (amp_ready_i),
      .nullu_o        (nullu_o),
      .nullu_valid_o  (nullu_valid_o)
  );

  // Group interlock, initialised slots and the lock of each slot's loop state
  logic [Slots-1:0] locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      initialised_q <= '0;
      locked_q      <= '0;
    end else begin
      if (state_we) begin
        locked_q[state_waddr] <= state_wdata[StateLockBit];
      end
      if (done) begin
        pending_q[done_slot]     <= 1'b0;
        initialised_q[done_slot] <= 1'b1;
      end
      if (close_valid) begin
        pending_q[close_slot] <= 1'b1;
      end
    end
  end

  // Shared slot memories
  bg_track_store #(
      .notch_t   (notch_t),
      .SLOTS     (Slots),
      .SLOT_W    (SlotW),
      .ACC_ADDR_W(AccAddrW),
      .CHANS     (Chans),
      .STAT_W    (StatW),
      .TOKEN_W   (TokenW),
      .STATE_W   (StateW)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .acc_we_i          (acc_we),
      .acc_waddr_i       (acc_waddr),
      .acc_wdata_i       (acc_wdata),
      .pulse_acc_re_i    (pulse_acc_re),
      .pulse_acc_raddr_i (pulse_acc_raddr),
      .group_acc_req_i   (group_acc_req),
      .group_acc_addr_i  (group_acc_addr),
      .group_acc_gnt_o   (group_acc_gnt),
      .acc_rdata_o       (acc_rdata),
      .stat_we_i         (stat_we),
      .stat_waddr_i      (stat_waddr),
      .stat_wdata_i      (stat_wdata),
      .pulse_stat_re_i   (pulse_stat_re),
      .pulse_stat_raddr_i(pulse_stat_raddr),
      .group_stat_req_i  (group_stat_req),
      .group_stat_addr_i (group_stat_addr),
      .group_stat_gnt_o  (group_stat_gnt),
      .stat_rdata_o      (stat_rdata),
      .token_we_i        (token_we),
      .token_waddr_i     (token_waddr),
      .token_wdata_i     (token_wdata),
      .phase_we_i        (phase_we),
      .phase_waddr_i     (phase_waddr),
      .phase_wdata_i     (phase_wdata),
      .phase_re_i        (phase_re),
      .phase_raddr_i     (phase_raddr),
      .phase_rdata_o     (phase_rdata),
      .state_we_i        (state_we),
      .state_waddr_i     (state_waddr),
      .state_wdata_i     (state_wdata),
      .notch_we_i        (notch_we),
      .notch_slot_i      (notch_slot),
      .rot_wdata_i       (rot_wdata),
      .notch_i           (notch_pub),
      .rot_re_i          (rot_read),
      .rot_raddr_i       (rot_raddr),
      .rot_rdata_o       (rot_rdata),
      .slot_re_i         (slot_re),
      .slot_raddr_i      (slot_raddr),
      .token_rdata_o     (token_rdata),
      .state_rdata_o     (state_rdata),
      .notch_rdata_o     (notch_rdata)
  );

  // Programmed and adaptive weights, and the weight engine
  bg_track_weights #(
      .CFG    (CFG),
      .cfgbc_t(cfgbc_t),
      .mat_t  (mat_t),
      .SLOTS  (Slots),
      .SLOT_W (SlotW),
      .GW_W   (GwW),
      .STAT_W (StatW),
      .SIG_S_W(SigSW),
      .RESP_W (RespW)
  ) u_weights (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .cfg_take_i    (cfg_take),
      .weight_re_i   (weight_re),
      .weight_raddr_i(weight_raddr),
      .weight_free_i (wgt_free),
      .weight0_o     (weight0),
      .weight1_o     (weight1),
      .weight2_o     (weight2),
      .uwgt_o        (uwgt),
      .mat_i         (mat_i),
      .mat_valid_i   (mat_valid_i),
      .den_e_i       (glb_i.null_cfg.den_e),
      .m0_i          (rsp_i.job.m0),
      .mat_ident_o   (mat_ident),
      .req_i         (wgt_req),
      .req_slot_i    (rsp_i.job.slot),
      .locked_i      (locked_q),
      .init_i        (group_start | ~initialised_q),
      .done_o        (wgt_done),
      .adaptive_o    (wgt_adaptive),
      .fallback_o    (wgt_fallback),
      .switch_o      (wgt_switch),
      .first_take_i  (first_take),
      .first_need_i  (first_need),
      .first_slot_i  (notch_slot),
      .sig_cap_i     (sig_cap),
      .sig_stat_i    (stat_rdata),
      .sig_upd_i     (sig_upd),
      .sig_slot_i    (state_waddr),
      .sig_init_i    (sig_init),
      .sig_count_i   (sig_count),
      .sig_clear_i   (sig_clear),
      .gw_we_i       (gw_we),
      .gw_waddr_i    (gw_waddr),
      .gw_wdata_i    (gw_wdata),
      .gw_re_i       (slot_re),
      .gw_raddr_i    (slot_raddr),
      .gw_rdata_o    (gw_rdata),
      .resp_rdata_o  (resp_rdata)
  );

  // Unused FIFO status and global settings
  logic unused_status;
  assign unused_status = ^{job_count, job_full, job_empty, glb_i};

`ifndef SYNTHESIS
  track_job_fifo_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> job_in_ready)
  else $error("bg_track: closed group pushed into a full job queue");
  track_close_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid |-> !pending_q[close_slot])
  else $error("bg_track: group closed while the slot's previous group is pending");
  track_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_ready_o && !cfg_ready_o)
  else $error("bg_track: ready output during reset");
  track_no_valid_in_reset :
  assert property (@(posedge clk_i)
                   !rst_ni |-> !grp_valid_o && !ppm_valid_o && !amp_valid_o && !nullu_valid_o)
  else $error("bg_track: valid output during reset");
  track_grp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
      grp_o
  ))
  else $error("bg_track: group beat dropped or changed while waiting");
  track_ppm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ppm_valid_o && !ppm_ready_i |=> ppm_valid_o && $stable(
      ppm_o
  ))
  else $error("bg_track: data beat dropped or changed while waiting");
  track_amp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amp_valid_o && !amp_ready_i |=> amp_valid_o && $stable(
      amp_o
  ))
  else $error("bg_track: amplitude beat dropped or changed while waiting");
`endif

endmodule

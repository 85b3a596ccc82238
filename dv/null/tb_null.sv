// Flat ports around bg_null for the C++ harness of dv/null
module tb_null
  import bg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // glb_i.null_cfg; every other field of glb_i is zero
    input  logic [            1:0]       mode_i,
    input  logic [            4:0]       b_i,
    input  logic [            3:0]       shift_i,
    input  logic [            3:0]       l_i,
    input  logic [            5:0]       den_e_i,
    input  logic [            3:0]       k_i,
    input  logic [           16:0]       min_i,
    input  logic                         gate_en_i,
    input  logic [           15:0]       thresh_i,
    input  logic [           11:0]       tail_i,
    input  logic [BG_SAMPLE_W-1:0]       bb_m_i,
    input  logic [            2:0][15:0] bb_re_i,
    input  logic [            2:0][15:0] bb_im_i,
    input  logic                         bb_valid_i,
    input  logic [  BG_SLOT_W-1:0]       gate_slot_i,
    input  logic [   BG_IDX_W-1:0]       gate_first_i,
    input  logic [   BG_IDX_W-1:0]       gate_last_i,
    input  logic [ BG_POWER_W-1:0]       gate_power_i,
    input  logic                         gate_valid_i,
    output logic                         mat_valid_o,
    output logic                         mat_ident_o,
    output logic                         mat_sat_o,
    output logic [   BG_IDX_W-1:0]       mat_m_last_o,
    output logic [            3:0]       mat_k_o,
    output logic [            2:0][15:0] mat_diag_o,
    output logic [            2:0][15:0] mat_off_re_o,
    output logic [            2:0][15:0] mat_off_im_o,
    // Rs in the order of NULL_R
    output logic [            8:0][31:0] stat_r_o,
    output logic                         stat_ident_o,
    output logic                         stat_sat_o,
    output logic [   BG_IDX_W-1:0]       stat_m_last_o,
    output logic [            3:0]       stat_k_o,
    output logic [            2:0][15:0] stat_diag_o,
    output logic [            2:0][15:0] stat_off_re_o,
    output logic [            2:0][15:0] stat_off_im_o,
    output logic [            5:0]       stat_m_exp_o,
    output logic [            3:0]       stat_r_exp_o,
    output logic                         stat_pub_evt_o,
    output logic                         stat_sat_evt_o,
    output logic                         stat_skip_evt_o
);

  bg_glb_t       glb;
  bg_bb_t        bb;
  bg_gate_t      gate;
  bg_null_mat_t  mat;
  bg_null_stat_t stat;

  always_comb begin
    glb                  = '0;
    glb.null_cfg.mode    = bg_null_mode_e'(mode_i);
    glb.null_cfg.b       = b_i;
    glb.null_cfg.shift   = shift_i;
    glb.null_cfg.l       = l_i;
    glb.null_cfg.den_e   = den_e_i;
    glb.null_cfg.k       = k_i;
    glb.null_cfg.min     = min_i;
    glb.null_cfg.gate_en = gate_en_i;
    glb.null_cfg.thresh  = thresh_i;
    glb.null_cfg.tail    = tail_i;
  end

  always_comb begin
    bb          = '0;
    bb.m        = bb_m_i;
    bb.loop0.re = bb_re_i[0];
    bb.loop0.im = bb_im_i[0];
    bb.loop1.re = bb_re_i[1];
    bb.loop1.im = bb_im_i[1];
    bb.loop2.re = bb_re_i[2];
    bb.loop2.im = bb_im_i[2];
  end

  always_comb begin
    gate       = '0;
    gate.slot  = gate_slot_i;
    gate.first = gate_first_i;
    gate.last  = gate_last_i;
    gate.power = gate_power_i;
  end

  bg_null #(
      .CFG   (BG_CFG_DEFAULT),
      .bb_t  (bg_bb_t),
      .glb_t (bg_glb_t),
      .gate_t(bg_gate_t),
      .mat_t (bg_null_mat_t),
      .stat_t(bg_null_stat_t)
  ) u_null (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .glb_i       (glb),
      .bb_i        (bb),
      .bb_valid_i  (bb_valid_i),
      .gate_i      (gate),
      .gate_valid_i(gate_valid_i),
      .mat_o       (mat),
      .mat_valid_o (mat_valid_o),
      .stat_o      (stat)
  );

  assign mat_ident_o   = mat.ident;
  assign mat_sat_o     = mat.sat;
  assign mat_m_last_o  = mat.m_last;
  assign mat_k_o       = mat.k;
  assign stat_ident_o  = stat.mat.ident;
  assign stat_sat_o    = stat.mat.sat;
  assign stat_m_last_o = stat.mat.m_last;
  assign stat_k_o      = stat.mat.k;
  for (genvar c = 0; c < 3; c++) begin : g_chan
    assign mat_diag_o[c]    = mat.diag[c];
    assign mat_off_re_o[c]  = mat.off[c].re;
    assign mat_off_im_o[c]  = mat.off[c].im;
    assign stat_diag_o[c]   = stat.mat.diag[c];
    assign stat_off_re_o[c] = stat.mat.off[c].re;
    assign stat_off_im_o[c] = stat.mat.off[c].im;
    assign stat_r_o[c]      = stat.r_diag[c];
    assign stat_r_o[3+2*c]  = stat.r_off[c].re;
    assign stat_r_o[4+2*c]  = stat.r_off[c].im;
  end
  assign stat_m_exp_o    = stat.m_exp;
  assign stat_r_exp_o    = stat.r_exp;
  assign stat_pub_evt_o  = stat.pub_evt;
  assign stat_sat_evt_o  = stat.sat_evt;
  assign stat_skip_evt_o = stat.skip_evt;

endmodule

// Multiply and reduce datapath of the correlator. A sample shift register feeds 16 complex lanes
// by shifted broadcast; in DELAY mode every lane takes the same coefficient and accumulates its
// own delay point, in the SUM modes each lane takes its tap from the coefficient register and
// the reduction tree adds the lanes of a group, tapped after 4:1, 8:1 or 16:1. Stages: e0 input,
// e1 multiply, e2 complex combine, e3 accumulate or first two tree levels, e4 last two levels.
module bg_corr_engine #(
    localparam int unsigned BeatSums  = 4,
    localparam int unsigned SumCountW = 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Operation into e0
    input  logic                                         in_valid_i,
    input  logic                                         in_delay_i,
    input  bg_pkg::bg_acq_mode_e                         in_mode_i,
    input  bg_pkg::bg_cplx16_t   [         BeatSums-1:0] in_smp_i,
    input  logic                                         in_push_i,
    input  logic                                         in_mac_i,
    input  logic                                         in_first_i,
    input  logic                                         in_dump_i,
    input  logic                 [bg_pkg::BG_CHAN_W-1:0] in_chan_i,
    input  logic                                         in_obank_i,
    input  logic                                         in_done_i,
    input  logic                                         in_tbank_i,
    input  logic                 [ bg_pkg::BG_TAP_W-1:0] in_tap_i,
    input  logic                                         in_sum_i,
    input  logic                                         in_last_i,
    // Coefficient buffer read for DELAY mode, data one cycle after the address
    output logic                                         cf_re_o,
    output logic                                         cf_bank_o,
    output logic                 [ bg_pkg::BG_TAP_W-1:0] cf_tap_o,
    input  bg_pkg::bg_cplx16_t                           cf_i,
    // Coefficient register load for the SUM modes
    input  logic                                         coef_load_i,
    input  bg_pkg::bg_cplx16_t   [ bg_pkg::BG_LANES-1:0] coef_i,
    // DELAY results
    output logic                                         dump_valid_o,
    output logic                 [bg_pkg::BG_CHAN_W-1:0] dump_chan_o,
    output logic                                         dump_bank_o,
    output bg_pkg::bg_cplx40_t   [ bg_pkg::BG_LANES-1:0] dump_acc_o,
    output logic                                         done_o,
    // SUM results
    output logic                                         acq_valid_o,
    output bg_pkg::bg_cplx40_t   [         BeatSums-1:0] acq_sum_o,
    output logic                 [        SumCountW-1:0] acq_count_o,
    output logic                                         acq_last_o
);

  import bg_pkg::*;

  localparam int unsigned Lanes = BG_LANES;
  // DELAY reads the 16 newest entries and the SUM modes read one beat behind, so 17 are enough
  localparam int unsigned SrDepth = Lanes + 1;
  localparam int unsigned ProdW = 2 * BG_BB_W;
  localparam int unsigned CplxW = ProdW + 1;
  localparam int unsigned Tree4W = CplxW + 2;
  localparam int unsigned Tree8W = CplxW + 3;
  localparam int unsigned Tree16W = CplxW + 4;
  localparam int unsigned AccW = BG_ACC_W;

  typedef struct packed {
    logic signed [ProdW-1:0] rr;
    logic signed [ProdW-1:0] ii;
    logic signed [ProdW-1:0] ri;
    logic signed [ProdW-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [CplxW-1:0] re;
    logic signed [CplxW-1:0] im;
  } cplx_t;

  typedef struct packed {
    logic signed [Tree4W-1:0] re;
    logic signed [Tree4W-1:0] im;
  } tree4_t;

  typedef struct packed {
    logic                 delay;
    bg_acq_mode_e         mode;
    logic                 mac;
    logic                 first;
    logic                 dump;
    logic [BG_CHAN_W-1:0] chan;
    logic                 obank;
    logic                 done;
    logic                 emit;
    logic                 last;
  } ctrl_t;

  // Lane operand positions in the shift register
  function automatic int unsigned sample_entry(logic delay, bg_acq_mode_e mode, int unsigned lane);
    if (delay) return lane + 1;
    unique case (mode)
      BG_ACQ_SUM16: return lane;
      BG_ACQ_SUM8: return 7 + (lane >> 3) + (lane & 7);
      default: return 9 + (lane >> 2) + (lane & 3);
    endcase
  endfunction

  function automatic int unsigned coef_entry(bg_acq_mode_e mode, int unsigned lane);
    unique case (mode)
      BG_ACQ_SUM16: return lane;
      BG_ACQ_SUM8: return lane & 7;
      default: return lane & 3;
    endcase
  endfunction

  // e0: input register
  logic e0_valid_q;
  ctrl_t e0_ctrl_q;
  logic e0_push_q;
  logic e0_tbank_q;
  logic [BG_TAP_W-1:0] e0_tap_q;
  bg_cplx16_t [BeatSums-1:0] e0_smp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e0_valid_q <= 1'b0;
    end else begin
      e0_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      e0_ctrl_q.delay <= in_delay_i;
      e0_ctrl_q.mode <= in_mode_i;
      e0_ctrl_q.mac <= in_mac_i;
      e0_ctrl_q.first <= in_first_i;
      e0_ctrl_q.dump <= in_dump_i;
      e0_ctrl_q.chan <= in_chan_i;
      e0_ctrl_q.obank <= in_obank_i;
      e0_ctrl_q.done <= in_done_i;
      e0_ctrl_q.emit <= in_sum_i;
      e0_ctrl_q.last <= in_last_i;
      e0_push_q <= in_push_i;
      e0_tbank_q <= in_tbank_i;
      e0_tap_q <= in_tap_i;
      e0_smp_q <= in_smp_i;
    end
  end

  assign cf_re_o   = e0_valid_q && e0_ctrl_q.mac;
  assign cf_bank_o = e0_tbank_q;
  assign cf_tap_o  = e0_tap_q;

  // Shift register and coefficient register
  bg_cplx16_t [SrDepth-1:0] sr_q;
  bg_cplx16_t [  Lanes-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    if (e0_valid_q && e0_push_q) begin
      if (e0_ctrl_q.delay || (e0_ctrl_q.mode == BG_ACQ_SUM16)) begin
        for (int e = 0; e < SrDepth - 1; e++) sr_q[e] <= sr_q[e+1];
        sr_q[SrDepth-1] <= e0_smp_q[0];
      end else if (e0_ctrl_q.mode == BG_ACQ_SUM8) begin
        for (int e = 0; e < SrDepth - 2; e++) sr_q[e] <= sr_q[e+2];
        for (int q = 0; q < 2; q++) sr_q[SrDepth-2+q] <= e0_smp_q[q];
      end else begin
        for (int e = 0; e < SrDepth - 4; e++) sr_q[e] <= sr_q[e+4];
        for (int q = 0; q < 4; q++) sr_q[SrDepth-4+q] <= e0_smp_q[q];
      end
    end
    if (coef_load_i) coef_q <= coef_i;
  end

  // e1: multiply
  logic  e1_valid_q;
  ctrl_t e1_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= e0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e0_valid_q) e1_ctrl_q <= e0_ctrl_q;
  end

  bg_cplx16_t [Lanes-1:0] lane_x;
  bg_cplx16_t [Lanes-1:0] lane_c;
  logic e1_work;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_x[lane] = sr_q[sample_entry(e1_ctrl_q.delay, e1_ctrl_q.mode, lane)];
      lane_c[lane] = e1_ctrl_q.delay ? cf_i : coef_q[coef_entry(e1_ctrl_q.mode, lane)];
    end
  end

  assign e1_work = e1_valid_q && (e1_ctrl_q.delay ? e1_ctrl_q.mac : e1_ctrl_q.emit);

  prod_t [Lanes-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    if (e1_work) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        prod_q[lane].rr <= $signed(lane_x[lane].re) * $signed(lane_c[lane].re);
        prod_q[lane].ii <= $signed(lane_x[lane].im) * $signed(lane_c[lane].im);
        prod_q[lane].ri <= $signed(lane_x[lane].re) * $signed(lane_c[lane].im);
        prod_q[lane].ir <= $signed(lane_x[lane].im) * $signed(lane_c[lane].re);
      end
    end
  end

  // e2: complex combine
  logic e2_valid_q;
  ctrl_t e2_ctrl_q;
  logic e2_work_q;
  cplx_t [Lanes-1:0] cplx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_work_q  <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q;
      e2_work_q  <= e1_work;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) e2_ctrl_q <= e1_ctrl_q;
    if (e2_work_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        cplx_q[lane].re <= CplxW'(prod_q[lane].rr) - CplxW'(prod_q[lane].ii);
        cplx_q[lane].im <= CplxW'(prod_q[lane].ri) + CplxW'(prod_q[lane].ir);
      end
    end
  end

  // e3: accumulate, or reduce 16 lanes to 4
  logic e3_valid_q;
  ctrl_t e3_ctrl_q;
  logic e3_work_q;
  bg_cplx40_t [Lanes-1:0] acc_q;
  tree4_t [3:0] tree4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_work_q  <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
      e3_work_q  <= e2_work_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) e3_ctrl_q <= e2_ctrl_q;
  end

  // The ctrl of e3 and the lane data of e3 belong to the same operation: both moved from e2
  always_ff @(posedge clk_i) begin
    if (e3_work_q && e3_ctrl_q.delay) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (e3_ctrl_q.first) begin
          acc_q[lane].re <= AccW'(cplx_q[lane].re);
          acc_q[lane].im <= AccW'(cplx_q[lane].im);
        end else begin
          acc_q[lane].re <= acc_q[lane].re + AccW'(cplx_q[lane].re);
          acc_q[lane].im <= acc_q[lane].im + AccW'(cplx_q[lane].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_work_q && !e3_ctrl_q.delay) begin
      for (int group = 0; group < 4; group++) begin
        tree4_q[group].re <= (Tree4W'(cplx_q[4*group].re) + Tree4W'(cplx_q[4*group+1].re))
                             + (Tree4W'(cplx_q[4*group+2].re) + Tree4W'(cplx_q[4*group+3].re));
        tree4_q[group].im <= (Tree4W'(cplx_q[4*group].im) + Tree4W'(cplx_q[4*group+1].im))
                             + (Tree4W'(cplx_q[4*group+2].im) + Tree4W'(cplx_q[4*group+3].im));
      end
    end
  end

  // e4: results
  logic  e4_valid_q;
  ctrl_t e4_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_valid_q) e4_ctrl_q <= e3_ctrl_q;
  end

  assign dump_valid_o = e4_valid_q && e4_ctrl_q.delay && e4_ctrl_q.dump;
  assign dump_chan_o = e4_ctrl_q.chan;
  assign dump_bank_o = e4_ctrl_q.obank;
  assign dump_acc_o = acc_q;
  assign done_o = e4_valid_q && e4_ctrl_q.delay && e4_ctrl_q.done;

  // Last two tree levels
  logic signed [ Tree8W-1:0] tree8_re  [2];
  logic signed [ Tree8W-1:0] tree8_im  [2];
  logic signed [Tree16W-1:0] tree16_re;
  logic signed [Tree16W-1:0] tree16_im;

  always_comb begin
    for (int pair = 0; pair < 2; pair++) begin
      tree8_re[pair] = Tree8W'(tree4_q[2*pair].re) + Tree8W'(tree4_q[2*pair+1].re);
      tree8_im[pair] = Tree8W'(tree4_q[2*pair].im) + Tree8W'(tree4_q[2*pair+1].im);
    end
    tree16_re = Tree16W'(tree8_re[0]) + Tree16W'(tree8_re[1]);
    tree16_im = Tree16W'(tree8_im[0]) + Tree16W'(tree8_im[1]);
  end

  always_comb begin
    acq_sum_o   = '0;
    acq_count_o = '0;
    if (e4_ctrl_q.emit) begin
      unique case (e4_ctrl_q.mode)
        BG_ACQ_SUM16: begin
          acq_count_o = 3'd1;
          acq_sum_o[0].re = AccW'(tree16_re);
          acq_sum_o[0].im = AccW'(tree16_im);
        end
        BG_ACQ_SUM8: begin
          acq_count_o = 3'd2;
          for (int q = 0; q < 2; q++) begin
            acq_sum_o[q].re = AccW'(tree8_re[q]);
            acq_sum_o[q].im = AccW'(tree8_im[q]);
          end
        end
        default: begin
          acq_count_o = 3'd4;
          for (int q = 0; q < 4; q++) begin
            acq_sum_o[q].re = AccW'(tree4_q[q].re);
            acq_sum_o[q].im = AccW'(tree4_q[q].im);
          end
        end
      endcase
    end
  end

  // First and mac are spent by e3
  logic unused_ctrl;
  assign unused_ctrl = e4_ctrl_q.first ^ e4_ctrl_q.mac;

  assign acq_valid_o = e4_valid_q && !e4_ctrl_q.delay && (e4_ctrl_q.emit || e4_ctrl_q.last);
  assign acq_last_o  = e4_ctrl_q.last;

`ifndef SYNTHESIS
  // Assertions
  a_mac_with_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_delay_i && in_mac_i |-> in_push_i)
  else $error("bg_corr_engine: multiply without a sample");
  a_coef_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_load_i |-> !(e0_valid_q && !e0_ctrl_q.delay))
  else $error("bg_corr_engine: coefficient load under a sum operation");
`endif

endmodule

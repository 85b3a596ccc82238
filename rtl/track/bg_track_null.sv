// Weight engine of the tracking unit. It keeps the current and previous null matrix, and computes
// a slot's minimum variance distortionless weights while the slot's first window waits at the pulse
// path's input. The products run through bg_track_null_product and the reciprocal through the
// library divider, and this module normalizes between the steps and makes the fallback decision.
// The programmed weights are read through the pulse path's weight port together with the slot's
// signature from bg_track_null_signature, which the group engine updates after each group.
module bg_track_null #(
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned SIG_S_W = 180
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Programmed weights through the pulse path's read port, when it is free
    output logic                                    wgt_re_o,
    output logic             [          SLOT_W-1:0] wgt_raddr_o,
    input  logic                                    wgt_free_i,
    input  logic             [                31:0] wgt_rdata_i [3],
    // Published matrices and the fallback limit
    input  mat_t                                    mat_i,
    input  logic                                    mat_valid_i,
    input  logic             [                 5:0] den_e_i,
    // Matrix choice for the beat at the pulse path's input
    input  logic             [bg_pkg::BG_IDX_W-1:0] m0_i,
    output logic                                    mat_ident_o,
    // Weights of a waiting first window
    input  logic                                    req_i,
    input  logic             [          SLOT_W-1:0] req_slot_i,
    input  logic             [           SLOTS-1:0] locked_i,
    input  logic             [           SLOTS-1:0] init_i,
    output logic                                    done_o,
    output logic                                    adaptive_o,
    output logic                                    fallback_o,
    output logic             [          SLOT_W-1:0] done_slot_o,
    output bg_pkg::bg_uwgt_t [                 2:0] u_o,
    // The group's first window, which fixes the group's matrix
    input  logic                                    first_take_i,
    input  logic                                    first_need_i,
    input  logic             [          SLOT_W-1:0] first_slot_i,
    // Signature update from the group engine
    input  logic                                    sig_cap_i,
    input  logic             [         SIG_S_W-1:0] sig_s_i,
    input  logic                                    sig_upd_i,
    input  logic             [          SLOT_W-1:0] sig_slot_i,
    input  logic                                    sig_init_i,
    input  logic                                    sig_coast_i
);

  import bg_pkg::*;

  localparam int unsigned Parts = 6;
  localparam int unsigned SigW = 32;
  localparam int unsigned NsigW = 16;
  localparam int unsigned AccW = 42;

  // Operand widths
  localparam int unsigned WeightW = 16;
  localparam int unsigned AlphaW = 16;
  localparam int unsigned BetaW = 18;
  localparam int unsigned NuW = 18;
  localparam int unsigned FW = 19;
  localparam int unsigned FracF = 18;
  localparam int unsigned DnW = 18;
  localparam int unsigned RecW = 19;
  localparam int unsigned DivNumW = 36;
  localparam logic [DivNumW-1:0] RecNum = DivNumW'(1) << (DivNumW - 1);
  localparam logic signed [AccW-1:0] UMax = AccW'((1 << (BG_UWGT_W - 1)) - 1);
  localparam logic signed [AccW-1:0] UMin = -AccW'(1 << (BG_UWGT_W - 1));

  // Section ends of the product schedule in bg_track_null_product
  localparam logic [5:0] EndB = 6'd42;
  localparam logic [5:0] EndD = 6'd48;
  localparam logic [5:0] EndF = 6'd50;
  localparam logic [5:0] EndU = 6'd62;

  localparam logic [BG_IDX_W-1:0] Lead = BG_IDX_W'(39);

  typedef enum logic [3:0] {
    NullIdle,
    NullRead,
    NullLoad,
    NullShift,
    NullAlpha,
    NullIssue,
    NullDrain,
    NullBeta,
    NullDen,
    NullNorm,
    NullDiv,
    NullDivWait,
    NullF,
    NullRound,
    NullCheck,
    NullDone
  } null_state_e;

  // Bits needed beyond the sign: a value fits in n + 1 signed bits when this is at most n
  function automatic logic [5:0] magnitude_bits(logic [AccW-1:0] folded);
    logic [5:0] bits;
    bits = '0;
    for (int i = 0; i < AccW; i++) begin
      if (folded[i]) bits = 6'(i + 1);
    end
    return bits;
  endfunction

  function automatic logic [AccW-1:0] fold(logic signed [AccW-1:0] value);
    return value ^ {AccW{value[AccW-1]}};
  endfunction

  function automatic mat_t ident_mat();
    mat_t mat;
    mat       = '0;
    mat.ident = 1'b1;
    for (int c = 0; c < BG_CHANS; c++) begin
      mat.diag[c] = BG_NULL_W'(16384);
    end
    return mat;
  endfunction

  // Matrices
  mat_t                cur_q;
  mat_t                prev_q;
  logic [BG_IDX_W-1:0] cur_lead_q;
  logic [BG_IDX_W-1:0] choice_diff;
  logic                take_cur;
  mat_t                chosen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q      <= ident_mat();
      prev_q     <= ident_mat();
      cur_lead_q <= Lead;
    end else if (mat_valid_i) begin
      cur_q      <= mat_i;
      prev_q     <= cur_q;
      cur_lead_q <= Lead - mat_i.m_last;
    end
  end

  // The newest matrix with m_last < m0 + 40
  assign choice_diff = m0_i + cur_lead_q;
  assign take_cur    = !choice_diff[BG_IDX_W-1];
  assign chosen      = take_cur ? cur_q : prev_q;
  assign mat_ident_o = chosen.ident;

  // Computation
  null_state_e               state_q;
  logic        [ SLOT_W-1:0] slot_q;
  mat_t                      mat_q;
  logic                      locked_q;
  logic                      init_q;
  logic signed [   SigW-1:0] sig_q       [Parts];
  logic signed [WeightW-1:0] w_q         [Parts];
  logic        [  NsigW-1:0] nsig_q;
  logic signed [ AlphaW-1:0] alpha_q     [Parts];
  logic signed [  BetaW-1:0] beta_q      [Parts];
  logic signed [    NuW-1:0] nu_q        [    2];
  logic signed [     FW-1:0] f_q         [    2];
  logic        [        5:0] sn_q;
  logic        [        5:0] e_q;
  logic        [    DnW-1:0] dn_q;
  logic        [   RecW-1:0] rec_q;
  logic signed [   AccW-1:0] u_wide_q    [Parts];
  logic        [        5:0] index_q;
  logic        [        5:0] issue_end_q;
  logic        [        2:0] inflight_q;
  logic                      adaptive_q;
  logic                      fallback_q;
  bg_uwgt_t    [        2:0] u_q;
  logic                      read_free;

  // Signature store
  logic signed [   SigW-1:0] sig_rdata   [Parts];
  logic        [  NsigW-1:0] nsig_rdata;

  bg_track_null_signature #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .PARTS  (Parts),
      .SIG_S_W(SIG_S_W)
  ) u_signature (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .first_take_i(first_take_i),
      .first_slot_i(first_slot_i),
      .first_k_i   (first_need_i ? mat_q.k : chosen.k),
      .cap_i       (sig_cap_i),
      .s_i         (sig_s_i),
      .upd_i       (sig_upd_i),
      .upd_slot_i  (sig_slot_i),
      .init_i      (sig_init_i),
      .coast_i     (sig_coast_i),
      .read_wait_i (state_q == NullRead),
      .read_slot_i (slot_q),
      .port_free_i (wgt_free_i),
      .read_free_o (read_free),
      .sig_o       (sig_rdata),
      .nsig_o      (nsig_rdata)
  );

  // The signature and the weights are read in the same cycle
  assign wgt_re_o    = (state_q == NullRead && read_free);
  assign wgt_raddr_o = slot_q;

  // Products
  logic                   issue;
  logic                   mul_valid;
  logic signed [AccW-1:0] part_sum  [Parts];
  logic signed [AccW-1:0] num_sum   [    2];
  logic signed [AccW-1:0] den_sum;
  logic signed [AccW-1:0] f_sum     [    2];

  assign issue = (state_q == NullIssue);

  bg_track_null_product #(
      .mat_t   (mat_t),
      .PARTS   (Parts),
      .WEIGHT_W(WeightW),
      .ALPHA_W (AlphaW),
      .BETA_W  (BetaW),
      .NU_W    (NuW),
      .F_W     (FW),
      .REC_W   (RecW),
      .ACC_W   (AccW)
  ) u_product (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .index_i      (index_q),
      .clear_all_i  (state_q == NullShift),
      .clear_parts_i(state_q == NullF),
      .mat_i        (mat_q),
      .w_i          (w_q),
      .alpha_i      (alpha_q),
      .beta_i       (beta_q),
      .nu_i         (nu_q),
      .f_i          (f_q),
      .rec_i        (rec_q),
      .valid_o      (mul_valid),
      .part_o       (part_sum),
      .num_o        (num_sum),
      .den_o        (den_sum),
      .f_sum_o      (f_sum)
  );

  // Divider for rec = floor(2^35 / dn)
  logic            div_req_ready;
  logic            div_rsp_valid;
  logic [RecW-1:0] div_quo;
  logic [ DnW-1:0] div_rem;
  logic            div_zero;
  logic            div_overflow;
  logic            div_tag;

  bg_div #(
      .NUM_W (DivNumW),
      .DEN_W (DnW),
      .QUO_W (RecW),
      .FRAC_W(0),
      .TAG_T (logic)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (state_q == NullDiv),
      .req_ready_o   (div_req_ready),
      .req_num_i     (RecNum),
      .req_den_i     (dn_q),
      .req_tag_i     (1'b0),
      .rsp_valid_o   (div_rsp_valid),
      .rsp_ready_i   (1'b1),
      .rsp_quo_o     (div_quo),
      .rsp_rem_o     (div_rem),
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (div_tag)
  );

  // Shifts and normalisation
  logic        [AccW-1:0] sig_fold;
  logic        [AccW-1:0] b_fold;
  logic        [AccW-1:0] num_fold;
  logic        [     5:0] sh;
  logic        [     5:0] sb;
  logic        [     5:0] sn;
  logic        [     5:0] den_bits;
  logic                   den_low;
  logic                   alpha_zero;
  logic signed [     6:0] shift_t;
  logic                   valid_sig;

  always_comb begin
    sig_fold = '0;
    b_fold   = '0;
    for (int i = 0; i < Parts; i++) begin
      sig_fold = sig_fold | fold(AccW'(sig_q[i]));
      b_fold   = b_fold | fold(part_sum[i]);
    end
    num_fold = fold(num_sum[0]) | fold(num_sum[1]);
  end

  assign sh = (magnitude_bits(
      sig_fold
  ) > 6'(AlphaW - 1)) ? magnitude_bits(
      sig_fold
  ) - 6'(AlphaW - 1) : '0;
  assign sb = (magnitude_bits(
      b_fold
  ) > 6'(BetaW - 1)) ? magnitude_bits(
      b_fold
  ) - 6'(BetaW - 1) : '0;
  assign sn = (magnitude_bits(
      num_fold
  ) > 6'(NuW - 1)) ? magnitude_bits(
      num_fold
  ) - 6'(NuW - 1) : '0;
  assign den_bits = magnitude_bits(den_sum);
  // den < 2^DEN_E, a negative den included
  assign den_low = den_sum[AccW-1] || (den_bits <= den_e_i);
  assign shift_t = 7'(e_q) - 7'(sn_q);
  assign valid_sig = !init_q && (nsig_q >= (NsigW'(1) << mat_q.k));

  always_comb begin
    alpha_zero = 1'b1;
    for (int i = 0; i < Parts; i++) begin
      if (alpha_q[i] != '0) alpha_zero = 1'b0;
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= NullIdle;
      index_q    <= '0;
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 3'(issue) - 3'(mul_valid);
      case (state_q)
        NullIdle:  if (req_i) state_q <= NullRead;
        NullRead:  if (read_free) state_q <= NullLoad;
        NullLoad:  state_q <= NullShift;
        NullShift: begin
          state_q <= (mat_q.sat || !locked_q || !valid_sig) ? NullDone : NullAlpha;
        end
        NullAlpha: begin
          index_q     <= '0;
          issue_end_q <= EndB;
          state_q     <= alpha_zero ? NullDone : NullIssue;
        end
        NullIssue: begin
          index_q <= index_q + 1'b1;
          if (index_q + 1'b1 == issue_end_q) state_q <= NullDrain;
        end
        NullDrain: begin
          if (inflight_q == '0 && !mul_valid) begin
            case (index_q)
              EndB:    state_q <= NullBeta;
              EndD:    state_q <= NullDen;
              EndF:    state_q <= NullF;
              default: state_q <= NullRound;
            endcase
          end
        end
        NullBeta: begin
          issue_end_q <= EndD;
          state_q     <= NullIssue;
        end
        NullDen:   state_q <= den_low ? NullDone : NullNorm;
        NullNorm:  state_q <= NullDiv;
        NullDiv:   if (div_req_ready) state_q <= NullDivWait;
        NullDivWait: begin
          if (div_rsp_valid) begin
            issue_end_q <= EndF;
            state_q     <= NullIssue;
          end
        end
        NullF: begin
          issue_end_q <= EndU;
          state_q     <= (shift_t < 7'sd1) ? NullDone : NullIssue;
        end
        NullRound: state_q <= NullCheck;
        NullCheck: state_q <= NullDone;
        NullDone:  state_q <= NullIdle;
        default:   state_q <= NullIdle;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    case (state_q)
      NullIdle: begin
        if (req_i) begin
          slot_q     <= req_slot_i;
          mat_q      <= chosen;
          locked_q   <= locked_i[req_slot_i];
          init_q     <= init_i[req_slot_i];
          adaptive_q <= 1'b0;
          fallback_q <= 1'b1;
        end
      end
      NullLoad: begin
        for (int i = 0; i < Parts; i++) begin
          sig_q[i] <= sig_rdata[i];
        end
        nsig_q <= nsig_rdata;
        for (int l = 0; l < BG_CHANS; l++) begin
          w_q[2*l]   <= wgt_rdata_i[l][WeightW-1:0];
          w_q[2*l+1] <= wgt_rdata_i[l][2*WeightW-1:WeightW];
        end
      end
      NullShift: begin
        for (int i = 0; i < Parts; i++) begin
          alpha_q[i] <= AlphaW'(sig_q[i] >>> sh);
        end
      end
      NullBeta: begin
        for (int i = 0; i < Parts; i++) begin
          beta_q[i] <= BetaW'(part_sum[i] >>> sb);
        end
        nu_q[0] <= NuW'(num_sum[0] >>> sn);
        nu_q[1] <= NuW'(num_sum[1] >>> sn);
        sn_q    <= sn;
      end
      NullDen: e_q <= den_bits - 6'd1;
      NullNorm: begin
        if (e_q >= 6'(DnW - 1)) begin
          dn_q <= DnW'(den_sum >>> (e_q - 6'(DnW - 1)));
        end else begin
          dn_q <= DnW'(den_sum <<< (6'(DnW - 1) - e_q));
        end
      end
      NullDivWait: if (div_rsp_valid) rec_q <= div_quo;
      NullF: begin
        // f = rnd(nu rec, 18); the product engine clears the u accumulators meanwhile
        f_q[0] <= FW'((f_sum[0] + AccW'(1 << (FracF - 1))) >>> FracF);
        f_q[1] <= FW'((f_sum[1] + AccW'(1 << (FracF - 1))) >>> FracF);
      end
      NullRound: begin
        for (int i = 0; i < Parts; i++) begin
          u_wide_q[i] <= (part_sum[i] + (AccW'(1) <<< (shift_t[5:0] - 6'd1))) >>> shift_t[5:0];
        end
      end
      NullCheck: begin
        adaptive_q <= 1'b1;
        fallback_q <= 1'b0;
        for (int i = 0; i < Parts; i++) begin
          if (u_wide_q[i] > UMax || u_wide_q[i] < UMin) begin
            adaptive_q <= 1'b0;
            fallback_q <= 1'b1;
          end
        end
        for (int l = 0; l < BG_CHANS; l++) begin
          u_q[l].re <= u_wide_q[2*l][BG_UWGT_W-1:0];
          u_q[l].im <= u_wide_q[2*l+1][BG_UWGT_W-1:0];
        end
      end
      default: ;
    endcase
  end

  assign done_o      = (state_q == NullDone);
  assign adaptive_o  = adaptive_q;
  assign fallback_o  = fallback_q;
  assign done_slot_o = slot_q;
  assign u_o         = u_q;

  // Unused divider outputs
  logic unused_div;
  assign unused_div = ^{div_rem, div_zero, div_overflow, div_tag};

`ifndef SYNTHESIS
  null_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
  null_div_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   div_rsp_valid |-> !div_overflow && !div_zero);
  null_norm_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == NullDiv |-> dn_q[DnW-1]);
  null_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q != NullIdle |-> req_i && req_slot_i == slot_q);
  null_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 3'd3);
`endif

endmodule

// Weight engine of the tracking unit. It keeps the two newest null matrices and each slot's
// signature, and computes a nulling group's minimum variance weights while the group's first window
// waits, for the measured signature or for the programmed weights' look direction. A switch group
// first runs a pass over the signature for the two responses whose phase difference the group
// engine takes out of the carrier loop.
module bg_track_null
  import bg_track_null_pkg::*;
#(
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned SIG_S_W = 180,
    parameter int unsigned RESP_W = 4 * NULL_RESP_W
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Programmed weights through the pulse path's read port, when it is free
    output logic                                    wgt_re_o,
    output logic             [          SLOT_W-1:0] wgt_raddr_o,
    input  logic                                    wgt_free_i,
    input  logic             [                31:0] wgt_rdata_i [bg_pkg::BG_CHANS],
    // Published matrices and the fallback limit
    input  mat_t                                    mat_i,
    input  logic                                    mat_valid_i,
    input  logic             [    NULL_SHIFT_W-1:0] den_e_i,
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
    output logic                                    switch_o,
    output logic             [          SLOT_W-1:0] done_slot_o,
    output bg_pkg::bg_uwgt_t [bg_pkg::BG_CHANS-1:0] u_o,
    // Responses of a switch group, new then old
    output logic                                    resp_we_o,
    output logic             [          SLOT_W-1:0] resp_slot_o,
    output logic             [          RESP_W-1:0] resp_o,
    // The group's first window, which fixes the group's matrix
    input  logic                                    first_take_i,
    input  logic                                    first_need_i,
    input  logic             [          SLOT_W-1:0] first_slot_i,
    // Signature rules of a group from the group engine
    input  logic                                    sig_cap_i,
    input  logic             [         SIG_S_W-1:0] sig_s_i,
    input  logic                                    sig_upd_i,
    input  logic             [          SLOT_W-1:0] sig_slot_i,
    input  logic                                    sig_init_i,
    input  logic                                    sig_count_i,
    input  logic                                    sig_clear_i
);

  import bg_pkg::*;

  localparam int unsigned Parts = NULL_PARTS;
  localparam int unsigned SigW = NULL_SIG_W;
  localparam int unsigned NsigW = NULL_NSIG_W;
  localparam int unsigned SigRamW = Parts * SigW + NsigW;
  localparam int unsigned OpW = NULL_OP_W;
  localparam int unsigned ProdW = 2 * OpW;
  localparam int unsigned AccW = NULL_ACC_W;
  localparam int unsigned Accs = NULL_ACCS;
  localparam int unsigned IndexW = NULL_INDEX_W;
  localparam int unsigned DestW = NULL_DEST_W;
  localparam int unsigned ShiftW = NULL_SHIFT_W;
  localparam int unsigned RespW = NULL_RESP_W;
  localparam int unsigned InflightW = 3;
  localparam logic [BG_IDX_W-1:0] Lead = BG_IDX_W'(39);

  // Operand widths, the rounding of f, the divider and the range of a weight
  localparam int unsigned WeightW = NULL_WEIGHT_W;
  localparam int unsigned AlphaW = NULL_ALPHA_W;
  localparam int unsigned BetaW = NULL_BETA_W;
  localparam int unsigned NuW = NULL_NU_W;
  localparam int unsigned FW = NULL_F_W;
  localparam int unsigned RecW = NULL_REC_W;
  localparam int unsigned FracF = 18;
  localparam int unsigned DnW = 18;
  localparam int unsigned DivNumW = 36;
  localparam logic [DivNumW-1:0] RecNum = DivNumW'(1) << (DivNumW - 1);
  localparam logic signed [AccW-1:0] UMax = AccW'((1 << (BG_UWGT_W - 1)) - 1);
  localparam logic signed [AccW-1:0] UMin = -AccW'(1 << (BG_UWGT_W - 1));

  typedef enum logic [4:0] {
    NullIdle,
    NullRead,
    NullLoad,
    NullSource,
    NullShift,
    NullAlpha,
    NullIssue,
    NullDrain,
    NullBeta,
    NullResp,
    NullDen,
    NullNorm,
    NullDiv,
    NullDivWait,
    NullF,
    NullRound,
    NullCheck,
    NullDone
  } null_state_e;

  function automatic mat_t ident_mat();
    mat_t mat;
    mat       = '0;
    mat.ident = 1'b1;
    for (int c = 0; c < BG_CHANS; c++) begin
      mat.diag[c] = BG_NULL_IDENT_DIAG;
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
  null_state_e                 state_q;
  logic        [   SLOT_W-1:0] slot_q;
  logic                        locked_q;
  logic                        init_q;
  logic signed [     SigW-1:0] sig_q       [Parts];
  logic signed [  WeightW-1:0] w_q         [Parts];
  logic        [    NsigW-1:0] nsig_q;
  logic                        measured_q;
  logic                        switch_q;
  logic                        look_sig_q;
  logic                        resp_pass_q;
  logic signed [     SigW-1:0] look        [Parts];
  logic signed [   AlphaW-1:0] alpha_q     [Parts];
  logic signed [    BetaW-1:0] beta_q      [Parts];
  logic signed [      NuW-1:0] nu_q        [    2];
  logic signed [       FW-1:0] f_q         [    2];
  logic        [   ShiftW-1:0] sn_q;
  logic        [   ShiftW-1:0] e_q;
  logic        [      DnW-1:0] dn_q;
  logic        [     RecW-1:0] rec_q;
  logic signed [     AccW-1:0] acc_q       [ Accs];
  logic signed [     AccW-1:0] u_wide_q    [Parts];
  logic        [   IndexW-1:0] index_q;
  logic        [   IndexW-1:0] issue_end_q;
  logic        [InflightW-1:0] inflight_q;
  logic                        adaptive_q;
  logic                        fallback_q;
  bg_uwgt_t    [ BG_CHANS-1:0] u_q;
  logic signed [    RespW-1:0] resp_m_q    [    2];
  logic signed [    RespW-1:0] resp_s_q    [    2];
  logic                        resp_we_q;
  logic        [    SLOTS-1:0] src_q;
  logic                        measured;
  logic                        switching;

  // Signature store
  mat_t                        mat_q;
  logic        [  SigRamW-1:0] sig_rdata;
  logic                        read_free;

  bg_track_null_sig #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .SIG_S_W(SIG_S_W),
      .WORD_W (SigRamW)
  ) u_sig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .first_take_i(first_take_i),
      .first_slot_i(first_slot_i),
      .first_k_i   (first_need_i ? mat_q.k : chosen.k),
      .sig_cap_i   (sig_cap_i),
      .sig_s_i     (sig_s_i),
      .sig_upd_i   (sig_upd_i),
      .sig_slot_i  (sig_slot_i),
      .sig_init_i  (sig_init_i),
      .sig_count_i (sig_count_i),
      .sig_clear_i (sig_clear_i),
      .read_req_i  (state_q == NullRead),
      .read_slot_i (slot_q),
      .wgt_free_i  (wgt_free_i),
      .read_free_o (read_free),
      .rdata_o     (sig_rdata)
  );

  // The signature and the weights are read in the same cycle
  assign wgt_re_o    = (state_q == NullRead && read_free);
  assign wgt_raddr_o = slot_q;

  // Source and look direction
  assign measured    = !init_q && locked_q && (nsig_q >= (NsigW'(1) << mat_q.k));
  assign switching   = !init_q && (measured != src_q[slot_q]);

  always_comb begin
    for (int l = 0; l < BG_CHANS; l++) begin
      look[2*l]   = look_sig_q ? sig_q[2*l] : SigW'(w_q[2*l]);
      look[2*l+1] = look_sig_q ? sig_q[2*l+1] : -SigW'(w_q[2*l+1]);
    end
  end

  // Multiplier: registered operands, then two stages
  logic signed [  OpW-1:0] op_a;
  logic signed [  OpW-1:0] op_b;
  logic                    mul_in_valid_q;
  logic signed [  OpW-1:0] mul_a_q;
  logic signed [  OpW-1:0] mul_b_q;
  logic        [DestW-1:0] dest_pipe_q    [3];
  logic        [      2:0] neg_pipe_q;
  logic                    mul_valid;
  logic signed [ProdW-1:0] mul_p;
  logic                    issue;
  logic        [DestW-1:0] step_dest;
  logic                    step_neg;

  assign issue = (state_q == NullIssue);

  bg_track_null_schedule #(
      .mat_t(mat_t)
  ) u_schedule (
      .index_i(index_q),
      .mat_i  (mat_q),
      .w_i    (w_q),
      .alpha_i(alpha_q),
      .beta_i (beta_q),
      .nu_i   (nu_q),
      .f_i    (f_q),
      .rec_i  (rec_q),
      .op_a_o (op_a),
      .op_b_o (op_b),
      .dest_o (step_dest),
      .neg_o  (step_neg)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_in_valid_q <= 1'b0;
    end else begin
      mul_in_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_a_q        <= op_a;
    mul_b_q        <= op_b;
    dest_pipe_q[0] <= step_dest;
    dest_pipe_q[1] <= dest_pipe_q[0];
    dest_pipe_q[2] <= dest_pipe_q[1];
    neg_pipe_q     <= {neg_pipe_q[1:0], step_neg};
  end

  bg_track_mul #(
      .A_W(OpW),
      .B_W(OpW)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_in_valid_q),
      .a_i    (mul_a_q),
      .b_i    (mul_b_q),
      .valid_o(mul_valid),
      .p_o    (mul_p)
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

  // Shift amounts and tests
  logic        [ShiftW-1:0] sh;
  logic        [ShiftW-1:0] sb;
  logic        [ShiftW-1:0] sn;
  logic        [ShiftW-1:0] sm;
  logic        [ShiftW-1:0] ss;
  logic        [ShiftW-1:0] den_bits;
  logic                     den_low;
  logic                     alpha_zero;
  logic signed [  ShiftW:0] shift_t;

  bg_track_null_norm u_norm (
      .look_i      (look),
      .acc_i       (acc_q),
      .alpha_i     (alpha_q),
      .den_e_i     (den_e_i),
      .e_i         (e_q),
      .sn_i        (sn_q),
      .sh_o        (sh),
      .sb_o        (sb),
      .sn_o        (sn),
      .sm_o        (sm),
      .ss_o        (ss),
      .den_bits_o  (den_bits),
      .den_low_o   (den_low),
      .shift_t_o   (shift_t),
      .alpha_zero_o(alpha_zero)
  );

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= NullIdle;
      index_q     <= '0;
      issue_end_q <= '0;
      inflight_q  <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue) - InflightW'(mul_valid);
      case (state_q)
        NullIdle:  if (req_i) state_q <= NullRead;
        NullRead:  if (read_free) state_q <= NullLoad;
        NullLoad:  state_q <= NullSource;
        NullSource: begin
          state_q <= (mat_q.sat && !switching) ? NullDone : NullShift;
        end
        NullShift: state_q <= NullAlpha;
        NullAlpha: begin
          index_q     <= '0;
          issue_end_q <= NULL_END_B;
          state_q     <= (alpha_zero && !resp_pass_q) ? NullDone : NullIssue;
        end
        NullIssue: begin
          index_q <= index_q + 1'b1;
          if (index_q + 1'b1 == issue_end_q) state_q <= NullDrain;
        end
        NullDrain: begin
          if (inflight_q == '0 && !mul_valid) begin
            case (index_q)
              NULL_END_B: state_q <= NullBeta;
              NULL_END_D: state_q <= NullDen;
              NULL_END_F: state_q <= NullF;
              NULL_END_R: state_q <= NullResp;
              default:    state_q <= NullRound;
            endcase
          end
        end
        NullBeta: begin
          if (resp_pass_q) begin
            index_q     <= NULL_END_U;
            issue_end_q <= NULL_END_R;
          end else begin
            issue_end_q <= NULL_END_D;
          end
          state_q <= NullIssue;
        end
        NullResp: begin
          if (mat_q.sat || (measured_q && alpha_zero)) begin
            state_q <= NullDone;
          end else if (measured_q) begin
            index_q     <= NULL_END_B;
            issue_end_q <= NULL_END_D;
            state_q     <= NullIssue;
          end else begin
            state_q <= NullShift;
          end
        end
        NullDen:   state_q <= den_low ? NullDone : NullNorm;
        NullNorm:  state_q <= NullDiv;
        NullDiv:   if (div_req_ready) state_q <= NullDivWait;
        NullDivWait: begin
          if (div_rsp_valid) begin
            issue_end_q <= NULL_END_F;
            state_q     <= NullIssue;
          end
        end
        NullF: begin
          issue_end_q <= NULL_END_U;
          state_q     <= (shift_t < (ShiftW + 1)'(1)) ? NullDone : NullIssue;
        end
        NullRound: state_q <= NullCheck;
        NullCheck: state_q <= NullDone;
        NullDone:  state_q <= NullIdle;
        default:   state_q <= NullIdle;
      endcase
    end
  end

  // Source of each slot's last nulling group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q <= '0;
    end else begin
      if (first_take_i && init_i[first_slot_i]) begin
        src_q[first_slot_i] <= 1'b0;
      end
      if (state_q == NullDone) begin
        src_q[slot_q] <= measured_q;
      end
    end
  end

  // The eleven accumulators are read and written by comparison, so that no index passes the end
  logic signed [AccW-1:0] acc_dest;
  logic signed [AccW-1:0] acc_next;

  always_comb begin
    acc_dest = '0;
    for (int i = 0; i < Accs; i++) begin
      if (dest_pipe_q[2] == DestW'(i)) acc_dest = acc_q[i];
    end
  end

  assign acc_next = neg_pipe_q[2] ? acc_dest - AccW'(mul_p) : acc_dest + AccW'(mul_p);

  // Datapath
  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      for (int i = 0; i < Accs; i++) begin
        if (dest_pipe_q[2] == DestW'(i)) acc_q[i] <= acc_next;
      end
    end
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
          sig_q[i] <= sig_rdata[NsigW+SigW*(Parts-1-i)+:SigW];
        end
        nsig_q <= sig_rdata[NsigW-1:0];
        for (int l = 0; l < BG_CHANS; l++) begin
          w_q[2*l]   <= wgt_rdata_i[l][WeightW-1:0];
          w_q[2*l+1] <= wgt_rdata_i[l][2*WeightW-1:WeightW];
        end
      end
      NullSource: begin
        measured_q  <= measured;
        switch_q    <= switching;
        look_sig_q  <= measured || switching;
        resp_pass_q <= switching;
      end
      NullShift: begin
        for (int i = 0; i < Parts; i++) begin
          alpha_q[i] <= AlphaW'(look[i] >>> sh);
        end
        for (int i = 0; i < Accs; i++) begin
          acc_q[i] <= '0;
        end
      end
      NullBeta: begin
        for (int i = 0; i < Parts; i++) begin
          beta_q[i] <= BetaW'(acc_q[i] >>> sb);
        end
        nu_q[0] <= NuW'(acc_q[NULL_ACC_NUM_RE] >>> sn);
        nu_q[1] <= NuW'(acc_q[NULL_ACC_NUM_IM] >>> sn);
        sn_q    <= sn;
      end
      NullResp: begin
        resp_m_q[0] <= RespW'(acc_q[NULL_ACC_NUM_RE] >>> sm);
        resp_m_q[1] <= RespW'(acc_q[NULL_ACC_NUM_IM] >>> sm);
        resp_s_q[0] <= RespW'(acc_q[NULL_ACC_F_RE] >>> ss);
        resp_s_q[1] <= RespW'(acc_q[NULL_ACC_F_IM] >>> ss);
        acc_q[NULL_ACC_F_RE] <= '0;
        acc_q[NULL_ACC_F_IM] <= '0;
        resp_pass_q <= 1'b0;
        look_sig_q <= measured_q;
      end
      NullDen: e_q <= den_bits - 1'b1;
      NullNorm: begin
        if (e_q >= ShiftW'(DnW - 1)) begin
          dn_q <= DnW'(acc_q[NULL_ACC_DEN] >>> (e_q - ShiftW'(DnW - 1)));
        end else begin
          dn_q <= DnW'(acc_q[NULL_ACC_DEN] <<< (ShiftW'(DnW - 1) - e_q));
        end
      end
      NullDivWait: if (div_rsp_valid) rec_q <= div_quo;
      NullF: begin
        // The u products start from cleared accumulators
        f_q[0] <= FW'((acc_q[NULL_ACC_F_RE] + AccW'(1 << (FracF - 1))) >>> FracF);
        f_q[1] <= FW'((acc_q[NULL_ACC_F_IM] + AccW'(1 << (FracF - 1))) >>> FracF);
        for (int i = 0; i < Parts; i++) begin
          acc_q[i] <= '0;
        end
      end
      NullRound: begin
        for (int i = 0; i < Parts; i++) begin
          u_wide_q[i] <= (acc_q[i] + (AccW'(1) <<< (shift_t[ShiftW-1:0] - 1'b1))) >>>
              shift_t[ShiftW-1:0];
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

  // Switch responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_we_q <= 1'b0;
    end else begin
      resp_we_q <= (state_q == NullResp);
    end
  end

  assign resp_we_o = resp_we_q;
  assign resp_slot_o = slot_q;
  assign resp_o      = measured_q ? {resp_m_q[0], resp_m_q[1], resp_s_q[0], resp_s_q[1]} :
      {resp_s_q[0], resp_s_q[1], resp_m_q[0], resp_m_q[1]};

  assign done_o = (state_q == NullDone);
  assign adaptive_o = adaptive_q;
  assign fallback_o = fallback_q;
  assign switch_o = switch_q;
  assign done_slot_o = slot_q;
  assign u_o = u_q;

  // The divider's remainder and flags, and the matrix fields that only the choice uses
  logic unused_div;
  assign unused_div = ^{div_rem, div_zero, div_overflow, div_tag, mat_q.ident, mat_q.m_last};

`ifndef SYNTHESIS
  null_request_drops_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !req_i || req_slot_i != slot_q)
  else $error("bg_track_null: the waiting window asked again after its weights were done");
  null_div_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   div_rsp_valid |-> !div_overflow && !div_zero)
  else $error("bg_track_null: reciprocal overflow or zero denominator");
  null_norm_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == NullDiv |-> dn_q[DnW-1])
  else $error("bg_track_null: normalized denominator below 2^17");
  null_schedule_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> 32'(index_q) < NULL_PRODUCTS)
  else $error("bg_track_null: product index past the schedule");
  null_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q != NullIdle |-> req_i && req_slot_i == slot_q)
  else $error("bg_track_null: request dropped or changed during a computation");
  null_product_dest_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid |-> 32'(dest_pipe_q[2]) < Accs)
  else $error("bg_track_null: product to an accumulator that does not exist");
  null_clear_with_no_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == NullShift || state_q == NullF || state_q == NullResp
                   |-> !mul_in_valid_q && !mul_valid)
  else $error("bg_track_null: accumulators cleared with a product in flight");
  null_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 3'd3)
  else $error("bg_track_null: more than three products in flight");
  null_response_pass_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == NullResp |-> switch_q && !init_q)
  else $error("bg_track_null: response pass outside a switch group");
`endif

endmodule

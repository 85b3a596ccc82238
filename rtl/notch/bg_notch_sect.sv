// One lane of the notch bank's section datapath. A sample starts a pass over 16 issue slots.
// The loops' lane (CHANS 2) reads a notch state in every slot, in the order loop 0 notch 0, loop
// 1 notch 0, loop 0 notch 1 and so on, and the E lane (CHANS 1) reads E notch i in slot 2i + 1,
// beside loop 1's. Each state carries the feed-forward term t prepared during the previous pass,
// so the cascade itself is one saturating add per notch, and the rest of the pass (state update,
// frequency adaptation, cosine and the terms for the next sample) runs behind it in a 12-stage
// pipeline.
module bg_notch_sect
  import bg_notch_pkg::*;
#(
    parameter int unsigned CHANS   = 2,
    parameter int unsigned ENTRIES = NOTCHES * CHANS,
    parameter int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic signed [  CHANS-1:0][15:0] x_i,
    input  cfg_t        [ENTRIES-1:0]       cfg_i,
    input  logic                            report_i,
    input  logic                            restart_i,
    input  logic                            link_i,
    input  grad_t                           vote_i,
    output logic signed [ PROD_W-1:0]       prod2_o,
    output logic signed [ PROD_W-1:0]       prod3_o,
    output logic                            chan3_o,
    output logic                            y_valid_o,
    output logic signed [  CHANS-1:0][15:0] y_o,
    output logic                            done_o,
    output logic        [  CHANS-1:0]       clip_o,
    output logic        [ENTRIES-1:0][15:0] freq_o,
    output logic        [ENTRIES-1:0]       limit_o,
    output logic        [ENTRIES-1:0]       guard_o,
    output coef_t       [ENTRIES-1:0]       coef_o,
    output logic                            coef_valid_o
);

  localparam int unsigned Stages = 12;
  localparam int unsigned WideS = 36;
  localparam int unsigned ProdT = 42;
  localparam logic [ENTRY_W-1:0] LastEntry = ENTRY_W'(ENTRIES - 1);
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS - 1);

  // Issue over the 16 slots, the E lane in the odd ones
  logic               issuing_q;
  logic [ SLOT_W-1:0] issue_q;
  logic [ SLOT_W-1:0] slot;
  logic               rd_en;
  logic [ENTRY_W-1:0] rd_addr;
  logic               report_q;

  assign slot = start_i ? '0 : issue_q;

  if (CHANS == 2) begin : g_every_slot
    assign rd_en   = start_i || issuing_q;
    assign rd_addr = slot;
  end else begin : g_odd_slots
    assign rd_en   = issuing_q && slot[0];
    assign rd_addr = slot[SLOT_W-1:1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      issue_q   <= '0;
      report_q  <= 1'b0;
    end else begin
      if (start_i) begin
        issuing_q <= 1'b1;
        issue_q   <= SLOT_W'(1);
        report_q  <= report_i;
      end else if (issuing_q) begin
        issue_q <= issue_q + 1'b1;
        if (issue_q == LastSlot) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  // Stage tags: valid and entry per stage, stage 1 is the cycle after the read
  logic [Stages:1] valid_q;
  logic [ENTRY_W-1:0] entry_q[Stages:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], rd_en};
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q[1] <= rd_addr;
    for (int s = 2; s <= Stages; s++) begin
      entry_q[s] <= entry_q[s-1];
    end
  end

  // State store
  state_t rd_state;
  logic   wr_en;
  state_t wr_state;

  bg_notch_store #(
      .DEPTH(ENTRIES)
  ) u_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (rd_en),
      .rd_addr_i (rd_addr),
      .rd_state_o(rd_state),
      .wr_en_i   (wr_en),
      .wr_addr_i (entry_q[Stages]),
      .wr_state_i(wr_state)
  );

  // Stage 1: cascade add, state update and error
  logic                      chan1;
  logic                      next_en1;
  logic        [       15:0] init1;
  logic        [WIDTH_W-1:0] width1;
  logic signed [       15:0] x1;
  logic                      run1;
  logic        [        3:0] shift1;
  logic signed [       32:0] y_wide;
  logic signed [       15:0] y1;
  logic signed [  WideS-1:0] s_wide;
  logic signed [STATE_W-1:0] sum1;
  logic signed [       32:0] e_wide;
  logic signed [       15:0] e1;
  logic signed [STATE_W-1:0] r_wide;
  logic signed [       15:0] r1;
  logic                      keep1;
  logic                      clip1;
  logic signed [       15:0] chain_q  [CHANS];
  grad_t                     grad1;

  function automatic logic signed [15:0] sat16(logic signed [WideS-1:0] value);
    if (value > WideS'(32767)) return 16'sh7fff;
    if (value < -WideS'(32768)) return -16'sh8000;
    return value[15:0];
  endfunction

  function automatic logic signed [STATE_W-1:0] sat32(logic signed [WideS-1:0] value);
    if (value > WideS'(32'sh7fff_ffff)) return 32'sh7fff_ffff;
    if (value < -WideS'(36'sh0_8000_0000)) return -32'sh8000_0000;
    return value[STATE_W-1:0];
  endfunction

  assign chan1 = (CHANS == 2) ? entry_q[1][0] : 1'b0;
  assign next_en1 = cfg_i[entry_q[1]].en;
  assign init1 = cfg_i[entry_q[1]].init;
  assign width1 = cfg_i[entry_q[1]].width;
  // Channel select by comparison, because the E lane's single cascade register has no index
  always_comb begin
    x1 = chain_q[0];
    for (int c = 1; c < CHANS; c++) begin
      if (chan1 == 1'(c)) x1 = chain_q[c];
    end
  end
  assign run1 = rd_state.ctrl.en;
  assign shift1 = {1'b0, rd_state.ctrl.width} + 4'd3;
  assign y_wide = 33'(x1) + 33'(rd_state.t);
  assign y1 = run1 ? sat16(WideS'(y_wide)) : x1;
  assign s_wide = WideS'(x1) + WideS'(rd_state.m) - WideS'(rd_state.s2) + WideS'(rd_state.q);
  assign sum1 = sat32(s_wide);
  assign e_wide = 33'(x1) + 33'(rd_state.q);
  assign e1 = sat16(WideS'(e_wide));
  assign r_wide = rd_state.s1 >>> shift1;
  assign r1 = sat16(WideS'(r_wide));
  assign keep1 = run1 && next_en1 && !restart_i;
  assign clip1  = run1 && (WideS'(y1) != WideS'(y_wide) || WideS'(sum1) != s_wide ||
                           WideS'(e1) != WideS'(e_wide));

  // Gradient sign of the notch, the product of the signs of e and the regressor
  function automatic grad_t sign_product(logic signed [15:0] err, logic signed [15:0] regr);
    if (err == '0 || regr == '0) return grad_t'(0);
    if (err[15] ^ regr[15]) return -grad_t'(1);
    return grad_t'(1);
  endfunction

  assign grad1 = sign_product(e1, r1);

  // Cascade registers, loaded with the sample and advanced by each notch of the channel
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int c = 0; c < CHANS; c++) begin
        chain_q[c] <= x_i[c];
      end
    end else if (valid_q[1]) begin
      for (int c = 0; c < CHANS; c++) begin
        if (chan1 == 1'(c)) chain_q[c] <= y1;
      end
    end
  end

  // Clip flags of the sample per channel
  logic [CHANS-1:0] clip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_q <= '0;
    end else if (start_i) begin
      clip_q <= '0;
    end else if (valid_q[1] && clip1) begin
      for (int c = 0; c < CHANS; c++) begin
        if (chan1 == 1'(c)) clip_q[c] <= 1'b1;
      end
    end
  end

  // Stage 2 registers: adaptation inputs and next state
  grad_t                     grad2_q;
  logic signed [       15:0] e2_q;
  logic signed [       15:0] r2_q;
  logic                      chan2_q;
  logic        [ FREQ_W-1:0] freq2_q;
  logic        [        3:0] step2_q;
  logic                      adapt2_q;
  logic                      keep2_q;
  logic        [ FREQ_W-1:0] init2_q;
  logic        [WIDTH_W-1:0] width2_q;
  logic signed [STATE_W-1:0] s1n_q    [Stages:2];
  logic signed [STATE_W-1:0] s2n_q    [Stages:2];

  always_ff @(posedge clk_i) begin
    grad2_q  <= grad1;
    e2_q     <= e1;
    r2_q     <= r1;
    chan2_q  <= chan1;
    freq2_q  <= rd_state.freq;
    step2_q  <= rd_state.ctrl.step;
    adapt2_q <= run1 && !rd_state.ctrl.frz;
    keep2_q  <= keep1;
    init2_q  <= {guard_init(init1, width1), FRAC_W'(0)};
    width2_q <= width1;
    s1n_q[2] <= keep1 ? sum1 : '0;
    s2n_q[2] <= keep1 ? rd_state.s1 : '0;
    for (int s = 3; s <= Stages; s++) begin
      s1n_q[s] <= s1n_q[s-1];
      s2n_q[s] <= s2n_q[s-1];
    end
  end

  // Gradient product for the link mode, at stage 2 and registered for stage 3
  logic signed [PROD_W-1:0] prod2;
  logic signed [PROD_W-1:0] prod3_q;
  logic                     chan3_q;

  assign prod2 = PROD_W'(e2_q) * PROD_W'(r2_q);

  always_ff @(posedge clk_i) begin
    prod3_q <= prod2;
    chan3_q <= chan2_q;
  end

  // Stages 2 to 4: frequency adaptation, result in stage 5. In link mode the direction comes at
  // stage 3 from the sign of the three channels' gradient sum, which bg_notch forms from both
  // lanes.
  logic [FREQ_W-1:0] freq5;
  logic              limit5;
  logic              guard5;

  bg_notch_lms u_lms (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .check_i(valid_q[4]),
      .grad_i (grad2_q),
      .link_i (link_i),
      .vote_i (vote_i),
      .freq_i (freq2_q),
      .step_i (step2_q),
      .adapt_i(adapt2_q),
      .keep_i (keep2_q),
      .init_i (init2_q),
      .width_i(width2_q),
      .freq_o (freq5),
      .limit_o(limit5),
      .guard_o(guard5)
  );

  logic [FREQ_W-1:0] freq_q[Stages:6];

  always_ff @(posedge clk_i) begin
    freq_q[6] <= freq5;
    for (int s = 7; s <= Stages; s++) begin
      freq_q[s] <= freq_q[s-1];
    end
  end

  // Frequency readback
  logic [ENTRIES-1:0][15:0] freq_rb_q;
  logic [ENTRIES-1:0]       limit_rb_q;
  logic [ENTRIES-1:0]       guard_rb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_rb_q  <= '0;
      limit_rb_q <= '0;
      guard_rb_q <= '0;
    end else if (valid_q[5]) begin
      freq_rb_q[entry_q[5]]  <= freq5[FREQ_W-1-:16];
      limit_rb_q[entry_q[5]] <= limit5;
      guard_rb_q[entry_q[5]] <= guard5;
    end
  end

  assign freq_o  = freq_rb_q;
  assign limit_o = limit_rb_q;
  assign guard_o = guard_rb_q;

  // Stages 5 to 7: cosine of the new frequency, result in stage 8
  logic signed [COS_W-1:0] cos8;

  bg_notch_cos u_cos (
      .clk_i  (clk_i),
      .theta_i(freq5[FREQ_W-1-:16]),
      .cos_o  (cos8)
  );

  // Report coefficients of the snapshot pass
  coef_t [ENTRIES-1:0] coef_q;
  logic                en8;
  logic  [        2:0] width8;
  logic  [        7:0] depth8;

  assign en8    = cfg_i[entry_q[8]].en;
  assign width8 = cfg_i[entry_q[8]].width;
  assign depth8 = cfg_i[entry_q[8]].depth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (valid_q[8] && report_q) begin
      coef_q[entry_q[8]] <= '{en: en8, c: cos8, width: width8, depth: depth8};
    end
  end

  assign coef_o = coef_q;

  // Stage 8: partial products of c * s1, low half unsigned
  logic signed [32:0] prod_lo_q;
  logic signed [31:0] prod_hi_q;

  always_ff @(posedge clk_i) begin
    prod_lo_q <= cos8 * $signed({1'b0, s1n_q[8][15:0]});
    prod_hi_q <= cos8 * $signed(s1n_q[8][31:16]);
  end

  // Stage 9: m = floor(c * s1 / 2^14)
  logic signed [47:0] prod;
  logic signed [M_W-1:0] m10_q;
  logic signed [M_W-1:0] m_q[Stages:11];

  assign prod = (48'(prod_hi_q) <<< 16) + 48'(prod_lo_q);

  always_ff @(posedge clk_i) begin
    m10_q   <= M_W'(prod >>> 14);
    m_q[11] <= m10_q;
    m_q[12] <= m_q[11];
  end

  // Stage 10: q from the width of the next sample
  logic        [      4:0] shift10;
  logic signed [WideS-1:0] q_wide;
  logic signed [  Q_W-1:0] q11_q;
  logic signed [  Q_W-1:0] q12_q;

  assign shift10 = {2'b00, cfg_i[entry_q[10]].width} + 5'd3;
  assign q_wide  = -(WideS'(m10_q) >>> shift10) + (WideS'(s2n_q[10]) >>> (shift10 - 5'd1)) -
      (WideS'(s2n_q[10]) >>> (shift10 << 1));

  always_ff @(posedge clk_i) begin
    q11_q <= Q_W'(q_wide);
    q12_q <= q11_q;
  end

  // Stage 11: depth product
  logic        [      8:0] gain11;
  logic signed [ProdT-1:0] depth_prod_q;

  assign gain11 = 9'(cfg_i[entry_q[11]].depth) + 9'd1;

  always_ff @(posedge clk_i) begin
    depth_prod_q <= $signed({1'b0, gain11}) * q11_q;
  end

  // Stage 12: feed-forward term and write back
  logic signed [ProdT-1:0] t_wide;
  ctrl_t                   ctrl12;

  assign ctrl12 = '{
          en: cfg_i[entry_q[Stages]].en,
          frz: cfg_i[entry_q[Stages]].frz,
          width: cfg_i[entry_q[Stages]].width,
          step: cfg_i[entry_q[Stages]].step
      };
  assign t_wide = (depth_prod_q + ProdT'(128)) >>> 8;
  assign wr_en = valid_q[Stages];

  always_comb begin
    wr_state      = '0;
    wr_state.s1   = s1n_q[Stages];
    wr_state.s2   = s2n_q[Stages];
    wr_state.freq = freq_q[Stages];
    wr_state.m    = m_q[Stages];
    wr_state.q    = q12_q;
    wr_state.t    = Q_W'(t_wide);
    wr_state.ctrl = ctrl12;
  end

  // Pass results
  logic y_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_valid_q <= 1'b0;
    end else begin
      y_valid_q <= valid_q[1] && entry_q[1] == LastEntry;
    end
  end

  assign done_o       = wr_en && entry_q[Stages] == LastEntry;
  assign coef_valid_o = done_o && report_q;
  assign y_valid_o    = y_valid_q;
  assign clip_o       = clip_q;
  assign prod2_o      = prod2;
  assign prod3_o      = prod3_q;
  assign chan3_o      = chan3_q;

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      y_o[c] = chain_q[c];
    end
  end

  // Upper bits of q and t, zero or sign by the range assertions
  logic unused;
  assign unused = ^{q_wide[WideS-1:Q_W], t_wide[ProdT-1:Q_W]};

`ifndef SYNTHESIS
  // A new sample waits for the whole pass of the previous one
  a_start_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !issuing_q && valid_q == '0)
  else $error("notch pass started while one is running");

  // Intermediate terms fit their fields
  a_q_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[10] |-> q_wide == WideS'(Q_W'(q_wide)))
  else $error("notch q term out of range");
  a_t_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Stages] |-> t_wide == ProdT'(Q_W'(t_wide)))
  else $error("notch t term out of range");

  // Every notch written back lies out of the guard band of its width, on the edge when flagged
  logic [THETA_W-1:0] init5;
  logic [WIDTH_W-1:0] width5;
  logic upper5;
  logic [FREQ_W-1:0] edge5;

  assign init5  = clamp_init(cfg_i[entry_q[5]].init);
  assign width5 = cfg_i[entry_q[5]].width;
  assign upper5 = init5 >= BAND_SPLIT;
  assign edge5  = {upper5 ? GUARD_HI[width5] : GUARD_LO[width5], FRAC_W'(0)};

  a_out_of_guard_band :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[5] |-> (upper5 ? freq5 >= edge5 : freq5 <= edge5))
  else $error("notch inside the guard band of its width");

  a_guard_at_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[5] && guard5 |-> freq5 == edge5)
  else $error("guard flag set with the notch off its guard edge");
`endif

endmodule

// Block-end engine of bg_null. It takes a block end with the sample count, skips the block when
// the count is below MIN, and otherwise walks the nine block sums into the block mean and the
// smoothed R, loads and scales the diagonal, issues the 27 adjugate products on the shared
// multiplier and normalizes the adjugate into M, one entry per cycle wherever it can.
module bg_null_engine
  import bg_pkg::*;
  import bg_null_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // block end and the settings of the block that ends
    input  logic                                         start_i,
    output logic                                         ready_o,
    input  logic        [ NullCountW-1:0]                count_i,
    input  logic        [            4:0]                block_exp_i,
    input  logic        [            3:0]                avg_shift_i,
    input  logic        [            3:0]                load_exp_i,
    input  logic        [           16:0]                min_i,
    input  logic signed [NullEntries-1:0][ NullCovW-1:0] sums_i,
    output logic                                         sums_clear_o,
    output logic                                         sums_read_o,
    // multiplier
    output logic                                         mul_req_o,
    input  logic                                         mul_grant_i,
    output logic                                         mul_valid_o,
    output logic signed [    NullOpW-1:0]                mul_a_o,
    output logic signed [    NullOpW-1:0]                mul_b_o,
    output logic                                         mul_neg_o,
    output logic                                         mul_first_o,
    output logic                                         mul_last_o,
    output logic        [ NullEntryW-1:0]                mul_entry_o,
    output logic                                         mul_done_o,
    input  logic                                         sum_valid_i,
    input  logic signed [   NullAccW-1:0]                sum_i,
    input  logic        [ NullEntryW-1:0]                sum_entry_i,
    // results, held until the next block end
    output logic                                         skip_o,
    output logic                                         done_o,
    output logic signed [NullEntries-1:0][   NullRW-1:0] rs_o,
    output logic        [   BG_CHANS-1:0][BG_NULL_W-1:0] m_diag_o,
    output bg_cplx16_t  [   BG_CHANS-1:0]                m_off_o,
    output logic                                         rb_sat_o,
    output logic                                         m_sat_o,
    output logic        [   NullMsbW-1:0]                m_exp_o,
    output logic        [    NullSrW-1:0]                r_exp_o
);

  typedef enum logic [3:0] {
    IDLE,
    SMOOTH,
    TRACE,
    LOAD,
    SCALE_EXP,
    SCALE,
    ADJ,
    ADJ_WAIT,
    NORM_MAX,
    NORM_EXP,
    NORM,
    NORM_LAST,
    DONE
  } state_e;

  state_e                  state_q;
  logic   [NullEntryW-1:0] entry_q;
  logic   [ NullStepW-1:0] step_q;
  logic                    skip;
  logic                    walk_last;
  logic                    issue;
  logic                    issue_done;
  logic                    c_all;
  logic                    x_pos;

  assign ready_o    = state_q == IDLE;
  assign skip       = start_i && count_i < min_i;
  assign walk_last  = entry_q == NullEntryW'(NullEntries - 1);
  assign issue      = state_q == ADJ && mul_grant_i;
  assign issue_done = issue && step_q == NullStepW'(NullAdjSteps - 1);

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      entry_q <= '0;
      step_q  <= '0;
    end else begin
      case (state_q)
        IDLE: begin
          entry_q <= '0;
          if (start_i && !skip) begin
            state_q <= SMOOTH;
          end
        end
        SMOOTH: begin
          entry_q <= entry_q + 1'b1;
          if (walk_last) begin
            state_q <= TRACE;
          end
        end
        TRACE: state_q <= LOAD;
        LOAD: state_q <= SCALE_EXP;
        SCALE_EXP: state_q <= SCALE;
        SCALE: begin
          state_q <= ADJ;
          step_q  <= '0;
        end
        ADJ: begin
          if (issue) begin
            step_q <= step_q + 1'b1;
          end
          if (issue_done) begin
            state_q <= ADJ_WAIT;
          end
        end
        ADJ_WAIT: begin
          if (c_all) begin
            state_q <= NORM_MAX;
          end
        end
        NORM_MAX: state_q <= NORM_EXP;
        NORM_EXP: begin
          entry_q <= '0;
          state_q <= x_pos ? NORM : DONE;
        end
        NORM: begin
          entry_q <= entry_q + 1'b1;
          if (walk_last) begin
            state_q <= NORM_LAST;
          end
        end
        NORM_LAST: state_q <= DONE;
        default: state_q <= IDLE;
      endcase
    end
  end

  // Sums are read entry by entry and cleared with the last read, or at once for a skip
  assign sums_read_o  = state_q == SMOOTH;
  assign sums_clear_o = skip || state_q == SMOOTH && walk_last;

  // Block mean: clamp32(S >>> B)
  localparam logic signed [NullCovW-1:0] RMax = NullCovW'((64'sd1 <<< (NullRW - 1)) - 1);
  localparam logic signed [NullCovW-1:0] RMin = -NullCovW'(64'sd1 <<< (NullRW - 1));

  logic signed [NullCovW-1:0] mean_full;
  logic signed [  NullRW-1:0] mean;
  logic                       mean_clamp;

  always_comb begin
    mean_full = $signed(sums_i[0]);
    for (int entry = 1; entry < NullEntries; entry++) begin
      if (entry_q == NullEntryW'(entry)) mean_full = $signed(sums_i[entry]);
    end
    mean_full  = mean_full >>> block_exp_i;
    mean_clamp = mean_full > RMax || mean_full < RMin;
    if (mean_full > RMax) begin
      mean = NullRW'(RMax);
    end else if (mean_full < RMin) begin
      mean = NullRW'(RMin);
    end else begin
      mean = NullRW'(mean_full);
    end
  end

  logic                         mean_valid_q;
  logic signed [    NullRW-1:0] mean_q;
  logic        [NullEntryW-1:0] mean_entry_q;
  logic                         mean_last_q;
  logic                         rb_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_valid_q <= 1'b0;
      mean_last_q  <= 1'b0;
      rb_sat_q     <= 1'b0;
    end else begin
      mean_valid_q <= state_q == SMOOTH;
      mean_last_q  <= state_q == SMOOTH && walk_last;
      if (state_q == SMOOTH) begin
        rb_sat_q <= (rb_sat_q && entry_q != '0) || mean_clamp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SMOOTH) begin
      mean_q       <= mean;
      mean_entry_q <= entry_q;
    end
  end

  // Smoothing, Rs = Rb for the first block since reset, then Rs + ((Rb - Rs) >>> A)
  logic signed [   NullRW-1:0] rs_q    [NullEntries];
  logic                        first_q;
  logic signed [   NullRW-1:0] rs_old;
  logic signed [NullDiffW-1:0] rs_step;
  logic signed [   NullRW-1:0] rs_new;

  always_comb begin
    rs_old = rs_q[0];
    for (int entry = 1; entry < NullEntries; entry++) begin
      if (mean_entry_q == NullEntryW'(entry)) rs_old = rs_q[entry];
    end
  end

  assign rs_step = (NullDiffW'(mean_q) - NullDiffW'(rs_old)) >>> avg_shift_i;
  assign rs_new  = NullRW'(NullDiffW'(rs_old) + rs_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        rs_q[entry] <= '0;
      end
      first_q <= 1'b1;
    end else if (mean_valid_q) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        if (mean_entry_q == NullEntryW'(entry)) rs_q[entry] <= first_q ? mean_q : rs_new;
      end
      if (mean_last_q) begin
        first_q <= 1'b0;
      end
    end
  end

  for (genvar entry = 0; entry < NullEntries; entry++) begin : g_rs
    assign rs_o[entry] = rs_q[entry];
  end

  // Loading: t = d_0 + d_1 + d_2, d'_c = d_c + (t >> L)
  logic [NullTraceW-1:0] trace_q;
  logic [NullTraceW-1:0] loaded_q[BG_CHANS];

  always_ff @(posedge clk_i) begin
    if (state_q == TRACE) begin
      trace_q <= NullTraceW'($unsigned(rs_q[EntD0])) + NullTraceW'($unsigned(rs_q[EntD1])) +
          NullTraceW'($unsigned(rs_q[EntD2]));
    end
    if (state_q == LOAD) begin
      for (int chan = 0; chan < BG_CHANS; chan++) begin
        loaded_q[chan] <= NullTraceW'($unsigned(rs_q[chan])) + (trace_q >> load_exp_i);
      end
    end
  end

  // Scaling: the smallest sr that brings every d'_c below 2^23
  logic [NullTraceW-1:0] loaded_any;
  logic [NullSrW-1:0] sr;
  logic [NullSrW-1:0] sr_q;

  always_comb begin
    loaded_any = loaded_q[0] | loaded_q[1] | loaded_q[2];
    sr = '0;
    for (int bit_index = NullScaleMsb + 1; bit_index < NullTraceW; bit_index++) begin
      if (loaded_any[bit_index]) begin
        sr = NullSrW'(bit_index - NullScaleMsb);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sr_q <= '0;
    end else if (state_q == SCALE_EXP) begin
      sr_q <= sr;
    end
  end

  // Scaled operands: D_c = d'_c >> sr, Z = clamp24(r >>> sr)
  localparam logic signed [NullRW-1:0] ZMax = NullRW'((32'sd1 <<< (NullScaleW - 1)) - 1);
  localparam logic signed [NullRW-1:0] ZMin = -NullRW'(32'sd1 <<< (NullScaleW - 1));

  logic signed [NullRW-1:0] z_shifted[BG_CHANS:NullEntries-1];
  logic signed [NullScaleW-1:0] z_clamped[BG_CHANS:NullEntries-1];
  logic signed [NullScaleW-1:0] opnd_q[NullEntries];

  always_comb begin
    for (int entry = BG_CHANS; entry < NullEntries; entry++) begin
      z_shifted[entry] = rs_q[entry] >>> sr_q;
      if (z_shifted[entry] > ZMax) begin
        z_clamped[entry] = NullScaleW'(ZMax);
      end else if (z_shifted[entry] < ZMin) begin
        z_clamped[entry] = NullScaleW'(ZMin);
      end else begin
        z_clamped[entry] = NullScaleW'(z_shifted[entry]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SCALE) begin
      for (int chan = 0; chan < BG_CHANS; chan++) begin
        opnd_q[chan] <= NullScaleW'(loaded_q[chan] >> sr_q);
      end
      for (int entry = BG_CHANS; entry < NullEntries; entry++) begin
        opnd_q[entry] <= z_clamped[entry];
      end
    end
  end

  // Adjugate products
  null_adj_op_t op;
  logic [1:0] third_q;

  logic signed [NullScaleW-1:0] opnd_a;
  logic signed [NullScaleW-1:0] opnd_b;

  assign op = adj_op(step_q);

  always_comb begin
    opnd_a = opnd_q[0];
    opnd_b = opnd_q[0];
    for (int entry = 1; entry < NullEntries; entry++) begin
      if (op.a == NullEntryW'(entry)) opnd_a = opnd_q[entry];
      if (op.b == NullEntryW'(entry)) opnd_b = opnd_q[entry];
    end
  end

  assign mul_req_o   = state_q == ADJ;
  assign mul_valid_o = issue;
  assign mul_a_o     = opnd_a;
  assign mul_b_o     = opnd_b;
  assign mul_neg_o   = op.neg;
  assign mul_first_o = third_q == 2'd0;
  assign mul_last_o  = third_q == 2'd2;
  assign mul_done_o  = issue_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      third_q     <= '0;
      mul_entry_o <= '0;
    end else if (state_q == SCALE) begin
      third_q     <= '0;
      mul_entry_o <= '0;
    end else if (issue) begin
      third_q <= mul_last_o ? 2'd0 : third_q + 1'b1;
      if (mul_last_o) begin
        mul_entry_o <= mul_entry_o + 1'b1;
      end
    end
  end

  // Adjugate entries
  logic signed [  NullAccW-1:0] adj_q       [NullEntries];
  logic        [NullEntryW-1:0] adj_count_q;

  assign c_all = adj_count_q == NullEntryW'(NullEntries);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_count_q <= '0;
    end else if (state_q == SCALE) begin
      adj_count_q <= '0;
    end else if (sum_valid_i) begin
      adj_count_q <= adj_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < NullEntries; entry++) begin
      if (sum_valid_i && sum_entry_i == NullEntryW'(entry)) adj_q[entry] <= sum_i;
    end
  end

  // Normalization: X = max(C_00, C_11, C_22), sm = msb(X) - 14
  logic signed [NullAccW-1:0] x_q;
  logic        [NullMsbW-1:0] x_msb;
  logic        [NullMsbW-1:0] x_msb_q;

  assign x_pos = x_q > 0;

  always_ff @(posedge clk_i) begin
    if (state_q == NORM_MAX) begin
      if (adj_q[EntD0] >= adj_q[EntD1] && adj_q[EntD0] >= adj_q[EntD2]) begin
        x_q <= adj_q[EntD0];
      end else if (adj_q[EntD1] >= adj_q[EntD2]) begin
        x_q <= adj_q[EntD1];
      end else begin
        x_q <= adj_q[EntD2];
      end
    end
  end

  always_comb begin
    x_msb = '0;
    for (int bit_index = 1; bit_index < NullAccW - 1; bit_index++) begin
      if (x_q[bit_index]) begin
        x_msb = NullMsbW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == NORM_EXP) begin
      x_msb_q <= x_msb;
    end
  end

  // Entry scaled by 2^-sm, computed as (C << 14) >>> msb(X) so a negative sm needs no
  // second shifter
  logic signed [ NullNormW-1:0] norm_q;
  logic        [NullEntryW-1:0] norm_entry_q;
  logic                         norm_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= state_q == NORM;
    end
  end

  logic signed [NullAccW-1:0] adj_pick;

  always_comb begin
    adj_pick = adj_q[0];
    for (int entry = 1; entry < NullEntries; entry++) begin
      if (entry_q == NullEntryW'(entry)) adj_pick = adj_q[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == NORM) begin
      norm_q       <= $signed({adj_pick, NullNormShift'(0)}) >>> x_msb_q;
      norm_entry_q <= entry_q;
    end
  end

  // Clamp and store: M_cc to [0, 32767], M_ij parts to [-32768, 32767]
  localparam logic signed [NullNormW-1:0] MMax = NullNormW'(32767);
  localparam logic signed [NullNormW-1:0] MMin = -NullNormW'(32768);

  logic                        norm_diag;
  logic signed [NullNormW-1:0] norm_low;
  logic signed [BG_NULL_W-1:0] norm_value;
  logic                        norm_clamp;

  assign norm_diag = norm_entry_q < NullEntryW'(BG_CHANS);
  assign norm_low  = norm_diag ? '0 : MMin;

  always_comb begin
    norm_clamp = norm_q > MMax || norm_q < norm_low;
    if (norm_q > MMax) begin
      norm_value = BG_NULL_W'(MMax);
    end else if (norm_q < norm_low) begin
      norm_value = BG_NULL_W'(norm_low);
    end else begin
      norm_value = BG_NULL_W'(norm_q);
    end
  end

  logic [BG_NULL_W-1:0] m_q     [NullEntries];
  logic                 m_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_sat_q <= 1'b0;
    end else if (state_q == NORM_EXP) begin
      m_sat_q <= !x_pos;
    end else if (norm_valid_q && norm_clamp) begin
      m_sat_q <= 1'b1;
    end
  end

  // X <= 0 gives the identity entries
  always_ff @(posedge clk_i) begin
    if (state_q == NORM_EXP && !x_pos) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        m_q[entry] <= (entry < BG_CHANS) ? BG_NULL_IDENT_DIAG : '0;
      end
    end else if (norm_valid_q) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        if (norm_entry_q == NullEntryW'(entry)) m_q[entry] <= norm_value;
      end
    end
  end

  // Exponents and the result
  logic [NullMsbW-1:0] m_exp_q;
  logic                done_q;
  logic                skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_exp_q <= '0;
      done_q  <= 1'b0;
      skip_q  <= 1'b0;
    end else begin
      if (state_q == NORM_EXP) begin
        m_exp_q <= x_pos ? x_msb - NullMsbW'(NullNormShift) : '0;
      end
      done_q <= state_q == DONE;
      skip_q <= skip;
    end
  end

  assign skip_o   = skip_q;
  assign done_o   = done_q;
  assign rb_sat_o = rb_sat_q;
  assign m_sat_o  = m_sat_q;
  assign m_exp_o  = m_exp_q;
  assign r_exp_o  = sr_q;

  for (genvar chan = 0; chan < BG_CHANS; chan++) begin : g_m_diag
    assign m_diag_o[chan] = m_q[chan];
  end

  assign m_off_o[BG_OFF_01] = '{re: m_q[Ent01Re], im: m_q[Ent01Im]};
  assign m_off_o[BG_OFF_02] = '{re: m_q[Ent02Re], im: m_q[Ent02Im]};
  assign m_off_o[BG_OFF_12] = '{re: m_q[Ent12Re], im: m_q[Ent12Im]};

`ifndef SYNTHESIS
  // A block end finds the engine idle, and the smoothed diagonal stays non-negative
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o)
  else $error("bg_null_engine: block end while the previous one was in progress");
  a_diag_nonneg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !rs_q[EntD0][NullRW-1] && !rs_q[EntD1][NullRW-1] && !rs_q[EntD2][NullRW-1])
  else $error("bg_null_engine: negative smoothed diagonal");
  a_adj_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sum_valid_i |-> state_q == ADJ || state_q == ADJ_WAIT)
  else $error("bg_null_engine: adjugate result outside the adjugate steps");
  a_adj_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == NORM_MAX |->
                   adj_q[EntD0] < (NullAccW'(1) <<< (NullProdW - 2)) &&
                   adj_q[EntD1] < (NullAccW'(1) <<< (NullProdW - 2)) &&
                   adj_q[EntD2] < (NullAccW'(1) <<< (NullProdW - 2)))
  else $error("bg_null_engine: adjugate diagonal past 2^46");
  a_grant_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_o |-> mul_req_o)
  else $error("bg_null_engine: product issued without a request");
`endif

endmodule

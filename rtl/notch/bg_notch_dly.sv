// Phase and group delay of each channel's running notches at 100 kHz. For every running notch the
// denominator and the numerator of the section are evaluated at 100 kHz and 2^-11 cycles per
// sample either side, and one CORDIC turns each value into an angle. The group delay comes from
// the angle difference across 2^-10 cycles per sample, so no division is needed. The phase delay
// is the phase at 100 kHz plus a fixed multiple of its curvature across the three points, which
// is the phase the tracking point sees through the pulse's spectrum, plus the stack correction:
// the cubic of the channel's sums over the notches near their guard-band edge (with the spread of
// the log-magnitude from the CORDIC's magnitudes) less the cubic of each such notch alone, evaluated
// by bg_notch_cubic as each notch's results come in and for every channel at the end. The results
// change together at publish_i.
module bg_notch_dly
  import bg_notch_pkg::*;
  import bg_notch_stack_pkg::*;
#(
    parameter type         dly_t   = bg_pkg::bg_notch_dly_t,
    parameter int unsigned CHANS   = 2,
    parameter int unsigned ENTRIES = NOTCHES * CHANS
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  coef_t [ENTRIES-1:0] coef_i,
    input  logic                publish_i,
    output logic                busy_o,
    output dly_t                dly_o
);

  localparam int unsigned AngleW = 24;
  localparam int unsigned SumW = 28;
  localparam int unsigned Jobs = 6;
  localparam int unsigned SeenW = 40;
  localparam int unsigned Loops = 2;
  localparam int unsigned LoopEntries = NOTCHES * Loops;
  localparam int unsigned EntryW = $clog2(ENTRIES + 1);
  localparam int unsigned ChanW = 2;
  localparam int unsigned CubicW = 52;
  localparam int unsigned StackW = 56;
  localparam int unsigned StackShift = 20;
  localparam int unsigned MagW = 34;
  localparam int unsigned ExpW = 6;
  localparam int unsigned LogW = 26;
  localparam int unsigned LogFrac = 20;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned JobW = 3;
  localparam int unsigned PendingW = 8;
  localparam int unsigned LogIndexW = 8;
  localparam int unsigned LogInterpW = 16;
  localparam int unsigned LogTableW = 21;
  localparam int unsigned LogStepW = LogTableW + LogInterpW;
  localparam int unsigned LogStages = 3;
  localparam int unsigned DepthW = 8;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GainW = DepthW + 1;
  // Jobs of a notch: denominator then numerator at 100 kHz, above it and below it
  localparam logic [JobW-1:0] JobCentreNum = 3'd1;
  localparam logic [JobW-1:0] JobUpperDen = 3'd2;
  localparam logic [JobW-1:0] JobUpperNum = 3'd3;
  localparam logic [JobW-1:0] JobLowerDen = 3'd4;
  localparam logic [JobW-1:0] JobLowerNum = 3'd5;

  // Job tag: channel, job number within the notch, and whether the notch takes part in the stack
  // correction
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [JobW-1:0]  job;
    logic             gate;
  } tag_t;

  // Cubic tag: channel, and the channel's sums rather than one notch
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic             total;
  } cubic_tag_t;

  typedef enum logic [2:0] {
    IDLE,
    FIND,
    PREP,
    LOAD,
    ISSUE,
    FINISH,
    TOTAL,
    SETTLE
  } state_e;

  state_e state_q;
  logic [EntryW-1:0] entry_q;
  logic [JobW-1:0] job_q;
  logic [PendingW-1:0] pending_q;

  // Coefficients of the current job in 2^-28
  coef_t coef;
  logic gate;
  logic gate_q;
  logic [ShiftW-1:0] shift;
  logic signed [31:0] c_scaled;
  logic signed [31:0] den1;
  logic signed [31:0] den2;
  logic signed [31:0] gain_c;
  logic signed [31:0] gain_r;
  logic signed [31:0] den1_q;
  logic signed [31:0] den2_q;
  logic signed [31:0] gain_c_q;
  logic signed [31:0] gain_r_q;
  logic signed [31:0] b1;
  logic signed [31:0] b2;

  // Selected by comparison, because the count runs one past the last entry
  always_comb begin
    coef = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (entry_q == EntryW'(k)) coef = coef_i[k];
    end
  end
  assign shift = ShiftW'(coef.width) + ShiftW'(3);
  assign gate = coef.c >= GATE_C_MIN[coef.width] && coef.c <= GATE_C_MAX[coef.width];
  assign c_scaled = 32'(coef.c) <<< 14;
  assign den1 = -c_scaled + (c_scaled >>> shift);
  assign den2 = (32'sd1 <<< 28) - (32'sd1 <<< (ShiftW'(29) - shift)) +
      (32'sd1 <<< (ShiftW'(28) - (shift << 1)));
  assign gain_c = (($signed({1'b0, GainW'(coef.depth) + GainW'(1)}) * 32'(coef.c)) <<< 6) >>> shift;
  assign gain_r = $signed(
      {1'b0, GainW'(coef.depth) + GainW'(1)}
  ) * ((32'sd1 <<< (ShiftW'(21) - shift)) - (32'sd1 <<< (ShiftW'(20) - (shift << 1))));

  // Terms of the notch, then the polynomial of the job from them
  always_ff @(posedge clk_i) begin
    if (state_q == PREP) begin
      gate_q   <= gate;
      den1_q   <= den1;
      den2_q   <= den2;
      gain_c_q <= gain_c;
      gain_r_q <= gain_r;
    end
  end

  assign b1 = job_q[0] ? den1_q - gain_c_q : den1_q;
  assign b2 = job_q[0] ? den2_q + gain_r_q : den2_q;

  // Polynomial value and angle
  logic req_valid_q;
  logic signed [31:0] b1_q;
  logic signed [31:0] b2_q;
  tag_t tag_q;
  logic poly_ready;
  logic poly_valid;
  logic signed [31:0] poly_re;
  logic signed [31:0] poly_im;
  tag_t poly_tag;
  logic cordic_ready;
  logic cordic_valid;
  logic [AngleW-1:0] angle;
  tag_t cordic_tag;

  bg_notch_poly #(
      .TAG_T(tag_t)
  ) u_poly (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_q),
      .req_ready_o(poly_ready),
      .req_b1_i   (b1_q),
      .req_b2_i   (b2_q),
      .req_freq_i (tag_q.job[2:1]),
      .req_tag_i  (tag_q),
      .rsp_valid_o(poly_valid),
      .rsp_ready_i(cordic_ready),
      .rsp_re_o   (poly_re),
      .rsp_im_o   (poly_im),
      .rsp_tag_o  (poly_tag)
  );

  logic signed [33:0] cordic_x;
  logic signed [33:0] cordic_y;
  logic               cordic_zero;

  bg_cordic #(
      .IN_W       (32),
      .ANGLE_W    (AngleW),
      .ITER       (24),
      .GUARD      (2),
      .ANGLE_GUARD(4),
      .TAG_T      (tag_t)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (poly_valid),
      .req_ready_o (cordic_ready),
      .req_rotate_i(1'b0),
      .req_x_i     (poly_re),
      .req_y_i     (poly_im),
      .req_angle_i ('0),
      .req_tag_i   (poly_tag),
      .rsp_valid_o (cordic_valid),
      .rsp_ready_i (1'b1),
      .rsp_x_o     (cordic_x),
      .rsp_y_o     (cordic_y),
      .rsp_angle_o (angle),
      .rsp_zero_o  (cordic_zero),
      .rsp_tag_o   (cordic_tag)
  );

  // Sequencer over running notches and their six jobs
  logic issue;
  logic cubic_ready;
  logic cubic_valid;
  cubic_tag_t cubic_tag;
  logic [1:0] settle_q;
  logic log_valid_q[LogStages];

  assign issue = req_valid_q && poly_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= IDLE;
      entry_q     <= '0;
      job_q       <= '0;
      req_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q <= FIND;
            entry_q <= '0;
            job_q   <= '0;
          end
        end
        FIND: begin
          if (entry_q == EntryW'(ENTRIES)) begin
            state_q <= FINISH;
          end else if (coef.en) begin
            state_q <= PREP;
          end else begin
            entry_q <= entry_q + 1'b1;
          end
        end
        PREP: begin
          state_q <= LOAD;
        end
        LOAD: begin
          req_valid_q <= 1'b1;
          state_q     <= ISSUE;
        end
        ISSUE: begin
          if (issue) begin
            req_valid_q <= 1'b0;
            if (job_q == JobW'(Jobs - 1)) begin
              job_q   <= '0;
              entry_q <= entry_q + 1'b1;
              state_q <= FIND;
            end else begin
              job_q   <= job_q + JobW'(1);
              state_q <= LOAD;
            end
          end
        end
        FINISH: begin
          if (pending_q == '0 && !log_valid_q[0] && !log_valid_q[1] && !log_valid_q[2] &&
              cubic_ready) begin
            state_q <= TOTAL;
          end
        end
        TOTAL: begin
          if (cubic_valid && cubic_tag.total && cubic_tag.chan == ChanW'(CHANS - 1)) begin
            state_q <= SETTLE;
          end
        end
        default: begin
          if (settle_q == '0) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LOAD) begin
      b1_q <= b1;
      b2_q <= b2;
      tag_q <= '{
          chan: (entry_q < EntryW'(LoopEntries)) ? ChanW'(entry_q[0]) : ChanW'(2),
          job: job_q,
          gate: gate_q
      };
    end
  end

  // Angle differences, registered before they are summed
  logic valid_a_q;
  tag_t tag_a_q;
  logic [AngleW-1:0] den_angle_q;
  logic [AngleW-1:0] diff_q;
  logic [AngleW-1:0] upper_q;
  logic [AngleW-1:0] centre_q;
  logic [AngleW-1:0] spread;
  logic [AngleW-1:0] curve;
  logic signed [SumW-1:0] phase_sum_q[CHANS];
  logic signed [SumW-1:0] group_sum_q[CHANS];
  logic signed [SumW-1:0] curve_sum_q[CHANS];
  logic signed [SumW-1:0] gate_phase_sum_q[CHANS];
  logic signed [SumW-1:0] gate_group_sum_q[CHANS];
  logic signed [SumW-1:0] gate_curve_sum_q[CHANS];
  logic signed [SumW-1:0] slope_sum_q[CHANS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= cordic_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_valid) begin
      diff_q  <= angle - den_angle_q;
      tag_a_q <= cordic_tag;
      if (!cordic_tag.job[0]) begin
        den_angle_q <= angle;
      end
    end
  end

  // Base-2 logarithm of the magnitude: leading one, then the table with linear interpolation
  // over the 16 bits below the table index
  tag_t log_tag_q[LogStages];
  logic [ExpW-1:0] log_exp_q;
  logic [LogIndexW-1:0] log_index_q;
  logic [LogInterpW-1:0] log_frac_q;
  logic log_zero_q;
  logic [LogW-1:0] log_base_q;
  logic [LogStepW-1:0] log_step_q;
  logic [LogW-1:0] log_value_q;
  logic [ExpW-1:0] lead;
  logic [LogTableW-1:0] log_lower;
  logic [LogTableW-1:0] log_upper;
  logic [MagW-1:0] normal;

  always_comb begin
    lead = '0;
    for (int b = 0; b < MagW - 1; b++) begin
      if (cordic_x[b]) lead = ExpW'(b);
    end
  end

  assign normal = MagW'(cordic_x) << (ExpW'(MagW - 1) - lead);
  assign log_lower = LOG_TABLE[9'(log_index_q)];
  assign log_upper = LOG_TABLE[9'(log_index_q)+9'd1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LogStages; s++) log_valid_q[s] <= 1'b0;
    end else begin
      log_valid_q[0] <= cordic_valid;
      log_valid_q[1] <= log_valid_q[0];
      log_valid_q[2] <= log_valid_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_valid) begin
      log_exp_q <= lead;
      log_index_q <= normal[32:25];
      log_frac_q <= normal[24:9];
      log_zero_q <= cordic_x <= 0;
      log_tag_q[0] <= cordic_tag;
    end
    if (log_valid_q[0]) begin
      log_base_q   <= log_zero_q ? '0 : (LogW'(log_exp_q) << LogFrac) + LogW'(log_lower);
      log_step_q   <= log_zero_q ? '0 : LogStepW'(log_upper - log_lower) * LogStepW'(log_frac_q);
      log_tag_q[1] <= log_tag_q[0];
    end
    if (log_valid_q[1]) begin
      log_value_q  <= log_base_q + LogW'(log_step_q >> LogInterpW);
      log_tag_q[2] <= log_tag_q[1];
    end
  end

  // Log-magnitude spread of the notch: numerator minus denominator above 100 kHz, less the same
  // below
  logic signed [SumW-1:0] slope_q;
  logic signed [SumW-1:0] slope_next;
  logic log_done;

  always_comb begin
    slope_next = slope_q;
    unique case (log_tag_q[2].job)
      JobUpperDen, JobLowerNum: slope_next = slope_q - SumW'(log_value_q);
      JobUpperNum, JobLowerDen: slope_next = slope_q + SumW'(log_value_q);
      default: slope_next = '0;
    endcase
  end

  assign log_done = log_valid_q[2] && log_tag_q[2].job == JobLowerNum;

  always_ff @(posedge clk_i) begin
    if (log_valid_q[2]) begin
      slope_q <= slope_next;
    end
  end

  // Jobs between issue and summed angle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(issue) - PendingW'(valid_a_q);
    end
  end

  // Angle sums per channel
  assign spread = upper_q - diff_q;
  assign curve  = upper_q + diff_q - (centre_q << 1);

  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && start_i) begin
      for (int c = 0; c < CHANS; c++) begin
        phase_sum_q[c] <= '0;
        group_sum_q[c] <= '0;
        curve_sum_q[c] <= '0;
        gate_phase_sum_q[c] <= '0;
        gate_group_sum_q[c] <= '0;
        gate_curve_sum_q[c] <= '0;
        slope_sum_q[c] <= '0;
      end
    end else begin
      if (log_done && log_tag_q[2].gate) begin
        for (int c = 0; c < CHANS; c++) begin
          if (log_tag_q[2].chan == ChanW'(c)) slope_sum_q[c] <= slope_sum_q[c] + slope_next;
        end
      end
      if (valid_a_q) begin
        if (tag_a_q.job == JobCentreNum) centre_q <= diff_q;
        if (tag_a_q.job == JobUpperNum) upper_q <= diff_q;
        for (int c = 0; c < CHANS; c++) begin
          if (tag_a_q.chan == ChanW'(c)) begin
            if (tag_a_q.job == JobCentreNum) begin
              phase_sum_q[c] <= phase_sum_q[c] + SumW'($signed(diff_q));
              if (tag_a_q.gate) begin
                gate_phase_sum_q[c] <= gate_phase_sum_q[c] + SumW'($signed(diff_q));
              end
            end
            if (tag_a_q.job == JobLowerNum) begin
              group_sum_q[c] <= group_sum_q[c] + SumW'($signed(spread));
              curve_sum_q[c] <= curve_sum_q[c] + SumW'($signed(curve));
              if (tag_a_q.gate) begin
                gate_group_sum_q[c] <= gate_group_sum_q[c] + SumW'($signed(spread));
                gate_curve_sum_q[c] <= gate_curve_sum_q[c] + SumW'($signed(curve));
              end
            end
          end
        end
      end
    end
  end

  // Cubic of each gated notch when its last angle is in, then of each channel's gated sums. A notch
  // request has no handshake: its jobs take at least 156 cycles of the CORDIC's input, and the cubic
  // is busy for 81, so it is always free when the next notch completes (asserted).
  logic cubic_req_valid;
  logic cubic_accept;
  logic total_wait_q;
  logic [ChanW-1:0] total_chan_q;
  logic signed [SumW-1:0] cubic_phase;
  logic signed [SumW-1:0] cubic_spread;
  logic signed [SumW-1:0] cubic_curve;
  logic signed [SumW-1:0] cubic_slope;
  logic signed [SumW-1:0] notch_phase_q;
  logic signed [SumW-1:0] notch_spread_q;
  logic signed [SumW-1:0] notch_curve_q;
  cubic_tag_t cubic_req_tag;
  logic signed [CubicW-1:0] cubic_value;
  logic notch_done;

  assign notch_done = valid_a_q && tag_a_q.job == JobLowerNum;

  always_ff @(posedge clk_i) begin
    if (notch_done) begin
      notch_phase_q  <= SumW'($signed(centre_q));
      notch_spread_q <= SumW'($signed(spread));
      notch_curve_q  <= SumW'($signed(curve));
    end
  end

  always_comb begin
    cubic_req_valid = log_done && log_tag_q[2].gate;
    cubic_phase = notch_phase_q;
    cubic_spread = notch_spread_q;
    cubic_curve = notch_curve_q;
    cubic_slope = slope_next;
    cubic_req_tag = '{chan: log_tag_q[2].chan, total: 1'b0};
    if (state_q == TOTAL) begin
      cubic_req_valid = !total_wait_q;
      cubic_phase = '0;
      cubic_spread = '0;
      cubic_curve = '0;
      cubic_slope = '0;
      for (int c = 0; c < CHANS; c++) begin
        if (total_chan_q == ChanW'(c)) begin
          cubic_phase  = gate_phase_sum_q[c];
          cubic_spread = gate_group_sum_q[c];
          cubic_curve  = gate_curve_sum_q[c];
          cubic_slope  = slope_sum_q[c];
        end
      end
      cubic_req_tag = '{chan: total_chan_q, total: 1'b1};
    end
  end

  assign cubic_accept = cubic_req_valid && cubic_ready;

  bg_notch_cubic #(
      .IN_W (SumW),
      .OUT_W(CubicW),
      .TAG_T(cubic_tag_t)
  ) u_cubic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (cubic_req_valid),
      .req_ready_o (cubic_ready),
      .req_phase_i (cubic_phase),
      .req_spread_i(cubic_spread),
      .req_curve_i (cubic_curve),
      .req_slope_i (cubic_slope),
      .req_tag_i   (cubic_req_tag),
      .rsp_valid_o (cubic_valid),
      .rsp_value_o (cubic_value),
      .rsp_tag_o   (cubic_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_wait_q <= 1'b0;
      total_chan_q <= '0;
      settle_q     <= '0;
    end else begin
      if (state_q == IDLE) begin
        total_chan_q <= '0;
      end else if (cubic_valid && cubic_tag.total) begin
        total_chan_q <= total_chan_q + ChanW'(1);
      end
      if (state_q == TOTAL && cubic_accept) begin
        total_wait_q <= 1'b1;
      end else if (cubic_valid) begin
        total_wait_q <= 1'b0;
      end
      if (state_q != SETTLE) begin
        settle_q <= 2'(SettleCycles - 1);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // Cubic sums per channel, and the stack correction from them
  logic signed [StackW-1:0] single_sum_q[CHANS];
  logic signed [StackW-1:0] total_q[CHANS];
  logic signed [StackW-1:0] stack_q[CHANS];

  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && start_i) begin
      for (int c = 0; c < CHANS; c++) begin
        single_sum_q[c] <= '0;
        total_q[c] <= '0;
      end
    end else if (cubic_valid) begin
      for (int c = 0; c < CHANS; c++) begin
        if (cubic_tag.chan == ChanW'(c)) begin
          if (cubic_tag.total) begin
            total_q[c] <= StackW'(cubic_value);
          end else begin
            single_sum_q[c] <= single_sum_q[c] + StackW'(cubic_value);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CHANS; c++) begin
      stack_q[c] <= total_q[c] - single_sum_q[c];
    end
  end

  // Phase seen by the tracking point in 2^-27 turns, 8 P + 133 C + X / 2^20, two stages ahead
  // of publication. SETTLE holds busy_o until both stages have taken the last cubic.
  logic signed [SeenW-1:0] seen_q[CHANS];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < CHANS; l++) begin
      seen_q[l] <= (SeenW'(phase_sum_q[l]) <<< 3) + (SeenW'(curve_sum_q[l]) <<< 7) +
          (SeenW'(curve_sum_q[l]) <<< 2) + SeenW'(curve_sum_q[l]) +
          SeenW'(stack_q[l] >>> StackShift);
    end
  end

  // Delays in 2^-16 samples
  function automatic logic signed [31:0] phase_delay(logic signed [SeenW-1:0] seen);
    logic signed [SeenW-1:0] sum;
    logic signed [SeenW+3:0] scaled;
    sum = seen >>> 3;
    scaled = -(((SeenW + 4)'(sum) <<< 3) + ((SeenW + 4)'(sum) <<< 1)) + (SeenW + 4)'(128);
    return 32'(scaled >>> 8);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dly_o <= '0;
    end else if (publish_i) begin
      dly_o.phase_delay0 <= phase_delay(seen_q[0]);
      dly_o.phase_delay1 <= phase_delay(seen_q[1]);
      dly_o.group_delay0 <= -(32'(group_sum_q[0]) <<< 2);
      dly_o.group_delay1 <= -(32'(group_sum_q[1]) <<< 2);
      if (CHANS > Loops) begin
        dly_o.phase_delay2 <= phase_delay(seen_q[CHANS-1]);
        dly_o.group_delay2 <= -(32'(group_sum_q[CHANS-1]) <<< 2);
      end
    end
  end

  assign busy_o = state_q != IDLE;

  // Residual and zero flag of the CORDIC, and the top and lowest bits of the normalized
  // magnitude, are not used
  logic unused;
  assign unused = ^{cordic_y, cordic_zero, normal[MagW-1], normal[8:0]};

`ifndef SYNTHESIS
  // The cubic is free whenever a notch's results are complete
  a_cubic_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_done |-> cubic_ready)
  else $error("notch stack cubic busy when a notch completed");

  // A report ends before the next one is due
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == IDLE)
  else $error("notch delay report started while one is running");
`endif

endmodule

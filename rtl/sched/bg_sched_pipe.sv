// Event datapath of the scheduler. One event per cycle enters with its slot; the slot's
// settings and timing row are read from two register files, and a token's timestamp from the
// tick history one stage later. The group advance and the pulse times are computed over five
// stages with at most two adder levels each, and the last stage writes the timing row, the
// channel state, and the token, window or interval it produced. The slot is kept out of
// arbitration until that write, so a row is never read stale.
module bg_sched_pipe
  import bg_sched_pkg::*;
#(
    parameter int unsigned FE_DELAY_Q4 = bg_pkg::BG_FE_DELAY_Q4,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned IDX_W = bg_pkg::BG_IDX_W
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Event from the arbiter
    input  logic                                     event_valid_i,
    input  logic             [SLOT_W-1:0]            event_slot_i,
    input  event_e                                   event_kind_i,
    input  logic                                     event_lost_i,
    input  logic             [ SLOTS-1:0][IDX_W-1:0] main_due_i,
    input  logic             [ SLOTS-1:0][IDX_W-1:0] interval_due_i,
    // Tick history
    input  logic                                     tick_i,
    input  logic             [ HistW-1:0]            tick_n_i,
    input  bg_pkg::bg_time_t                         tick_ts_i,
    input  logic             [ IDX_W-1:0]            n_last_i,
    // Slot flags
    input  logic             [ SLOTS-1:0][ SeqW-1:0] seq_i,
    input  logic             [ SLOTS-1:0]            enabled_i,
    input  logic             [ SLOTS-1:0]            commit_pending_i,
    // Update store
    output logic                                     take_o,
    output logic             [SLOT_W-1:0]            take_slot_o,
    input  update_t                                  take_i,
    // Commit
    output logic                                     apply_o,
    output logic             [SLOT_W-1:0]            apply_slot_o,
    output logic                                     apply_enable_o,
    output logic                                     apply_start_o,
    input  logic                                     commit_accepted_i,
    input  commit_words_t                            commit_words_i,
    // Channel writeback
    output logic                                     wb_valid_o,
    output logic             [SLOT_W-1:0]            wb_slot_o,
    output logic                                     wb_state_we_o,
    output main_state_e                              wb_state_o,
    output logic                                     wb_main_due_we_o,
    output logic             [ IDX_W-1:0]            wb_main_due_o,
    output logic                                     wb_armed_we_o,
    output logic                                     wb_armed_o,
    output logic                                     wb_interval_due_we_o,
    output logic             [ IDX_W-1:0]            wb_interval_due_o,
    // Products
    output logic                                     entry_valid_o,
    output entry_t                                   entry_o,
    output logic                                     interval_valid_o,
    output logic             [SLOT_W-1:0]            interval_slot_o,
    output logic             [ IDX_W-1:0]            interval_first_o,
    output logic             [ IDX_W-1:0]            interval_last_o,
    output logic                                     lost_o
);

  localparam int unsigned FirstStage = 1;
  localparam int unsigned LastStage = 7;
  localparam int unsigned GW = $bits(bg_pkg::bg_stime_t);
  localparam logic [PulseCountW-1:0] PulsesMax = PulseCountW'(bg_pkg::BG_PULSES);
  localparam logic [TapCountW-1:0] TapsMax = TapCountW'(bg_pkg::BG_TAPS);

  // Context carried down the pipeline
  typedef struct packed {
    event_e                 kind;
    logic [SLOT_W-1:0]      slot;
    logic                   lost;
    logic [IDX_W-1:0]       main_due;
    logic [IDX_W-1:0]       interval_due;
    logic [SeqW-1:0]        seq;
    logic                   pending;
    logic                   enable;
    settings_t              settings;
    timing_t                timing;
    update_t                update;
    logic                   hit;
    bg_pkg::bg_time_t       ts;
    logic [PulseCountW-1:0] q;
  } ctx_t;

  // Values computed on the way. The next group start is summed in carry-save form (sum and
  // carry words), then resolved 32 bits per stage, so no stage holds a long carry chain.
  typedef struct packed {
    logic [20:0]        product;
    logic [GW-1:0]      sums;
    logic [GW-1:0]      carries;
    logic [GW-1:0]      phase;
    logic [15:0]        cycle10;
    logic [32:0]        g_low;
    logic [32:0]        g_mid;
    logic [9:0]         interval_back;
    logic [31:0]        window_ahead;
    logic [8:0]         taps_span;
    logic signed [31:0] advance_offset;
    logic signed [31:0] interval_offset;
    logic [31:0]        window_offset;
    bg_pkg::bg_stime_t  g;
    logic               code_neg;
    logic               data;
    logic               last_window;
    logic               last_interval;
    logic [IDX_W-1:0]   m0;
    logic [IDX_W-1:0]   first;
    logic [IDX_W-1:0]   last;
  } calc_t;

  logic [LastStage:FirstStage] valid_q;
  ctx_t [LastStage:FirstStage] ctx_q;
  calc_t [LastStage:FirstStage] calc_q;

  settings_t settings_rd;
  timing_t timing_rd;

  // Stage 0: register file read
  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH($bits(settings_t))
  ) u_settings (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (apply_o && commit_accepted_i),
      .waddr_i(apply_slot_o),
      .wdata_i(commit_words_i.settings),
      .re_i   (event_valid_i),
      .raddr_i(event_slot_i),
      .rdata_o(settings_rd)
  );

  timing_t timing_wr;

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH($bits(timing_t))
  ) u_timing (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (valid_q[LastStage]),
      .waddr_i(ctx_q[LastStage].slot),
      .wdata_i(timing_wr),
      .re_i   (event_valid_i),
      .raddr_i(event_slot_i),
      .rdata_o(timing_rd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:FirstStage], event_valid_i};
    end
  end

  ctx_t ctx0;

  always_comb begin
    ctx0 = '0;
    ctx0.kind = event_kind_i;
    ctx0.slot = event_slot_i;
    ctx0.lost = event_lost_i;
    ctx0.main_due = main_due_i[event_slot_i];
    ctx0.interval_due = interval_due_i[event_slot_i];
  end

  // Tick history. Ticks come one sample apart, so the entry of an index less than HistDepth
  // ticks old holds that tick's timestamp exactly when the tick came after reset, and the
  // count of ticks since reset stands in for a valid bit and a tag per entry.
  logic [HistCountW-1:0] hist_count_q;
  logic hist_read;
  logic [HistW-1:0] hist_index;
  bg_pkg::bg_time_t hist_ts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_count_q <= '0;
    end else if (tick_i && (hist_count_q != HistCountW'(HistDepth))) begin
      hist_count_q <= hist_count_q + 1'b1;
    end
  end

  bg_ram_tp #(
      .DEPTH(HistDepth),
      .WIDTH($bits(bg_pkg::bg_time_t))
  ) u_history (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (tick_i),
      .waddr_i(tick_n_i),
      .wdata_i(tick_ts_i),
      .re_i   (hist_read),
      .raddr_i(hist_index),
      .rdata_o(hist_ts)
  );

  // Stage 1: slot flags, update store, commit words, history read
  ctx_t ctx1;
  ctx_t ctx1_in;
  logic [IDX_W-1:0] token_age;
  logic enabled1;
  logic accepted1;
  logic start1;

  assign ctx1_in = ctx_q[FirstStage];
  assign take_o = valid_q[FirstStage] && (ctx1_in.kind == EV_ADVANCE);
  assign take_slot_o = ctx1_in.slot;
  assign apply_o = valid_q[FirstStage] && (ctx1_in.kind == EV_APPLY);
  assign apply_slot_o = ctx1_in.slot;
  assign enabled1 = enabled_i[ctx1_in.slot];
  assign accepted1 = commit_accepted_i;
  assign start1 = accepted1 && commit_words_i.enable && (!enabled1 || commit_words_i.restart);
  assign apply_enable_o = accepted1 ? commit_words_i.enable : enabled1;
  assign apply_start_o = start1;
  assign hist_read = valid_q[FirstStage] && (ctx1_in.kind == EV_TOKEN);
  assign hist_index = timing_rd.g.n[HistW-1:0];
  assign token_age = n_last_i - timing_rd.g.n[IDX_W-1:0];

  always_comb begin
    ctx1 = ctx1_in;
    ctx1.seq = seq_i[ctx1_in.slot];
    ctx1.pending = commit_pending_i[ctx1_in.slot];
    ctx1.enable = apply_enable_o;
    ctx1.settings = settings_rd;
    ctx1.timing = timing_rd;
    ctx1.update = '0;
    ctx1.hit = token_age < IDX_W'(hist_count_q);
    unique case (ctx1_in.kind)
      EV_WINDOW: ctx1.q = PulseCountW'(timing_rd.p_window) + 1'b1;
      EV_INTERVAL: ctx1.q = PulseCountW'(timing_rd.p_interval) + 1'b1;
      default: ctx1.q = '0;
    endcase
    if (ctx1_in.kind == EV_ADVANCE) begin
      ctx1.update = take_i;
    end
    if (ctx1_in.kind == EV_APPLY) begin
      if (accepted1) begin
        ctx1.settings = commit_words_i.settings;
      end
      if (start1) begin
        ctx1.timing.g = commit_words_i.start;
        ctx1.timing.rate = '0;
        ctx1.timing.parity = 1'b0;
        ctx1.timing.start = 1'b1;
        ctx1.timing.late = 1'b0;
      end
    end
  end

  // Carry-save adder: three words in, sum and carry words out
  function automatic logic [2*GW-1:0] csa(logic [GW-1:0] a, logic [GW-1:0] b, logic [GW-1:0] c);
    logic [GW-1:0] sum;
    logic [GW-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {carry, sum};
  endfunction

  // Stage 2: timestamp, products, first carry-save level
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the context fields it needs; the rest only ride along
  ctx_t ctx2;
  /* verilator lint_on UNUSEDSIGNAL */
  calc_t calc2;
  logic signed [bg_pkg::BG_TRIM_W-1:0] rate2;
  logic [GW-1:0] gri2;
  logic [GW-1:0] rate_word2;
  logic [PulseW-1:0] p_window2;
  logic [PulseW-1:0] p_interval2;
  logic [PulseMaskW-1:0] code2;

  always_comb begin
    ctx2 = ctx_q[2];
    if (ctx_q[2].kind == EV_TOKEN && ctx_q[2].hit) begin
      ctx2.ts = hist_ts;
    end
  end

  assign p_window2 = ctx2.timing.p_window;
  assign p_interval2 = ctx2.timing.p_interval;
  assign code2 = ctx2.timing.parity ? ctx2.settings.code_b : ctx2.settings.code_a;
  assign rate2 = ctx2.update.valid ? ctx2.update.rate : ctx2.timing.rate;

  always_comb begin
    calc2 = '0;
    calc2.product = 21'(ctx2.q) * 21'(ctx2.settings.spacing);

    // Group advance terms, zero for every other event
    gri2 = '0;
    rate_word2 = '0;
    if (ctx2.kind == EV_ADVANCE) begin
      gri2 = GW'({ctx2.settings.gri_int, ctx2.settings.gri_frac});
      rate_word2 = GW'(rate2);
      calc2.phase = GW'(ctx2.update.phase);
      calc2.cycle10 = (16'(ctx2.update.cycle) <<< 3) + (16'(ctx2.update.cycle) <<< 1);
    end
    {calc2.carries, calc2.sums} = csa(ctx2.timing.g, gri2, rate_word2);

    // Pulse offsets
    calc2.interval_back = 10'(ctx2.settings.track_pt) + 10'(IntervalLead);
    calc2.window_ahead = ((32'(WindowSpanSamples) - 32'(ctx2.settings.track_pt)) << 4) +
        32'(FE_DELAY_Q4);
    calc2.taps_span = {ctx2.settings.ntaps, 2'd0} - 9'd1;
    calc2.advance_offset = $signed({8'd0, ctx2.settings.gri_int}) - $signed(32'(AdvanceLead));

    // Window and interval fields
    calc2.code_neg = code2[p_window2];
    calc2.data = ctx2.settings.data_mask[p_window2];
    calc2.last_window = PulseCountW'(p_window2) == (ctx2.settings.npulses - 1'b1);
    calc2.last_interval = PulseCountW'(p_interval2) == (ctx2.settings.npulses - 1'b1);
    calc2.m0 = ctx2.main_due - IDX_W'(WindowLast);
    calc2.first = ctx2.interval_due + IDX_W'(IntervalLead);
  end

  // Stage 3: last carry-save levels, low word of the next group start, pulse offsets
  calc_t calc3;
  calc_t calc3_in;
  logic [GW-1:0] sum3;
  logic [GW-1:0] carry3;
  logic [GW-1:0] cycle_word3;

  assign calc3_in = calc_q[3];
  assign cycle_word3 = {{(GW - 48) {calc3_in.cycle10[15]}}, calc3_in.cycle10, 32'd0};

  always_comb begin
    calc3 = calc3_in;
    {carry3, sum3} = csa(calc3_in.sums, calc3_in.carries, calc3_in.phase);
    {calc3.carries, calc3.sums} = csa(sum3, carry3, cycle_word3);
    calc3.g_low = {1'b0, calc3.sums[31:0]} + {1'b0, calc3.carries[31:0]};
    calc3.interval_offset = $signed({11'd0, calc3_in.product}) -
        $signed({22'd0, calc3_in.interval_back});
    calc3.window_offset = {7'd0, calc3_in.product, 4'd0} + calc3_in.window_ahead;
    calc3.last = calc3_in.first + {23'd0, calc3_in.taps_span};
  end

  // Stage 4: middle word
  calc_t calc4;
  calc_t calc4_in;

  assign calc4_in = calc_q[4];

  always_comb begin
    calc4 = calc4_in;
    calc4.g_mid = {1'b0, calc4_in.sums[63:32]} + {1'b0, calc4_in.carries[63:32]} +
        33'(calc4_in.g_low[32]);
  end

  // Stage 5: high word
  calc_t calc5;
  calc_t calc5_in;
  logic [31:0] g_high5;

  assign calc5_in = calc_q[5];
  assign g_high5  = calc5_in.sums[95:64] + calc5_in.carries[95:64] + 32'(calc5_in.g_mid[32]);

  always_comb begin
    calc5   = calc5_in;
    calc5.g = {g_high5, calc5_in.g_mid[31:0], calc5_in.g_low[31:0]};
  end

  // Stage 6: due indices of the armed events
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the context fields it needs; the rest only ride along
  ctx_t ctx6;
  /* verilator lint_on UNUSEDSIGNAL */
  calc_t calc6;
  logic [IDX_W-1:0] g_index6;
  logic [IDX_W-1:0] interval_due6;
  logic [IDX_W-1:0] advance_due6;
  logic [37:0] window_sum6;
  logic [IDX_W-1:0] window_due6;
  logic [31:0] window_sub6;
  logic [65:2] g_bits6;

  assign ctx6 = ctx_q[6];
  assign calc6 = calc_q[6];
  assign g_index6 = calc6.g.n[IDX_W-1:0];
  assign g_bits6 = {calc6.g.n[33:0], calc6.g.frac[31:2]};
  assign interval_due6 = g_index6 + calc6.interval_offset;
  assign advance_due6 = g_index6 + calc6.advance_offset;
  assign window_sum6 = g_bits6[65:28] + {6'd0, calc6.window_offset};
  assign window_due6 = window_sum6[37:6];
  assign window_sub6 = {window_sum6[5:0], g_bits6[27:2]};

  // Results of stage 6, registered into stage 7
  typedef struct packed {
    timing_t          timing;
    logic             state_we;
    main_state_e      state;
    logic             main_due_we;
    logic [IDX_W-1:0] main_due;
    logic             armed_we;
    logic             armed;
    logic             interval_due_we;
    logic [IDX_W-1:0] interval_due;
    logic             entry_valid;
    entry_t           entry;
    logic             interval_valid;
  } result_t;

  result_t result6;
  result_t result_q;
  window_aux_t aux6;

  always_comb begin
    result6 = '0;
    result6.timing = ctx6.timing;
    result6.state = ST_DISABLED;
    aux6 = '0;

    // Queue entry, used by tokens and windows
    result6.entry.slot = ctx6.slot;
    result6.entry.seq = ctx6.seq;
    result6.entry.parity = ctx6.timing.parity;
    result6.entry.npulses = ctx6.settings.npulses;
    result6.entry.g = calc6.g;

    unique case (ctx6.kind)
      EV_TOKEN: begin
        result6.entry_valid = 1'b1;
        result6.entry.token = 1'b1;
        result6.entry.start = ctx6.timing.start;
        result6.entry.late = ctx6.timing.late;
        result6.entry.lost = !ctx6.hit;
        result6.entry.aux = ctx6.ts;
        result6.timing.untimed = !ctx6.hit;
        result6.state_we = 1'b1;
        result6.state = ST_WINDOW;
        result6.main_due_we = 1'b1;
        result6.main_due = window_due6;
        result6.timing.sub = window_sub6;
        result6.timing.p_window = '0;
        result6.timing.start = 1'b0;
        result6.timing.late = 1'b0;
      end
      EV_WINDOW: begin
        aux6.ntaps = ctx6.settings.ntaps;
        aux6.m0 = calc6.m0;
        aux6.sub = ctx6.timing.sub;
        result6.entry_valid = 1'b1;
        // A group whose token found no timestamp has no time, so none of its windows is measured
        result6.entry.lost = ctx6.lost || ctx6.timing.untimed;
        result6.entry.pulse = ctx6.timing.p_window;
        result6.entry.last = calc6.last_window;
        result6.entry.data = calc6.data;
        result6.entry.code_neg = calc6.code_neg;
        result6.entry.aux = aux6;
        result6.state_we = 1'b1;
        result6.main_due_we = 1'b1;
        if (calc6.last_window) begin
          result6.state = ST_ADVANCE;
          result6.main_due = advance_due6;
        end else begin
          result6.state = ST_WINDOW;
          result6.main_due = window_due6;
          result6.timing.sub = window_sub6;
          result6.timing.p_window = ctx6.timing.p_window + 1'b1;
        end
      end
      EV_INTERVAL: begin
        result6.interval_valid = 1'b1;
        result6.armed_we = 1'b1;
        if (calc6.last_interval) begin
          result6.armed = 1'b0;
        end else begin
          result6.armed = 1'b1;
          result6.interval_due_we = 1'b1;
          result6.interval_due = interval_due6;
          result6.timing.p_interval = ctx6.timing.p_interval + 1'b1;
        end
      end
      EV_ADVANCE: begin
        result6.timing.g = calc6.g;
        result6.timing.rate = ctx6.update.valid ? ctx6.update.rate : ctx6.timing.rate;
        result6.timing.parity = !ctx6.timing.parity;
        result6.timing.p_window = '0;
        result6.timing.p_interval = '0;
        result6.timing.start = 1'b0;
        result6.timing.late = ctx6.update.valid && ctx6.update.late;
        result6.state_we = 1'b1;
        result6.armed_we = 1'b1;
        if (ctx6.pending) begin
          result6.state = ST_GRANT;
          result6.armed = 1'b0;
        end else begin
          result6.state = ST_TOKEN;
          result6.main_due_we = 1'b1;
          result6.main_due = g_index6;
          result6.armed = 1'b1;
          result6.interval_due_we = 1'b1;
          result6.interval_due = interval_due6;
        end
      end
      default: begin
        result6.timing.p_window = '0;
        result6.timing.p_interval = '0;
        result6.state_we = 1'b1;
        result6.armed_we = 1'b1;
        if (ctx6.enable) begin
          result6.state = ST_TOKEN;
          result6.main_due_we = 1'b1;
          result6.main_due = g_index6;
          result6.armed = 1'b1;
          result6.interval_due_we = 1'b1;
          result6.interval_due = interval_due6;
        end else begin
          result6.state = ST_DISABLED;
          result6.armed = 1'b0;
        end
      end
    endcase
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    ctx_q[FirstStage] <= ctx0;
    ctx_q[2] <= ctx1;
    ctx_q[3] <= ctx2;
    for (int unsigned k = 4; k <= LastStage; k++) begin
      ctx_q[k] <= ctx_q[k-1];
    end
    calc_q[FirstStage] <= '0;
    calc_q[2] <= '0;
    calc_q[3] <= calc2;
    calc_q[4] <= calc3;
    calc_q[5] <= calc4;
    calc_q[6] <= calc5;
    calc_q[LastStage] <= calc6;
    result_q <= result6;
  end

  // Stage 7: writeback
  assign timing_wr = result_q.timing;
  assign wb_valid_o = valid_q[LastStage];
  assign wb_slot_o = ctx_q[LastStage].slot;
  assign wb_state_we_o = result_q.state_we;
  assign wb_state_o = result_q.state;
  assign wb_main_due_we_o = result_q.main_due_we;
  assign wb_main_due_o = result_q.main_due;
  assign wb_armed_we_o = result_q.armed_we;
  assign wb_armed_o = result_q.armed;
  assign wb_interval_due_we_o = result_q.interval_due_we;
  assign wb_interval_due_o = result_q.interval_due;
  assign entry_valid_o = valid_q[LastStage] && result_q.entry_valid;
  assign entry_o = result_q.entry;
  assign interval_valid_o = valid_q[LastStage] && result_q.interval_valid;
  assign interval_slot_o = ctx_q[LastStage].slot;
  assign interval_first_o = calc_q[LastStage].first;
  assign interval_last_o = calc_q[LastStage].last;
  assign lost_o = entry_valid_o && !result_q.entry.token && result_q.entry.lost;

`ifndef SYNTHESIS
  a_apply_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_o && commit_accepted_i && commit_words_i.enable |->
      (commit_words_i.settings.npulses inside {[PulseCountW'(1) : PulsesMax]}) &&
      (commit_words_i.settings.ntaps inside {[TapCountW'(1) : TapsMax]}))
  else $error("bg_sched_pipe: applied pulse or tap count out of range");
  a_one_event_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> !(valid_q[FirstStage] && (ctx_q[FirstStage].slot == event_slot_i)))
  else $error("bg_sched_pipe: second event of a slot in the pipeline");
  a_hist_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_count_q <= HistCountW'(HistDepth))
  else $error("bg_sched_pipe: tick history count past the history depth");
`endif

endmodule

// Slot scheduler: keeps the group timing of every station slot and feeds the correlator's job
// queue with group tokens and pulse windows, and the cross-rate unit with predicted pulse
// intervals. Due events of all slots are found by parallel compares and handled one per
// cycle by a single pipelined datapath. Settings change only at a slot's commit point,
// through the grant, answer and broadcast handshake with the host.
module bg_sched
  import bg_sched_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type tick_t = bg_pkg::bg_tick_t,
    parameter type bb_t = bg_pkg::bg_bb_t,
    parameter type upd_t = bg_pkg::bg_upd_t,
    parameter type grant_t = bg_pkg::bg_grant_t,
    parameter type commit_t = bg_pkg::bg_commit_t,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter type job_t = bg_pkg::bg_job_t,
    parameter type xint_t = bg_pkg::bg_xint_t,
    parameter type err_t = bg_pkg::bg_err_t,
    parameter int unsigned FE_DELAY_Q4 = bg_pkg::BG_FE_DELAY_Q4,
    parameter int unsigned QUEUE_DEPTH = 128
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           sched_en_i,
    input  logic    [bg_pkg::BG_SLOTS-1:0] commit_pending_i,
    // Sample ticks
    input  logic                           tick_valid_i,
    output logic                           tick_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Windows are timed by sample index, so the tick's increment is not needed
    input  tick_t                          tick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // 250 kHz stream
    input  logic                           bb_valid_i,
    output logic                           bb_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the beat's index is used, because the samples go to the correlator's ring
    input  bb_t                            bb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Group updates
    input  logic                           upd_valid_i,
    output logic                           upd_ready_o,
    input  upd_t                           upd_i,
    // Commit handshake
    output logic                           grant_valid_o,
    input  logic                           grant_ready_i,
    output grant_t                         grant_o,
    input  logic                           commit_valid_i,
    output logic                           commit_ready_o,
    input  commit_t                        commit_i,
    input  logic                           cfgbc_valid_i,
    output logic                           cfgbc_ready_o,
    input  cfgbc_t                         cfgbc_i,
    // Job queue
    output logic                           job_valid_o,
    input  logic                           job_ready_i,
    output job_t                           job_o,
    // Predicted pulse intervals
    output logic                           xint_valid_o,
    input  logic                           xint_ready_i,
    output xint_t                          xint_o,
    // Errors
    output err_t                           err_o
);

  localparam int unsigned Slots = bg_pkg::BG_SLOTS;
  localparam int unsigned SlotW = bg_pkg::BG_SLOT_W;
  localparam int unsigned IdxW = bg_pkg::BG_IDX_W;

  // Stream inputs
  logic ready_q;
  logic tick;
  logic n_seen_q;
  logic [IdxW-1:0] n_last_q;
  logic m_seen_q;
  logic [IdxW-1:0] m_last_q;

  assign tick_ready_o = ready_q;
  assign bb_ready_o = ready_q;
  assign tick = tick_valid_i && tick_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      n_seen_q <= 1'b0;
      n_last_q <= '0;
      m_seen_q <= 1'b0;
      m_last_q <= '0;
    end else begin
      ready_q <= 1'b1;
      if (tick) begin
        n_seen_q <= 1'b1;
        n_last_q <= tick_i.n[IdxW-1:0];
      end
      if (bb_valid_i && bb_ready_o) begin
        m_seen_q <= 1'b1;
        m_last_q <= bb_i.m[IdxW-1:0];
      end
    end
  end

  // Events and their products
  logic event_valid;
  logic [SlotW-1:0] event_slot;
  event_e event_kind;
  logic event_lost;
  logic entry_valid;
  entry_t entry;
  logic interval_valid;
  logic [SlotW-1:0] interval_slot;
  logic [IdxW-1:0] interval_first;
  logic [IdxW-1:0] interval_last;
  logic window_room;
  logic token_room;
  logic interval_room;
  logic event_entry;
  logic event_interval;

  assign event_entry = event_valid && (event_kind inside {EV_TOKEN, EV_WINDOW});
  assign event_interval = event_valid && (event_kind == EV_INTERVAL);

  // Slot channels and arbiter
  logic [Slots-1:0][IdxW-1:0] main_due;
  logic [Slots-1:0][IdxW-1:0] interval_due;
  logic wb_valid;
  logic [SlotW-1:0] wb_slot;
  logic wb_state_we;
  main_state_e wb_state;
  logic wb_main_due_we;
  logic [IdxW-1:0] wb_main_due;
  logic wb_armed_we;
  logic wb_armed;
  logic wb_interval_due_we;
  logic [IdxW-1:0] wb_interval_due;
  logic [Slots-1:0] grant_cand;
  logic [Slots-1:0] grant_cand_enabled;
  logic granted;
  logic to_apply;
  logic [SlotW-1:0] commit_slot;
  logic queue_full;
  logic [SlotW-1:0] queue_full_slot;

  bg_sched_slots #(
      .NUM_SLOTS(int'(CFG.num_slots))
  ) u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sched_en_i          (sched_en_i),
      .commit_pending_i    (commit_pending_i),
      .tick_i              (tick),
      .n_seen_i            (n_seen_q),
      .n_last_i            (n_last_q),
      .m_seen_i            (m_seen_q),
      .m_last_i            (m_last_q),
      .window_room_i       (window_room),
      .token_room_i        (token_room),
      .interval_room_i     (interval_room),
      .event_valid_o       (event_valid),
      .event_slot_o        (event_slot),
      .event_kind_o        (event_kind),
      .event_lost_o        (event_lost),
      .main_due_o          (main_due),
      .interval_due_o      (interval_due),
      .wb_valid_i          (wb_valid),
      .wb_slot_i           (wb_slot),
      .wb_state_we_i       (wb_state_we),
      .wb_state_i          (wb_state),
      .wb_main_due_we_i    (wb_main_due_we),
      .wb_main_due_i       (wb_main_due),
      .wb_armed_we_i       (wb_armed_we),
      .wb_armed_i          (wb_armed),
      .wb_interval_due_we_i(wb_interval_due_we),
      .wb_interval_due_i   (wb_interval_due),
      .grant_cand_o        (grant_cand),
      .grant_cand_enabled_o(grant_cand_enabled),
      .granted_i           (granted),
      .to_apply_i          (to_apply),
      .commit_slot_i       (commit_slot),
      .queue_full_o        (queue_full),
      .queue_full_slot_o   (queue_full_slot)
  );

  // Update store
  logic [Slots-1:0][SeqW-1:0] seq;
  logic [Slots-1:0] enabled;
  logic take;
  logic [SlotW-1:0] take_slot;
  update_t take_update;
  logic apply;
  logic [SlotW-1:0] apply_slot;
  logic apply_enable;
  logic apply_start;
  logic late;
  logic [SlotW-1:0] late_slot;

  bg_sched_upd #(
      .upd_t(upd_t)
  ) u_upd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .upd_valid_i   (upd_valid_i),
      .upd_ready_o   (upd_ready_o),
      .upd_i         (upd_i),
      .take_i        (take),
      .take_slot_i   (take_slot),
      .take_o        (take_update),
      .apply_i       (apply),
      .apply_slot_i  (apply_slot),
      .apply_enable_i(apply_enable),
      .apply_start_i (apply_start),
      .seq_o         (seq),
      .enabled_o     (enabled),
      .late_o        (late),
      .late_slot_o   (late_slot)
  );

  // Commit handshake
  logic commit_accepted;
  commit_words_t commit_words;

  bg_sched_commit #(
      .grant_t (grant_t),
      .commit_t(commit_t),
      .cfgbc_t (cfgbc_t)
  ) u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (grant_cand),
      .cand_enabled_i(grant_cand_enabled),
      .grant_valid_o (grant_valid_o),
      .grant_ready_i (grant_ready_i),
      .grant_o       (grant_o),
      .commit_valid_i(commit_valid_i),
      .commit_ready_o(commit_ready_o),
      .commit_i      (commit_i),
      .cfgbc_valid_i (cfgbc_valid_i),
      .cfgbc_ready_o (cfgbc_ready_o),
      .cfgbc_i       (cfgbc_i),
      .granted_o     (granted),
      .to_apply_o    (to_apply),
      .slot_o        (commit_slot),
      .done_i        (apply),
      .accepted_o    (commit_accepted),
      .words_o       (commit_words)
  );

  // Event datapath
  logic lost;

  bg_sched_pipe #(
      .FE_DELAY_Q4(FE_DELAY_Q4)
  ) u_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .event_valid_i       (event_valid),
      .event_slot_i        (event_slot),
      .event_kind_i        (event_kind),
      .event_lost_i        (event_lost),
      .main_due_i          (main_due),
      .interval_due_i      (interval_due),
      .tick_i              (tick),
      .tick_n_i            (tick_i.n[HistW-1:0]),
      .tick_ts_i           (tick_i.ts),
      .n_last_i            (n_last_q),
      .seq_i               (seq),
      .enabled_i           (enabled),
      .commit_pending_i    (commit_pending_i),
      .take_o              (take),
      .take_slot_o         (take_slot),
      .take_i              (take_update),
      .apply_o             (apply),
      .apply_slot_o        (apply_slot),
      .apply_enable_o      (apply_enable),
      .apply_start_o       (apply_start),
      .commit_accepted_i   (commit_accepted),
      .commit_words_i      (commit_words),
      .wb_valid_o          (wb_valid),
      .wb_slot_o           (wb_slot),
      .wb_state_we_o       (wb_state_we),
      .wb_state_o          (wb_state),
      .wb_main_due_we_o    (wb_main_due_we),
      .wb_main_due_o       (wb_main_due),
      .wb_armed_we_o       (wb_armed_we),
      .wb_armed_o          (wb_armed),
      .wb_interval_due_we_o(wb_interval_due_we),
      .wb_interval_due_o   (wb_interval_due),
      .entry_valid_o       (entry_valid),
      .entry_o             (entry),
      .interval_valid_o    (interval_valid),
      .interval_slot_o     (interval_slot),
      .interval_first_o    (interval_first),
      .interval_last_o     (interval_last),
      .lost_o              (lost)
  );

  // Job queue
  entry_t queue_out;

  bg_sched_queue #(
      .T      (entry_t),
      .DEPTH  (QUEUE_DEPTH),
      .RESERVE(TokenReserve)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (event_entry),
      .in_valid_i    (entry_valid),
      .in_data_i     (entry),
      .out_valid_o   (job_valid_o),
      .out_ready_i   (job_ready_i),
      .out_data_o    (queue_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the room flags are used
      .free_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .room_o        (token_room),
      .reserve_room_o(window_room)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // A window's aux word has pad bits above its m0, sub and ntaps fields
  window_aux_t queue_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_aux = queue_out.aux;

  always_comb begin
    job_o = '0;
    job_o.kind = queue_out.token ? bg_pkg::BG_JOB_TOKEN : bg_pkg::BG_JOB_WINDOW;
    job_o.slot = queue_out.slot;
    job_o.seq = queue_out.seq;
    job_o.parity = queue_out.parity;
    job_o.start = queue_out.start;
    job_o.pulse = queue_out.pulse;
    job_o.last = queue_out.last;
    job_o.data = queue_out.data;
    job_o.code_neg = queue_out.code_neg;
    job_o.lost = queue_out.lost;
    job_o.late = queue_out.late;
    job_o.g = queue_out.g;
    job_o.npulses = queue_out.npulses;
    if (queue_out.token) begin
      job_o.ts = queue_out.aux;
    end else begin
      job_o.m0 = queue_aux.m0;
      job_o.sub = queue_aux.sub;
      job_o.ntaps = queue_aux.ntaps;
    end
  end

  // Interval port
  xint_t interval;

  always_comb begin
    interval = '0;
    interval.slot = interval_slot;
    interval.first = interval_first;
    interval.last = interval_last;
  end

  bg_sched_queue #(
      .T      (xint_t),
      .DEPTH  (IntervalDepth),
      .RESERVE(0)
  ) u_intervals (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (event_interval),
      .in_valid_i    (interval_valid),
      .in_data_i     (interval),
      .out_valid_o   (xint_valid_o),
      .out_ready_i   (xint_ready_i),
      .out_data_o    (xint_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Intervals have no reserve
      .free_o        (),
      .reserve_room_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .room_o        (interval_room)
  );

  // Error pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      err_o.lost_window <= lost;
      err_o.late_update <= late;
      err_o.queue_full <= queue_full;
      if (lost) begin
        err_o.slot <= entry.slot;
      end else if (late) begin
        err_o.slot <= late_slot;
      end else if (queue_full) begin
        err_o.slot <= queue_full_slot;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_queue_depth :
    assert (QUEUE_DEPTH >= MinQueueDepth)
    else
      $error("bg_sched: QUEUE_DEPTH %0d is below the minimum of %0d", QUEUE_DEPTH, MinQueueDepth);
  end

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("bg_sched: job dropped or changed while waiting");
  a_xint_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xint_valid_o && !xint_ready_i |=> xint_valid_o && $stable(
      xint_o
  ))
  else $error("bg_sched: interval dropped or changed while waiting");
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !job_valid_o && !xint_valid_o && !grant_valid_o)
  else $error("bg_sched: valid output during reset");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |-> !tick_ready_o && !bb_ready_o && !upd_ready_o && !cfgbc_ready_o)
  else $error("bg_sched: ready during reset");
  a_tick_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick && n_seen_q |-> tick_i.n[IdxW-1:0] == n_last_q + 1'b1)
  else $error("bg_sched: ticks not one sample apart");
`endif

endmodule

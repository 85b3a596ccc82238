// Event channels of the scheduler. Every slot has a main channel (token, windows, advance,
// commit) and an interval channel, each with its due index in flops. All 64 due indices are
// compared in parallel with the last tick and 250 kHz indices as signed differences, the
// requests are registered, and a round-robin arbiter hands one event per cycle to the pipeline.
// A channel takes at most one event per tick, and a slot stays out of arbitration while its
// event is in the pipeline.
module bg_sched_slots
  import bg_sched_pkg::*;
#(
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned IDX_W = bg_pkg::BG_IDX_W,
    parameter int unsigned NUM_SLOTS = bg_pkg::BG_SLOTS
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                sched_en_i,
    input  logic        [ SLOTS-1:0]            commit_pending_i,
    // Stream indices
    input  logic                                tick_i,
    input  logic                                n_seen_i,
    input  logic        [ IDX_W-1:0]            n_last_i,
    input  logic                                m_seen_i,
    input  logic        [ IDX_W-1:0]            m_last_i,
    // Queue room
    input  logic                                window_room_i,
    input  logic                                token_room_i,
    input  logic                                interval_room_i,
    // Event to the pipeline
    output logic                                event_valid_o,
    output logic        [SLOT_W-1:0]            event_slot_o,
    output event_e                              event_kind_o,
    output logic                                event_lost_o,
    // Due indices for the pipeline
    output logic        [ SLOTS-1:0][IDX_W-1:0] main_due_o,
    output logic        [ SLOTS-1:0][IDX_W-1:0] interval_due_o,
    // Writeback from the pipeline
    input  logic                                wb_valid_i,
    input  logic        [SLOT_W-1:0]            wb_slot_i,
    input  logic                                wb_state_we_i,
    input  main_state_e                         wb_state_i,
    input  logic                                wb_main_due_we_i,
    input  logic        [ IDX_W-1:0]            wb_main_due_i,
    input  logic                                wb_armed_we_i,
    input  logic                                wb_armed_i,
    input  logic                                wb_interval_due_we_i,
    input  logic        [ IDX_W-1:0]            wb_interval_due_i,
    // Commit handshake
    output logic        [ SLOTS-1:0]            grant_cand_o,
    output logic        [ SLOTS-1:0]            grant_cand_enabled_o,
    input  logic                                granted_i,
    input  logic                                to_apply_i,
    input  logic        [SLOT_W-1:0]            commit_slot_i,
    // Queue overflow
    output logic                                queue_full_o,
    output logic        [SLOT_W-1:0]            queue_full_slot_o
);

  // Main channels 0 to SLOTS - 1, interval channels above them
  localparam int unsigned Channels = 2 * SLOTS;
  localparam int unsigned ChannelW = SLOT_W + 1;

  main_state_e [SLOTS-1:0] state_q;
  logic [SLOTS-1:0][IDX_W-1:0] main_due_q;
  logic [SLOTS-1:0][IDX_W-1:0] interval_due_q;
  logic [SLOTS-1:0] armed_q;
  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] main_gate_q;
  logic [SLOTS-1:0] interval_gate_q;
  logic [SLOTS-1:0] lost_mark_q;
  logic [SLOTS-1:0] late_q;
  logic [SLOTS-1:0] behind_q;
  logic catching_q;

  logic [SLOTS-1:0] main_due;
  logic [SLOTS-1:0] window_late;
  logic [SLOTS-1:0] behind;
  logic [SLOTS-1:0] interval_due;
  logic [SLOTS-1:0] main_req;
  logic [SLOTS-1:0] interval_req;
  logic [SLOTS-1:0] blocked;
  logic [Channels-1:0] req_q;
  logic [Channels-1:0] last_mask_q;
  logic [Channels-1:0] req_arb;

  logic arb_valid;
  logic [ChannelW-1:0] arb_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the main channels' one-hot grants are read, to mark queue overflow per slot
  logic [Channels-1:0] arb_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0] grant_slot;
  logic grant_interval;

  logic [SLOTS-1:0] lost_rise;
  logic [SLOTS-1:0] main_granted;
  logic [SLOTS-1:0] blocked_now;

  // Parallel due compares
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      logic [IDX_W-1:0] main_diff;
      logic [IDX_W-1:0] interval_diff;
      window_late[s] = 1'b0;
      if (state_q[s] == ST_WINDOW) begin
        main_diff = m_last_i - main_due_q[s];
        main_due[s] = m_seen_i && !main_diff[IDX_W-1];
        window_late[s] = main_due[s] && (main_diff > IDX_W'(WindowLate));
      end else begin
        main_diff   = n_last_i - main_due_q[s];
        main_due[s] = n_seen_i && !main_diff[IDX_W-1];
      end
      interval_diff   = n_last_i - interval_due_q[s];
      interval_due[s] = n_seen_i && !interval_diff[IDX_W-1];

      // Catch-up after a pause
      unique case (state_q[s])
        ST_TOKEN, ST_ADVANCE: behind[s] = main_due[s] && (main_diff > IDX_W'(CatchUp));
        ST_WINDOW: behind[s] = window_late[s];
        ST_GRANT, ST_ANSWER, ST_APPLY: behind[s] = 1'b1;
        default: behind[s] = 1'b0;
      endcase
      if (armed_q[s] && interval_due[s] && (interval_diff > IDX_W'(CatchUp))) behind[s] = 1'b1;
    end
  end

  // Requests
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      logic timed;
      timed = main_due[s] && main_gate_q[s] && sched_en_i && !busy_q[s];
      unique case (state_q[s])
        ST_TOKEN: main_req[s] = timed && token_room_i;
        ST_WINDOW: main_req[s] = timed && window_room_i;
        ST_ADVANCE: main_req[s] = timed && !armed_q[s];
        ST_APPLY: main_req[s] = !busy_q[s];
        default: main_req[s] = 1'b0;
      endcase
      blocked[s] = (state_q[s] == ST_WINDOW) && timed && !window_room_i;
      interval_req[s] = armed_q[s] && interval_due[s] && interval_gate_q[s] && sched_en_i &&
          !busy_q[s] && interval_room_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      late_q <= '0;
      behind_q <= '0;
      catching_q <= 1'b0;
      last_mask_q <= '0;
    end else begin
      req_q <= {interval_req, main_req};
      late_q <= window_late;
      behind_q <= behind;
      if (!sched_en_i) begin
        catching_q <= 1'b1;
      end else if (behind_q == '0) begin
        catching_q <= 1'b0;
      end
      // The registered requests lag the busy bits by a cycle
      last_mask_q <= '0;
      if (arb_valid) begin
        last_mask_q[{1'b0, grant_slot}] <= 1'b1;
        last_mask_q[SLOTS+32'(grant_slot)] <= 1'b1;
      end
    end
  end

  assign req_arb = req_q & ~last_mask_q;

  // Arbiter
  bg_sched_arb #(
      .N(Channels)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_arb),
      .take_i  (1'b1),
      .valid_o (arb_valid),
      .index_o (arb_index),
      .onehot_o(arb_onehot)
  );

  assign grant_slot = arb_index[SLOT_W-1:0];
  assign grant_interval = arb_index[SLOT_W];

  // Event register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_slot_o  <= '0;
      event_kind_o  <= EV_TOKEN;
      event_lost_o  <= 1'b0;
    end else begin
      event_valid_o <= arb_valid;
      event_slot_o <= grant_slot;
      event_lost_o  <= !grant_interval && (lost_mark_q[grant_slot] || late_q[grant_slot] ||
          catching_q);
      if (grant_interval) begin
        event_kind_o <= EV_INTERVAL;
      end else begin
        unique case (state_q[grant_slot])
          ST_TOKEN: event_kind_o <= EV_TOKEN;
          ST_WINDOW: event_kind_o <= EV_WINDOW;
          ST_ADVANCE: event_kind_o <= EV_ADVANCE;
          default: event_kind_o <= EV_APPLY;
        endcase
      end
    end
  end

  // Channel state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {SLOTS{ST_DISABLED}};
      main_due_q <= '0;
      interval_due_q <= '0;
      armed_q <= '0;
      busy_q <= '0;
      main_gate_q <= '0;
      interval_gate_q <= '0;
      lost_mark_q <= '0;
    end else begin
      if (tick_i) begin
        main_gate_q <= '1;
        interval_gate_q <= '1;
      end
      lost_mark_q <= lost_mark_q | blocked_now;

      if (arb_valid) begin
        busy_q[grant_slot] <= 1'b1;
        if (grant_interval) begin
          if (!tick_i) begin
            interval_gate_q[grant_slot] <= 1'b0;
          end
        end else begin
          if (!tick_i) begin
            main_gate_q[grant_slot] <= 1'b0;
          end
          lost_mark_q[grant_slot] <= 1'b0;
        end
      end

      if (wb_valid_i) begin
        busy_q[wb_slot_i] <= 1'b0;
        if (wb_state_we_i) begin
          state_q[wb_slot_i] <= wb_state_i;
        end
        if (wb_main_due_we_i) begin
          main_due_q[wb_slot_i] <= wb_main_due_i;
        end
        if (wb_armed_we_i) begin
          armed_q[wb_slot_i] <= wb_armed_i;
        end
        if (wb_interval_due_we_i) begin
          interval_due_q[wb_slot_i] <= wb_interval_due_i;
        end
      end

      if (granted_i) begin
        state_q[commit_slot_i] <= ST_ANSWER;
      end
      if (to_apply_i) begin
        state_q[commit_slot_i] <= ST_APPLY;
      end
    end
  end

  assign main_due_o = main_due_q;
  assign interval_due_o = interval_due_q;

  // Commit candidates
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      grant_cand_o[s] = (s < NUM_SLOTS) && ((state_q[s] == ST_GRANT) ||
          ((state_q[s] == ST_DISABLED) && commit_pending_i[s] && !busy_q[s]));
      grant_cand_enabled_o[s] = state_q[s] == ST_GRANT;
    end
  end

  // Queue overflow pulse. A window granted in this cycle has taken its entry.
  assign main_granted = arb_valid && !grant_interval ? arb_onehot[SLOTS-1:0] : '0;
  assign blocked_now = blocked & ~main_granted;
  assign lost_rise = blocked_now & ~lost_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_full_o <= 1'b0;
      queue_full_slot_o <= '0;
    end else begin
      queue_full_o <= |lost_rise;
      queue_full_slot_o <= '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (lost_rise[s]) begin
          queue_full_slot_o <= SLOT_W'(s);
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (SLOTS == 2 ** SLOT_W)
    else $error("bg_sched_slots: SLOTS must be 2 ** SLOT_W");
  end

  a_grant_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arb_valid |-> !busy_q[grant_slot])
  else $error("bg_sched_slots: grant of a busy slot");
  a_wb_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> busy_q[wb_slot_i])
  else $error("bg_sched_slots: write-back of a slot that is not busy");
  a_granted_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      granted_i |-> state_q[commit_slot_i] inside {ST_GRANT, ST_DISABLED})
  else $error("bg_sched_slots: commit grant of a slot not waiting for one");
  a_apply_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      to_apply_i |-> state_q[commit_slot_i] == ST_ANSWER)
  else $error("bg_sched_slots: apply of a slot outside the answer state");
  a_commit_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      granted_i || to_apply_i |-> !busy_q[commit_slot_i])
  else $error("bg_sched_slots: commit of a busy slot");
  a_no_event_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_valid && grant_interval |->
      !(state_q[grant_slot] inside {ST_GRANT, ST_ANSWER, ST_APPLY, ST_DISABLED}))
  else $error("bg_sched_slots: interval granted to a slot in a commit or disabled");
`endif

endmodule

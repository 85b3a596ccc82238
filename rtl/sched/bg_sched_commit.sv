// Commit handshake of the scheduler. One grant is outstanding at a time: a slot at its commit
// point (or a disabled slot with a pending commit) is granted round robin, the broadcast words
// are kept in a staging buffer, and after the host's answer the slot is sent to APPLY. The
// grant is released when the pipeline has read the staging buffer.
module bg_sched_commit
  import bg_sched_pkg::*;
#(
    parameter type grant_t = bg_pkg::bg_grant_t,
    parameter type commit_t = bg_pkg::bg_commit_t,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Slots that may be granted, and which of them are enabled
    input  logic          [ SLOTS-1:0] cand_i,
    input  logic          [ SLOTS-1:0] cand_enabled_i,
    // Host side
    output logic                       grant_valid_o,
    input  logic                       grant_ready_i,
    output grant_t                     grant_o,
    input  logic                       commit_valid_i,
    output logic                       commit_ready_o,
    input  commit_t                    commit_i,
    input  logic                       cfgbc_valid_i,
    output logic                       cfgbc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only some data bits are kept here, and the E channel weight in ext is the tracking unit's
    input  cfgbc_t                     cfgbc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Slot state changes
    output logic                       granted_o,
    output logic                       to_apply_o,
    output logic          [SLOT_W-1:0] slot_o,
    // Pipeline reads the result
    input  logic                       done_i,
    output logic                       accepted_o,
    output commit_words_t              words_o
);

  // Shadow word layout
  localparam int unsigned ShadowWordW = 32;
  localparam int unsigned CtrlPulsesLsb = 16;
  localparam int unsigned PulsesMaskLsb = 16;
  localparam int unsigned CodeBLsb = 16;
  localparam int unsigned TrackTapsLsb = 8;

  typedef enum logic [1:0] {
    CM_IDLE   = 2'd0,
    CM_GRANT  = 2'd1,
    CM_ANSWER = 2'd2,
    CM_APPLY  = 2'd3
  } commit_state_e;

  commit_state_e state_q;
  logic [SLOT_W-1:0] slot_q;
  logic enabled_q;
  logic answered_q;
  logic accepted_q;
  logic last_q;
  logic ready_q;

  logic pick_valid;
  logic [SLOT_W-1:0] pick_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant is driven by the arbiter's index, so its one-hot copy is left unused
  logic [SLOTS-1:0] pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic beat;
  logic answer;
  logic answered;
  logic accepted;
  logic last_seen;

  // Staging buffer, in the fields the scheduler keeps
  commit_words_t staged_q;

  bg_sched_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (cand_i),
      .take_i  (take),
      .valid_o (pick_valid),
      .index_o (pick_index),
      .onehot_o(pick_onehot)
  );

  assign take = (state_q == CM_IDLE) && pick_valid;
  assign beat = cfgbc_valid_i && cfgbc_ready_o && (state_q == CM_ANSWER) &&
      (cfgbc_i.slot == slot_q);
  assign answer = commit_valid_i && commit_ready_o;
  assign answered = answered_q || answer;
  assign accepted = answer ? commit_i.accepted : accepted_q;
  assign last_seen = last_q || (beat && cfgbc_i.last);

  // Handshake state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CM_IDLE;
      slot_q <= '0;
      enabled_q <= 1'b0;
      answered_q <= 1'b0;
      accepted_q <= 1'b0;
      last_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      unique case (state_q)
        CM_IDLE: begin
          if (take) begin
            state_q <= CM_GRANT;
            slot_q <= pick_index;
            enabled_q <= cand_enabled_i[pick_index];
          end
        end
        CM_GRANT: begin
          if (grant_ready_i) begin
            state_q <= CM_ANSWER;
            answered_q <= 1'b0;
            accepted_q <= 1'b0;
            last_q <= 1'b0;
          end
        end
        CM_ANSWER: begin
          answered_q <= answered;
          accepted_q <= accepted;
          last_q <= last_seen;
          if (answered && (!accepted || last_seen)) begin
            state_q <= CM_APPLY;
          end
        end
        CM_APPLY: begin
          if (done_i) begin
            state_q <= CM_IDLE;
          end
        end
        default: state_q <= CM_IDLE;
      endcase
    end
  end

  // Staging buffer
  always_ff @(posedge clk_i) begin
    if (beat) begin
      unique case (cfgbc_i.word)
        bg_pkg::BG_SW_CTRL: begin
          staged_q.enable <= cfgbc_i.data[bg_pkg::BG_CTRL_ENABLE];
          staged_q.restart <= cfgbc_i.data[bg_pkg::BG_CTRL_RESTART];
          staged_q.settings.npulses <= cfgbc_i.data[CtrlPulsesLsb+:PulseCountW];
        end
        bg_pkg::BG_SW_START_LO: staged_q.start.n[0+:ShadowWordW] <= cfgbc_i.data;
        bg_pkg::BG_SW_START_HI: staged_q.start.n[ShadowWordW+:ShadowWordW] <= cfgbc_i.data;
        bg_pkg::BG_SW_START_FRAC: staged_q.start.frac <= cfgbc_i.data;
        bg_pkg::BG_SW_GRI: staged_q.settings.gri_int <= cfgbc_i.data[0+:GriIntW];
        bg_pkg::BG_SW_GRI_FRAC: staged_q.settings.gri_frac <= cfgbc_i.data;
        bg_pkg::BG_SW_PULSES: begin
          staged_q.settings.spacing   <= cfgbc_i.data[0+:SpacingW];
          staged_q.settings.data_mask <= cfgbc_i.data[PulsesMaskLsb+:PulseMaskW];
        end
        bg_pkg::BG_SW_CODE: begin
          staged_q.settings.code_a <= cfgbc_i.data[0+:PulseMaskW];
          staged_q.settings.code_b <= cfgbc_i.data[CodeBLsb+:PulseMaskW];
        end
        bg_pkg::BG_SW_TRACK: begin
          staged_q.settings.track_pt <= cfgbc_i.data[0+:TrackPtW];
          staged_q.settings.ntaps <= cfgbc_i.data[TrackTapsLsb+:TapCountW];
        end
        default: ;
      endcase
    end
  end

  // A tap count of 0 stands for the full template
  always_comb begin
    words_o = staged_q;
    if (staged_q.settings.ntaps == '0) begin
      words_o.settings.ntaps = TapCountW'(bg_pkg::BG_TAPS);
    end
  end

  assign accepted_o = accepted_q;

  // Outputs
  assign grant_valid_o = state_q == CM_GRANT;
  assign grant_o = '{slot: slot_q, enabled: enabled_q};
  assign commit_ready_o = (state_q == CM_ANSWER) && !answered_q;
  assign cfgbc_ready_o = ready_q;
  assign granted_o = (state_q == CM_GRANT) && grant_ready_i;
  assign to_apply_o = (state_q == CM_ANSWER) && answered && (!accepted || last_seen);
  assign slot_o = slot_q;

`ifndef SYNTHESIS
  a_grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && !grant_ready_i |=> grant_valid_o && $stable(
      grant_o
  ))
  else $error("bg_sched_commit: grant dropped or changed while waiting");
  a_commit_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> commit_i.slot == slot_q)
  else $error("bg_sched_commit: commit answer for another slot");
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfgbc_valid_i |-> (state_q == CM_ANSWER) && (cfgbc_i.slot == slot_q) && !last_q)
  else $error("bg_sched_commit: configuration beat not expected");
  a_no_grant_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !grant_valid_o)
  else $error("bg_sched_commit: grant valid during reset");
  a_done_in_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> state_q == CM_APPLY)
  else $error("bg_sched_commit: apply done outside the apply state");
`endif

endmodule

// Commit engine of bg_host. On a grant from the scheduler it reads the slot's 16 shadow words into
// a buffer, checks them in two pipeline stages, and either broadcasts all 16 words and answers
// accepted, or answers refused. Every beat also carries the slot's E channel weight in ext. The
// answer always comes after the last beat, so the scheduler knows every unit holds the new
// settings when it sees an acceptance.
module bg_host_commit #(
    parameter bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter type             grant_t  = bg_pkg::bg_grant_t,
    parameter type             commit_t = bg_pkg::bg_commit_t,
    parameter type             cfgbc_t  = bg_pkg::bg_cfgbc_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              grant_valid_i,
    output logic                                              grant_ready_o,
    input  grant_t                                            grant_i,
    output logic                                              commit_valid_o,
    input  logic                                              commit_ready_i,
    output commit_t                                           commit_o,
    output logic                                              cfgbc_valid_o,
    input  logic                                              cfgbc_ready_i,
    output cfgbc_t                                            cfgbc_o,
    input  logic    [                   bg_pkg::BG_SLOTS-1:0] pending_i,
    input  logic    [                   bg_pkg::BG_SLOTS-1:0] enabled_i,
    input  logic    [                bg_pkg::BG_SAMPLE_W-1:0] sample_n_i,
    input  logic    [            bg_host_pkg::StartLeadW-1:0] start_lead_i,
    output logic                                              ram_req_o,
    output logic    [bg_pkg::BG_SLOT_W+bg_pkg::BG_WORD_W-1:0] ram_addr_o,
    input  logic    [              bg_host_pkg::RegDataW-1:0] ram_rdata_i,
    output logic                                              done_o,
    output logic    [                  bg_pkg::BG_SLOT_W-1:0] done_slot_o,
    output logic                                              done_pending_o,
    output logic                                              done_accept_o,
    output logic                                              done_enable_o,
    input  logic    [              bg_host_pkg::RegDataW-1:0] ext_i,
    output logic    [                   bg_pkg::BG_SLOTS-1:0] refused_o
);

  import bg_pkg::*;

  localparam int unsigned Words = BG_SHADOW_WORDS;
  localparam logic [31:0] GriSlack = 32'(BG_GRI_SLACK);
  localparam logic [15:0] MinSpacing = 16'(BG_MIN_SPACING);
  localparam logic [6:0] MaxTaps = 7'(BG_TAPS);
  localparam logic [4:0] MaxPulses = 5'(BG_PULSES);

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StCheck1,
    StCheck2,
    StBcast,
    StAnswer
  } state_e;

  state_e state_q;
  logic [BG_SLOT_W-1:0] slot_q;
  logic [BG_SAMPLE_W-1:0] n_q;
  logic pending_q;
  logic accept_q;
  logic [BG_WORD_W-1:0] word_q;
  logic rd_valid_q;
  logic [BG_WORD_W-1:0] rd_word_q;
  logic [Words-1:0][31:0] buf_q;
  logic [31:0] ext_q;

  logic grant_take;
  logic bc_take;
  logic answer_take;

  assign grant_ready_o = rst_ni && state_q == StIdle;
  assign grant_take = grant_valid_i && grant_ready_o;
  assign bc_take = cfgbc_valid_o && cfgbc_ready_i;
  assign answer_take = commit_valid_o && commit_ready_i;

  // Shadow reads
  assign ram_req_o = state_q == StRead;
  assign ram_addr_o = {slot_q, word_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_word_q  <= '0;
    end else begin
      rd_valid_q <= ram_req_o;
      rd_word_q  <= word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      buf_q[rd_word_q] <= ram_rdata_i;
    end
  end

  // The weight cannot change while the slot is pending, so one copy serves the whole broadcast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_q <= '0;
    end else if (state_q == StWait) begin
      ext_q <= ext_i;
    end
  end

  // Checks, first stage
  /* verilator lint_off UNUSEDSIGNAL */
  // The checks read a few fields of these words
  logic [31:0] w_ctrl;
  logic [31:0] w_gri;
  logic [31:0] w_pulses;
  logic [31:0] w_track;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] pulses;
  logic [3:0] pulses_m1;
  logic [6:0] ntaps;
  logic enabling;

  logic pulses_bad_q;
  logic spacing_bad_q;
  logic taps_bad_q;
  logic enabling_q;
  logic [19:0] span_q;
  logic [23:0] gri_q;
  logic [BG_SAMPLE_W-1:0] lead_q;
  logic refuse;

  assign w_ctrl = buf_q[BG_SW_CTRL];
  assign w_gri = buf_q[BG_SW_GRI];
  assign w_pulses = buf_q[BG_SW_PULSES];
  assign w_track = buf_q[BG_SW_TRACK];
  assign pulses = w_ctrl[20:16];
  assign pulses_m1 = 4'(pulses - 5'd1);
  assign ntaps = w_track[14:8];
  assign enabling = w_ctrl[BG_CTRL_ENABLE] && (!enabled_i[slot_q] || w_ctrl[BG_CTRL_RESTART]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_bad_q <= 1'b0;
      spacing_bad_q <= 1'b0;
      taps_bad_q <= 1'b0;
      enabling_q <= 1'b0;
      span_q <= '0;
      gri_q <= '0;
      lead_q <= '0;
    end else if (state_q == StCheck1) begin
      pulses_bad_q <= pulses == '0 || pulses > MaxPulses;
      spacing_bad_q <= (w_pulses[15:0] < MinSpacing) || (w_pulses[1:0] != 2'b00);
      taps_bad_q <= ntaps > MaxTaps;
      enabling_q <= enabling;
      span_q <= 20'(pulses_m1) * 20'(w_pulses[15:0]);
      gri_q <= w_gri[23:0];
      lead_q <= {buf_q[BG_SW_START_HI], buf_q[BG_SW_START_LO]} - n_q;
    end
  end

  // Checks, second stage: start lead in [START_LEAD, 2^30] samples
  logic gri_bad;
  logic lead_ok;

  assign gri_bad = !pulses_bad_q && 32'(gri_q) < 32'(span_q) + GriSlack;
  assign lead_ok = lead_q[63:31] == '0 && lead_q[30:0] >= 31'(start_lead_i)
      && (!lead_q[30] || lead_q[29:0] == '0);
  assign refuse = pulses_bad_q || spacing_bad_q || taps_bad_q || gri_bad
      || (enabling_q && !lead_ok);

  // Sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_q <= '0;
      n_q <= '0;
      pending_q <= 1'b0;
      accept_q <= 1'b0;
      word_q <= '0;
      cfgbc_valid_o <= 1'b0;
      cfgbc_o <= '0;
      commit_valid_o <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (grant_take) begin
            slot_q <= grant_i.slot;
            n_q <= sample_n_i;
            word_q <= '0;
            accept_q <= 1'b0;
            pending_q <= pending_i[grant_i.slot];
            if (pending_i[grant_i.slot]) begin
              state_q <= StRead;
            end else begin
              state_q <= StAnswer;
              commit_valid_o <= 1'b1;
            end
          end
        end
        StRead: begin
          word_q <= word_q + 1'b1;
          if (word_q == BG_WORD_W'(Words - 1)) begin
            state_q <= StWait;
          end
        end
        StWait:   state_q <= StCheck1;
        StCheck1: state_q <= StCheck2;
        StCheck2: begin
          word_q <= '0;
          if (refuse) begin
            state_q <= StAnswer;
            commit_valid_o <= 1'b1;
          end else begin
            state_q <= StBcast;
            accept_q <= 1'b1;
            cfgbc_valid_o <= 1'b1;
            cfgbc_o <= '{slot: slot_q, word: '0, data: buf_q[0], ext: ext_q, last: 1'b0};
            word_q <= BG_WORD_W'(1);
          end
        end
        StBcast: begin
          if (bc_take) begin
            if (cfgbc_o.last) begin
              cfgbc_valid_o <= 1'b0;
              state_q <= StAnswer;
              commit_valid_o <= 1'b1;
            end else begin
              cfgbc_o <= '{
                  slot: slot_q,
                  word: word_q,
                  data: buf_q[word_q],
                  ext: ext_q,
                  last: word_q == BG_WORD_W'(Words - 1)
              };
              word_q <= word_q + 1'b1;
            end
          end
        end
        StAnswer: begin
          if (answer_take) begin
            commit_valid_o <= 1'b0;
            state_q <= StIdle;
          end
        end
        default:  state_q <= StIdle;
      endcase
    end
  end

  assign commit_o = '{slot: slot_q, accepted: accept_q};

  // Effects at the answer handshake
  assign done_o = answer_take;
  assign done_slot_o = slot_q;
  assign done_pending_o = pending_q;
  assign done_accept_o = accept_q;
  assign done_enable_o = buf_q[BG_SW_CTRL][BG_CTRL_ENABLE];
  assign refused_o = (answer_take && pending_q && !accept_q) ? (BG_SLOTS'(1) << slot_q) : '0;

`ifndef SYNTHESIS
  a_grant_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid_i |-> 7'(grant_i.slot) < CFG.num_slots)
  else $error("bg_host_commit: grant for a slot the build does not have");
  a_grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid_i && !grant_ready_o |=> grant_valid_i && $stable(
      grant_i
  ))
  else $error("bg_host_commit: grant changed or dropped while it waited");
  a_no_grant_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !grant_valid_i)
  else $error("bg_host_commit: grant during reset");
  a_cfgbc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfgbc_valid_o && !cfgbc_ready_i |=> cfgbc_valid_o && $stable(
      cfgbc_o
  ))
  else $error("bg_host_commit: broadcast beat changed or dropped while it waited");
  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_o
  ))
  else $error("bg_host_commit: commit answer changed or dropped while it waited");
  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bc_take && !cfgbc_o.last |=> cfgbc_valid_o && cfgbc_o.word == $past(
      cfgbc_o.word
  ) + 1'b1)
  else $error("bg_host_commit: broadcast words out of order");
  a_last_on_word15 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfgbc_valid_o |-> cfgbc_o.last == (cfgbc_o.word == BG_WORD_W'(Words - 1)))
  else $error("bg_host_commit: last flag not on word 15");
  a_ext_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bc_take && !cfgbc_o.last |=> cfgbc_o.ext == $past(
      cfgbc_o.ext
  ))
  else $error("bg_host_commit: E channel weight changed within a broadcast");
  a_no_bcast_and_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfgbc_valid_o && commit_valid_o))
  else $error("bg_host_commit: answer during the broadcast");
`endif

endmodule

// Group update store of the scheduler. Each update from the tracking chain is classified
// against its slot's group sequence and summed into the slot's store; the slot's advance takes
// the whole store and clears it in one cycle. The sequence numbers and enable flags live here
// because the classification needs them in the same cycle as the advance.
module bg_sched_upd
  import bg_sched_pkg::*;
#(
    parameter type upd_t = bg_pkg::bg_upd_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Group updates
    input  logic                           upd_valid_i,
    output logic                           upd_ready_o,
    input  upd_t                           upd_i,
    // Advance takes the store
    input  logic                           take_i,
    input  logic    [SLOT_W-1:0]           take_slot_i,
    output update_t                        take_o,
    // Commit applied
    input  logic                           apply_i,
    input  logic    [SLOT_W-1:0]           apply_slot_i,
    input  logic                           apply_enable_i,
    input  logic                           apply_start_i,
    // Slot sequence and enable
    output logic    [ SLOTS-1:0][SeqW-1:0] seq_o,
    output logic    [ SLOTS-1:0]           enabled_o,
    // Late update pulse
    output logic                           late_o,
    output logic    [SLOT_W-1:0]           late_slot_o
);

  logic ready_q;
  logic in_valid_q;
  logic [SLOT_W-1:0] in_slot_q;
  logic [SeqW-1:0] in_seq_q;
  logic signed [bg_pkg::BG_TRIM_W-1:0] in_rate_q;
  update_t stored_q;
  update_t stored_next;
  logic signed [PhaseAccW-1:0] phase_sum_q;
  logic signed [CycleAccW-1:0] cycle_sum_q;

  update_t [SLOTS-1:0] store_q;
  logic [SLOTS-1:0][SeqW-1:0] seq_q;
  logic [SLOTS-1:0][SeqW-1:0] start_seq_q;
  logic [SLOTS-1:0] enabled_q;

  logic [SeqW-1:0] age;
  logic [SeqW-1:0] span;
  logic accept;
  logic is_late;
  update_t stored;
  update_t summed;
  logic meet;
  logic apply_clear;
  logic drop_by_apply;

  // Input register
  assign upd_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      in_valid_q <= upd_valid_i && upd_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i && upd_ready_o) begin
      in_slot_q <= upd_i.slot;
      in_seq_q <= upd_i.seq;
      in_rate_q <= upd_i.rate;
      stored_q <= stored_next;
      phase_sum_q <= stored_next.valid ? stored_next.phase + PhaseAccW'(upd_i.phase_step) :
          PhaseAccW'(upd_i.phase_step);
      cycle_sum_q <= stored_next.valid ? stored_next.cycle + CycleAccW'(upd_i.cycle_shift) :
          CycleAccW'(upd_i.cycle_shift);
    end
  end

  // Commits that end the track (disable, restart or enable) clear the store
  assign apply_clear = apply_i && (apply_start_i || !apply_enable_i);

  // The slot's stored update is read with the input, so the sum needs no read mux. Writes of
  // this cycle to that slot are forwarded.
  always_comb begin
    stored_next = store_q[upd_i.slot];
    if (accept && !meet && (in_slot_q == upd_i.slot)) begin
      stored_next = summed;
    end
    if ((take_i && (take_slot_i == upd_i.slot)) ||
        (apply_clear && (apply_slot_i == upd_i.slot))) begin
      stored_next = '0;
    end
  end

  // Classification
  assign age = seq_q[in_slot_q] - in_seq_q;
  assign span = seq_q[in_slot_q] - start_seq_q[in_slot_q];
  assign drop_by_apply = apply_clear && (apply_slot_i == in_slot_q);
  assign accept = in_valid_q && enabled_q[in_slot_q] && (age <= span) && !drop_by_apply;
  assign is_late = age != '0;

  // Sum with the stored update. The sums are formed a cycle early, with the store read, so the
  // advance that takes them in the next cycle sees registers rather than a 52-bit adder.
  assign stored = stored_q;

  always_comb begin
    summed = stored;
    summed.valid = 1'b1;
    summed.late = (stored.valid && stored.late) || is_late;
    summed.rate = in_rate_q;
    summed.phase = phase_sum_q;
    summed.cycle = cycle_sum_q;
  end

  // An update classified in the cycle its slot's advance takes the store goes with it
  assign meet   = accept && take_i && (take_slot_i == in_slot_q);
  assign take_o = meet ? summed : store_q[take_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
    end else begin
      if (accept && !meet) begin
        store_q[in_slot_q] <= summed;
      end
      if (take_i) begin
        store_q[take_slot_i] <= '0;
      end
      if (apply_clear) begin
        store_q[apply_slot_i] <= '0;
      end
    end
  end

  // Sequence and enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      start_seq_q <= '0;
      enabled_q <= '0;
    end else begin
      if (take_i) begin
        seq_q[take_slot_i] <= seq_q[take_slot_i] + 1'b1;
      end
      if (apply_i) begin
        enabled_q[apply_slot_i] <= apply_enable_i;
        if (apply_start_i) begin
          start_seq_q[apply_slot_i] <= seq_q[apply_slot_i];
        end
      end
    end
  end

  assign seq_o = seq_q;
  assign enabled_o = enabled_q;

  // Late pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_o <= 1'b0;
      late_slot_o <= '0;
    end else begin
      late_o <= accept && is_late;
      late_slot_o <= in_slot_q;
    end
  end

`ifndef SYNTHESIS
  a_take_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && apply_i |-> take_slot_i != apply_slot_i)
  else $error("bg_sched_upd: advance and commit on one slot");
  a_take_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> enabled_q[take_slot_i])
  else $error("bg_sched_upd: advance of a disabled slot");
  // Sums stay far from their limits: at most a few updates per group
  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && stored.valid |->
      (summed.phase[PhaseAccW-1 -: 3] == '0) || (summed.phase[PhaseAccW-1 -: 3] == '1))
  else $error("bg_sched_upd: phase sum near its limit");
  a_cycle_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && stored.valid |->
      (summed.cycle[CycleAccW-1 -: 3] == '0) || (summed.cycle[CycleAccW-1 -: 3] == '1))
  else $error("bg_sched_upd: cycle sum near its limit");
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !upd_ready_o)
  else $error("bg_sched_upd: update ready during reset");
`endif

endmodule

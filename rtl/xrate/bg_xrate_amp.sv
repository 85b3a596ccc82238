// Per-slot amplitude tables, kept per group parity, and the order of every pair of slots. Each
// beat from tracking gives a power over loops 0 and 1, a per-channel cancel amplitude and clamp
// flags, written two cycles later into the parity of the slot's last unblanked window. A group
// with a cancelled window sets the cancelled power and its source, any other group the measured
// power with its held set, span and age, then orders the pair with every held slot whose power came
// from the same event and drops the order of every slot it did not hold, two cycles later. Windows
// the decision lets through gather in pending state until the slot's next beat; every token empties
// it and ages the slot's powers, and a start token clears the whole slot.
module bg_xrate_amp #(
    parameter  bg_pkg::bg_cfg_t CFG    = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             amp_t  = bg_pkg::bg_amp_t,
    localparam int unsigned     GainW  = 16,
    localparam int unsigned     PowerW = bg_pkg::BG_POWER_W,
    localparam int unsigned     IdxW   = bg_pkg::BG_IDX_W,
    localparam int unsigned     Parity = 2,
    localparam int unsigned     Slots  = bg_pkg::BG_SLOTS,
    localparam int unsigned     SlotW  = bg_pkg::BG_SLOT_W,
    localparam int unsigned     Chans  = bg_pkg::BG_CHANS
) (
    input  logic                                                   clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                   alive_i,
    input  logic                                                   amp_valid_i,
    output logic                                                   amp_ready_o,
    input  amp_t                                                   amp_i,
    input  logic               [Slots-1:0][ GainW-1:0]             gain_i,
    input  logic                                                   token_i,
    input  logic                                                   token_start_i,
    input  logic               [SlotW-1:0]                         token_slot_i,
    input  logic                                                   seen_i,
    input  logic               [SlotW-1:0]                         seen_slot_i,
    input  logic               [Slots-1:0]                         seen_mask_i,
    input  logic                                                   seen_parity_i,
    input  logic                                                   seen_cancel_i,
    input  logic               [SlotW-1:0]                         seen_source_i,
    input  logic               [ IdxW-1:0]                         seen_lo_i,
    input  logic               [ IdxW-1:0]                         seen_hi_i,
    output logic               [Slots-1:0][PowerW-1:0]             power_o,
    output logic               [Slots-1:0][Parity-1:0][PowerW-1:0] measured_o,
    output logic               [Slots-1:0][Parity-1:0][ Slots-1:0] held_o,
    output logic               [Slots-1:0][Parity-1:0][PowerW-1:0] cancelled_o,
    output logic               [Slots-1:0][Parity-1:0][ SlotW-1:0] source_o,
    output logic               [Slots-1:0][Parity-1:0]             arrived_o,
    output logic               [Slots-1:0]                         latest_o,
    output bg_pkg::bg_cplx16_t [Slots-1:0][Parity-1:0][ Chans-1:0] cancel_amp_o,
    output logic               [Slots-1:0][Parity-1:0]             measured_clamped_o,
    output logic               [Slots-1:0][Parity-1:0]             cancel_clamped_o,
    output logic               [Slots-1:0][ Slots-1:0]             ordered_o,
    output logic               [Slots-1:0][ Slots-1:0]             louder_o
);

  import bg_pkg::*;

  // The four parts of loops 0 and 1 enter the power, and all six parts take the gain
  localparam int unsigned PowerParts = 4;
  localparam int unsigned Parts = 6;
  localparam int unsigned GainShift = 11;
  localparam int unsigned ProdW = 33;
  localparam int unsigned RoundW = ProdW - GainShift;
  localparam int signed AmpMax = 32767;
  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] AgeMax = 2'd2;

  typedef struct packed {
    logic [IdxW-1:0] first;
    logic [IdxW-1:0] last;
  } span_t;

  function automatic logic signed [15:0] sat16s(logic signed [RoundW-1:0] value);
    if (value > RoundW'(AmpMax)) return 16'(AmpMax);
    if (value < -RoundW'(AmpMax)) return 16'(-AmpMax);
    return value[15:0];
  endfunction

  logic take;
  assign amp_ready_o = alive_i;
  assign take = amp_valid_i && amp_ready_o;

  // Beat register
  logic a1_valid_q;
  logic [SlotW-1:0] a1_slot_q;
  logic signed [Parts-1:0][15:0] a1_part_q;
  logic [GainW-1:0] a1_gain_q;
  bg_cplx16_t amp2;

  // Without the E channel its amplitude is taken as 0, so its products drop out in synthesis
  assign amp2 = CFG.e_en ? amp_i.amp2 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      a1_slot_q <= amp_i.slot;
      a1_part_q <= {amp2.im, amp2.re, amp_i.amp1.im, amp_i.amp1.re, amp_i.amp0.im, amp_i.amp0.re};
      a1_gain_q <= gain_i[amp_i.slot];
    end
  end

  // Squares, gain products and the parts at tracking's clamp bounds
  logic a2_valid_q;
  logic [SlotW-1:0] a2_slot_q;
  logic [PowerParts-1:0][30:0] a2_square_q;
  logic signed [Parts-1:0][ProdW-1:0] a2_scaled_q;
  logic a2_loop_bound_q;
  logic a2_bound_q;
  logic [Parts-1:0] at_bound;

  always_comb begin
    for (int i = 0; i < Parts; i++) begin
      at_bound[i] = (a1_part_q[i] == 16'(AmpMax)) || (a1_part_q[i] == 16'(-AmpMax));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      a2_slot_q <= a1_slot_q;
      a2_loop_bound_q <= |at_bound[PowerParts-1:0];
      a2_bound_q <= |at_bound;
      for (int i = 0; i < PowerParts; i++) begin
        a2_square_q[i] <= 31'($signed(a1_part_q[i]) * $signed(a1_part_q[i]));
      end
      for (int i = 0; i < Parts; i++) begin
        a2_scaled_q[i] <= ProdW'($signed(a1_part_q[i]) * $signed({1'b0, a1_gain_q}));
      end
    end
  end

  logic [PowerW-1:0] power;
  logic signed [Parts-1:0][RoundW-1:0] rounded;
  logic signed [Parts-1:0][15:0] scaled;
  logic gain_clamped;
  logic clamped;
  bg_cplx16_t [Chans-1:0] camp;

  always_comb begin
    power = 33'(a2_square_q[0]) + 33'(a2_square_q[1]) + 33'(a2_square_q[2]) + 33'(a2_square_q[3]);
    gain_clamped = 1'b0;
    for (int i = 0; i < Parts; i++) begin
      rounded[i] = RoundW'(($signed(a2_scaled_q[i]) + ProdW'(1 << (GainShift - 1))) >>> GainShift);
      scaled[i]  = sat16s(rounded[i]);
      gain_clamped |= ($signed(
          rounded[i]
      ) > $signed(
          RoundW'(AmpMax)
      )) || ($signed(
          rounded[i]
      ) < -$signed(
          RoundW'(AmpMax)
      ));
    end
    camp = '0;
    if (CFG.cancel_en) begin
      camp[0] = '{re: scaled[0], im: scaled[1]};
      camp[1] = '{re: scaled[2], im: scaled[3]};
      if (CFG.e_en) camp[2] = '{re: scaled[4], im: scaled[5]};
    end
    clamped = a2_bound_q || (CFG.cancel_en && gain_clamped);
  end

  // Pending state of the windows since the slot's last beat
  logic [Slots-1:0][Slots-1:0] pending_q;
  logic [Slots-1:0] pending_parity_q;
  logic [Slots-1:0] pending_cancel_q;
  logic [Slots-1:0][SlotW-1:0] pending_source_q;
  logic [Slots-1:0] pending_joined_q;
  span_t [Slots-1:0] pending_span_q;

  // Spans and ages of the measured powers
  span_t [Slots-1:0][Parity-1:0] span_q;
  logic [Slots-1:0][Parity-1:0][AgeW-1:0] age_q;

  // Pending state as the beat of this cycle takes it
  logic [Slots-1:0] joins;
  logic [Slots-1:0] beat;
  logic [Slots-1:0] token;
  logic [Slots-1:0] start;
  logic [Slots-1:0][Slots-1:0] mask;
  logic [Slots-1:0] parity;
  logic [Slots-1:0] cancel;
  logic [Slots-1:0][SlotW-1:0] source;
  logic [Slots-1:0] joined;
  span_t [Slots-1:0] span;

  // Order within one cycle: the window reported now is ahead of the token in the job stream, a
  // beat counts as ahead of a plain token and as behind a start token
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      joins[s] = seen_i && (seen_slot_i == SlotW'(s));
      beat[s] = a2_valid_q && (a2_slot_q == SlotW'(s));
      token[s] = token_i && (token_slot_i == SlotW'(s));
      start[s] = token[s] && token_start_i;
      mask[s] = pending_q[s] | (joins[s] ? seen_mask_i : '0);
      parity[s] = joins[s] ? seen_parity_i : pending_parity_q[s];
      cancel[s] = CFG.cancel_en && (pending_cancel_q[s] || (joins[s] && seen_cancel_i));
      source[s] = (joins[s] && seen_cancel_i) ? seen_source_i : pending_source_q[s];
      joined[s] = pending_joined_q[s] || joins[s];
      span[s].first = pending_joined_q[s] ? pending_span_q[s].first : (joins[s] ? seen_lo_i : '0);
      span[s].last = joins[s] ? seen_hi_i : pending_span_q[s].last;
      if (start[s]) begin
        mask[s]   = '0;
        parity[s] = 1'b0;
        cancel[s] = 1'b0;
        source[s] = '0;
        joined[s] = 1'b0;
        span[s]   = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= '0;
      pending_parity_q   <= '0;
      pending_cancel_q   <= '0;
      pending_source_q   <= '0;
      pending_joined_q   <= '0;
      pending_span_q     <= '0;
      power_o            <= '0;
      measured_o         <= '0;
      held_o             <= '0;
      cancelled_o        <= '0;
      source_o           <= '0;
      arrived_o          <= '0;
      latest_o           <= '0;
      cancel_amp_o       <= '0;
      measured_clamped_o <= '0;
      cancel_clamped_o   <= '0;
      span_q             <= '0;
      age_q              <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        logic [Parity-1:0][AgeW-1:0] age;
        age = age_q[s];

        if (start[s]) begin
          age = '0;
          power_o[s]            <= '0;
          measured_o[s]         <= '0;
          held_o[s]             <= '0;
          cancelled_o[s]        <= '0;
          source_o[s]           <= '0;
          arrived_o[s]          <= '0;
          latest_o[s]           <= 1'b0;
          cancel_amp_o[s]       <= '0;
          measured_clamped_o[s] <= '0;
          cancel_clamped_o[s]   <= '0;
          span_q[s]             <= '0;
        end

        // The last power of either parity serves only the gate, which the E channel build has
        if (beat[s]) begin
          if (CFG.e_en) power_o[s] <= power;
          arrived_o[s][parity[s]]        <= 1'b1;
          latest_o[s]                    <= parity[s];
          cancel_amp_o[s][parity[s]]     <= camp;
          cancel_clamped_o[s][parity[s]] <= CFG.cancel_en && clamped;
          if (cancel[s]) begin
            cancelled_o[s][parity[s]] <= power;
            source_o[s][parity[s]]    <= source[s];
          end else begin
            measured_o[s][parity[s]]         <= power;
            held_o[s][parity[s]]             <= mask[s];
            cancelled_o[s][parity[s]]        <= '0;
            measured_clamped_o[s][parity[s]] <= a2_loop_bound_q;
            span_q[s][parity[s]]             <= span[s];
            age[parity[s]] = '0;
          end
        end

        if (token[s] && !start[s]) begin
          for (int q = 0; q < Parity; q++) begin
            if (age[q] != AgeMax) age[q] = age[q] + AgeW'(1);
          end
        end
        age_q[s] <= age;

        if (beat[s] || token[s]) begin
          pending_q[s]        <= '0;
          pending_cancel_q[s] <= 1'b0;
          pending_joined_q[s] <= 1'b0;
          pending_span_q[s]   <= '0;
        end else begin
          pending_q[s]        <= mask[s];
          pending_cancel_q[s] <= cancel[s];
          pending_joined_q[s] <= joined[s];
          pending_span_q[s]   <= span[s];
        end
        pending_parity_q[s] <= parity[s];
        pending_source_q[s] <= source[s];
      end
    end
  end

  // Order stage 1: the uncancelled beat with its held set and span, as its own tables take them. A
  // beat with an empty held set still walks the stages, to drop the orders of its slot.
  logic o1_valid_q;
  logic [SlotW-1:0] o1_slot_q;
  logic [PowerW-1:0] o1_power_q;
  logic o1_clamped_q;
  logic [Slots-1:0] o1_mask_q;
  span_t o1_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o1_valid_q <= 1'b0;
    end else begin
      o1_valid_q <= a2_valid_q && !cancel[a2_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (a2_valid_q) begin
      o1_slot_q    <= a2_slot_q;
      o1_power_q   <= power;
      o1_clamped_q <= a2_loop_bound_q;
      o1_mask_q    <= mask[a2_slot_q];
      o1_span_q    <= span[a2_slot_q];
    end
  end

  // One cycle after the beat's own write, so that the second beat of an event finds the first
  logic [Slots-1:0][Parity-1:0] meets;
  logic [Slots-1:0][Parity-1:0] above;
  logic [Slots-1:0][Parity-1:0] below;
  logic [Slots-1:0] own_onehot;

  always_comb begin
    own_onehot = Slots'(1) << o1_slot_q;
    for (int y = 0; y < Slots; y++) begin
      for (int c = 0; c < Parity; c++) begin
        logic [IdxW-1:0] after_first;
        logic [IdxW-1:0] before_last;
        after_first = span_q[y][c].last - o1_span_q.first;
        before_last = o1_span_q.last - span_q[y][c].first;
        meets[y][c] = o1_mask_q[y] && !own_onehot[y] && (measured_o[y][c] != '0)
            && held_o[y][c][o1_slot_q] && (age_q[y][c] < AgeMax)
            && !after_first[IdxW-1] && !before_last[IdxW-1];
        above[y][c] = measured_o[y][c] > o1_power_q;
        below[y][c] = measured_o[y][c] < o1_power_q;
      end
    end
  end

  // Order stage 2, which a start token of either slot since the read drops
  logic o2_valid_q;
  logic [SlotW-1:0] o2_slot_q;
  logic o2_clamped_q;
  logic [Slots-1:0] o2_mask_q;
  logic [Slots-1:0] o2_live_q;
  logic [Slots-1:0][Parity-1:0] o2_meets_q;
  logic [Slots-1:0][Parity-1:0] o2_above_q;
  logic [Slots-1:0][Parity-1:0] o2_below_q;
  logic [Slots-1:0][Parity-1:0] o2_clamped_other_q;
  logic [Slots-1:0] o2_latest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o2_valid_q <= 1'b0;
    end else begin
      o2_valid_q <= o1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o1_valid_q) begin
      o2_slot_q          <= o1_slot_q;
      o2_clamped_q       <= o1_clamped_q;
      o2_mask_q          <= o1_mask_q;
      o2_live_q          <= ~start;
      o2_meets_q         <= meets;
      o2_above_q         <= above;
      o2_below_q         <= below;
      o2_clamped_other_q <= measured_clamped_o;
      o2_latest_q        <= latest_o;
    end
  end

  logic [Slots-1:0] live;
  logic own_live;
  logic [Slots-1:0] pair_write;
  logic [Slots-1:0] pair_clear;
  logic [Slots-1:0] other_louder;
  logic [Slots-1:0] own_louder;
  logic [Slots-1:0] own_slot;

  // A start token of the beat's slot since the read drops the whole write, which the token's own
  // clear covers. A slot outside the held set is cleared whatever its tokens, because no newer
  // order of the pair can have been written.
  always_comb begin
    live = o2_live_q & ~start;
    own_slot = Slots'(1) << o2_slot_q;
    own_live = o2_valid_q && (|(live & own_slot));
    for (int y = 0; y < Slots; y++) begin
      logic c;
      logic other_clamped;
      logic level;
      c = o2_meets_q[y][o2_latest_q[y]] ? o2_latest_q[y] : !o2_latest_q[y];
      other_clamped = o2_clamped_other_q[y][c];
      level = other_clamped == o2_clamped_q;
      pair_write[y] = own_live && live[y] && (|o2_meets_q[y]);
      pair_clear[y] = own_live && !o2_mask_q[y] && !own_slot[y];
      other_louder[y] = (other_clamped && !o2_clamped_q) || (level && o2_above_q[y][c]);
      own_louder[y] = (o2_clamped_q && !other_clamped) || (level && o2_below_q[y][c]);
    end
  end

  // Orders, one entry per pair of slots
  for (genvar i = 0; i < Slots; i++) begin : g_row
    assign ordered_o[i][i] = 1'b0;
    assign louder_o[i][i]  = 1'b0;

    for (genvar j = i + 1; j < Slots; j++) begin : g_pair
      logic ordered_q;
      logic low_q;
      logic high_q;

      // low: j is the louder for i, high: i is the louder for j
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ordered_q <= 1'b0;
          low_q     <= 1'b0;
          high_q    <= 1'b0;
        end else if (start[i] || start[j]) begin
          ordered_q <= 1'b0;
          low_q     <= 1'b0;
          high_q    <= 1'b0;
        end else if (own_slot[i] && pair_write[j]) begin
          ordered_q <= 1'b1;
          low_q     <= other_louder[j];
          high_q    <= own_louder[j];
        end else if (own_slot[j] && pair_write[i]) begin
          ordered_q <= 1'b1;
          low_q     <= own_louder[i];
          high_q    <= other_louder[i];
        end else if ((own_slot[i] && pair_clear[j]) || (own_slot[j] && pair_clear[i])) begin
          ordered_q <= 1'b0;
          low_q     <= 1'b0;
          high_q    <= 1'b0;
        end
      end

      assign ordered_o[i][j] = ordered_q;
      assign ordered_o[j][i] = ordered_q;
      assign louder_o[i][j]  = low_q;
      assign louder_o[j][i]  = high_q;
    end
  end

`ifndef SYNTHESIS
  a_never_holds_itself :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_i |-> !seen_mask_i[seen_slot_i])
  else $error("a window reported its own slot as overlapping");

  a_cancel_source_overlaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seen_i && seen_cancel_i |-> seen_mask_i[seen_source_i])
  else $error("a cancelled window's source did not overlap it");

  if (!CFG.cancel_en) begin : g_no_cancel
    a_no_cancelled_power :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cancelled_o == '0)
    else $error("cancelled power without the canceller");

    a_no_cancel_clamp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_clamped_o == '0)
    else $error("clamped cancel amplitude without the canceller");
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !amp_ready_o)
  else $error("amplitude ready during reset");

  a_order_in_held_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pair_write & ~o2_mask_q) == '0)
  else $error("an order was written for a slot outside the held set");

  // The beat's slot and held set, to check its drops after the write
  logic dropped_q;
  logic [SlotW-1:0] dropped_slot_q;
  logic [Slots-1:0] dropped_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= own_live;
    end
  end

  always_ff @(posedge clk_i) begin
    dropped_slot_q <= o2_slot_q;
    dropped_mask_q <= o2_mask_q;
  end

  a_order_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dropped_q |-> (ordered_o[dropped_slot_q] & ~dropped_mask_q) == '0)
  else $error("an order outlived a beat that did not hold the other slot");

  for (genvar i = 0; i < Slots; i++) begin : g_check_row
    a_no_own_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ordered_o[i][i] && !louder_o[i][i])
    else $error("a slot has an order with itself");

    for (genvar j = 0; j < Slots; j++) begin : g_check_pair
      a_ordered_symmetric :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ordered_o[i][j] == ordered_o[j][i])
      else $error("the order of a pair differs by direction");

      a_one_louder :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(louder_o[i][j] && louder_o[j][i]))
      else $error("both slots of a pair are named the louder");

      a_louder_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) louder_o[i][j] |-> ordered_o[i][j])
      else $error("a louder mark without an order");
    end
  end
`endif

endmodule

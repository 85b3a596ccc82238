// Per-slot amplitude tables, kept per group parity. Each beat from tracking gives a power over loops
// 0 and 1 and a per-channel cancel amplitude, written two cycles later into the parity of the
// slot's last unblanked window. A group with a cancelled window sets the cancelled power and its
// source, any other group the measured power and the held set, and every beat leaves its parity
// as the slot's latest. The windows that the decision lets
// through gather in pending state until the slot's next beat, every token empties it, and a start
// token clears the whole slot.
module bg_xrate_amp #(
    parameter  bg_pkg::bg_cfg_t CFG    = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             amp_t  = bg_pkg::bg_amp_t,
    localparam int unsigned     GainW  = 16,
    localparam int unsigned     PowerW = bg_pkg::BG_POWER_W,
    localparam int unsigned     Parity = 2,
    localparam int unsigned     Slots  = bg_pkg::BG_SLOTS,
    localparam int unsigned     SlotW  = bg_pkg::BG_SLOT_W,
    localparam int unsigned     Chans  = bg_pkg::BG_CHANS
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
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
    output logic               [Slots-1:0][PowerW-1:0]             power_o,
    output logic               [Slots-1:0][Parity-1:0][PowerW-1:0] measured_o,
    output logic               [Slots-1:0][Parity-1:0][ Slots-1:0] held_o,
    output logic               [Slots-1:0][Parity-1:0][PowerW-1:0] cancelled_o,
    output logic               [Slots-1:0][Parity-1:0][ SlotW-1:0] source_o,
    output logic               [Slots-1:0][Parity-1:0]             arrived_o,
    output logic               [Slots-1:0]                         latest_o,
    output bg_pkg::bg_cplx16_t [Slots-1:0][Parity-1:0][ Chans-1:0] cancel_amp_o
);

  import bg_pkg::*;

  // The four parts of loops 0 and 1 enter the power, and all six parts take the gain
  localparam int unsigned PowerParts = 4;
  localparam int unsigned Parts = 6;
  localparam int unsigned GainShift = 11;
  localparam int unsigned ProdW = 33;
  localparam int signed AmpMax = 32767;

  function automatic logic signed [15:0] sat16s(logic signed [ProdW-GainShift-1:0] value);
    if (value > (ProdW - GainShift)'(AmpMax)) return 16'(AmpMax);
    if (value < -(ProdW - GainShift)'(AmpMax)) return 16'(-AmpMax);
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

  // Squares and gain products
  logic a2_valid_q;
  logic [SlotW-1:0] a2_slot_q;
  logic [PowerParts-1:0][30:0] a2_square_q;
  logic signed [Parts-1:0][ProdW-1:0] a2_scaled_q;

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
      for (int i = 0; i < PowerParts; i++) begin
        a2_square_q[i] <= 31'($signed(a1_part_q[i]) * $signed(a1_part_q[i]));
      end
      for (int i = 0; i < Parts; i++) begin
        a2_scaled_q[i] <= ProdW'($signed(a1_part_q[i]) * $signed({1'b0, a1_gain_q}));
      end
    end
  end

  logic [PowerW-1:0] power;
  logic signed [Parts-1:0][15:0] scaled;
  bg_cplx16_t [Chans-1:0] camp;

  always_comb begin
    power = 33'(a2_square_q[0]) + 33'(a2_square_q[1]) + 33'(a2_square_q[2]) + 33'(a2_square_q[3]);
    for (int i = 0; i < Parts; i++) begin
      scaled[i] = sat16s((ProdW - GainShift)
                         '(($signed(a2_scaled_q[i]) + ProdW'(1 << (GainShift - 1))) >>> GainShift));
    end
    camp = '0;
    if (CFG.cancel_en) begin
      camp[0] = '{re: scaled[0], im: scaled[1]};
      camp[1] = '{re: scaled[2], im: scaled[3]};
      if (CFG.e_en) camp[2] = '{re: scaled[4], im: scaled[5]};
    end
  end

  // Pending state of the windows since the slot's last beat
  logic [Slots-1:0][Slots-1:0] pending_q;
  logic [Slots-1:0] pending_parity_q;
  logic [Slots-1:0] pending_cancel_q;
  logic [Slots-1:0][SlotW-1:0] pending_source_q;

  // Order within one cycle: the window reported now is ahead of the token in the job stream, a
  // beat counts as ahead of a plain token and as behind a start token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= '0;
      pending_parity_q <= '0;
      pending_cancel_q <= '0;
      pending_source_q <= '0;
      power_o          <= '0;
      measured_o       <= '0;
      held_o           <= '0;
      cancelled_o      <= '0;
      source_o         <= '0;
      arrived_o        <= '0;
      latest_o         <= '0;
      cancel_amp_o     <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        logic joins;
        logic beat;
        logic token;
        logic start;
        logic [Slots-1:0] mask;
        logic parity;
        logic cancel;
        logic [SlotW-1:0] source;
        joins  = seen_i && (seen_slot_i == SlotW'(s));
        beat   = a2_valid_q && (a2_slot_q == SlotW'(s));
        token  = token_i && (token_slot_i == SlotW'(s));
        start  = token && token_start_i;
        mask   = pending_q[s] | (joins ? seen_mask_i : '0);
        parity = joins ? seen_parity_i : pending_parity_q[s];
        cancel = CFG.cancel_en && (pending_cancel_q[s] || (joins && seen_cancel_i));
        source = (joins && seen_cancel_i) ? seen_source_i : pending_source_q[s];

        if (start) begin
          mask   = '0;
          parity = 1'b0;
          cancel = 1'b0;
          source = '0;
          power_o[s]      <= '0;
          measured_o[s]   <= '0;
          held_o[s]       <= '0;
          cancelled_o[s]  <= '0;
          source_o[s]     <= '0;
          arrived_o[s]    <= '0;
          latest_o[s]     <= 1'b0;
          cancel_amp_o[s] <= '0;
        end

        // The last power of either parity serves only the gate, which the E channel build has
        if (beat) begin
          if (CFG.e_en) power_o[s] <= power;
          arrived_o[s][parity]    <= 1'b1;
          latest_o[s]             <= parity;
          cancel_amp_o[s][parity] <= camp;
          if (cancel) begin
            cancelled_o[s][parity] <= power;
            source_o[s][parity]    <= source;
          end else begin
            measured_o[s][parity]  <= power;
            held_o[s][parity]      <= mask;
            cancelled_o[s][parity] <= '0;
          end
        end

        if (beat || token) begin
          pending_q[s]        <= '0;
          pending_cancel_q[s] <= 1'b0;
        end else begin
          pending_q[s]        <= mask;
          pending_cancel_q[s] <= cancel;
        end
        pending_parity_q[s] <= parity;
        pending_source_q[s] <= source;
      end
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
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !amp_ready_o)
  else $error("amplitude ready during reset");
`endif

endmodule

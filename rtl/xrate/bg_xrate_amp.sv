// Per-slot amplitude table. Each amplitude beat from tracking is turned into the power used by the
// blanking compare (loops 0 and 1 only) and into the per-channel cancel amplitude (the tracked
// amplitude times the slot's cancel gain), and both are written two cycles after the beat. Next to
// them we keep the slots whose pulses the power may hold: the decision reports the slots that
// overlapped every window it let through, they gather in a pending set, and the amplitude beat
// moves that set into the held set. Every token of a slot empties its pending set, and a start
// token clears the whole entry.
module bg_xrate_amp #(
    parameter  bg_pkg::bg_cfg_t CFG    = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             amp_t  = bg_pkg::bg_amp_t,
    localparam int unsigned     GainW  = 16,
    localparam int unsigned     PowerW = bg_pkg::BG_POWER_W
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             alive_i,
    input  logic                                                             amp_valid_i,
    output logic                                                             amp_ready_o,
    input  amp_t                                                             amp_i,
    input  logic               [ bg_pkg::BG_SLOTS-1:0][           GainW-1:0] gain_i,
    input  logic                                                             token_i,
    input  logic                                                             token_start_i,
    input  logic               [bg_pkg::BG_SLOT_W-1:0]                       token_slot_i,
    input  logic                                                             seen_i,
    input  logic               [bg_pkg::BG_SLOT_W-1:0]                       seen_slot_i,
    input  logic               [ bg_pkg::BG_SLOTS-1:0]                       seen_mask_i,
    output logic               [ bg_pkg::BG_SLOTS-1:0][          PowerW-1:0] power_o,
    output bg_pkg::bg_cplx16_t [ bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_CHANS-1:0] cancel_amp_o,
    output logic               [ bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_SLOTS-1:0] held_o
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
  logic [BG_SLOT_W-1:0] a1_slot_q;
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
  logic [BG_SLOT_W-1:0] a2_slot_q;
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

  // Table write; an amplitude written in the cycle of a clear is kept
  logic clear;
  assign clear = token_i && token_start_i;

  logic [PowerW-1:0] power;
  logic signed [Parts-1:0][15:0] scaled;

  always_comb begin
    power = 33'(a2_square_q[0]) + 33'(a2_square_q[1]) + 33'(a2_square_q[2]) + 33'(a2_square_q[3]);
    for (int i = 0; i < Parts; i++) begin
      scaled[i] = sat16s((ProdW - GainShift)
                         '(($signed(a2_scaled_q[i]) + ProdW'(1 << (GainShift - 1))) >>> GainShift));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_o      <= '0;
      cancel_amp_o <= '0;
    end else begin
      if (clear) begin
        power_o[token_slot_i]      <= '0;
        cancel_amp_o[token_slot_i] <= '0;
      end
      if (a2_valid_q) begin
        power_o[a2_slot_q] <= power;
        if (CFG.cancel_en) begin
          cancel_amp_o[a2_slot_q][0] <= '{re: scaled[0], im: scaled[1]};
          cancel_amp_o[a2_slot_q][1] <= '{re: scaled[2], im: scaled[3]};
          if (CFG.e_en) cancel_amp_o[a2_slot_q][2] <= '{re: scaled[4], im: scaled[5]};
        end
      end
    end
  end

  // Held and pending sets. A window reported in the cycle of the amplitude beat counts for that
  // beat. A token empties the pending set and wins over a window of its slot reported in the same
  // cycle, because that window was ahead of the token in the job stream. A beat in the cycle of a
  // plain token counts as ahead of it, and one in the cycle of a start token as behind it, as the
  // power does.
  logic [BG_SLOTS-1:0][BG_SLOTS-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      held_o    <= '0;
    end else begin
      for (int s = 0; s < BG_SLOTS; s++) begin
        logic [BG_SLOTS-1:0] joined;
        logic beat;
        logic token;
        joined = (seen_i && (seen_slot_i == BG_SLOT_W'(s))) ? seen_mask_i : '0;
        beat   = a2_valid_q && (a2_slot_q == BG_SLOT_W'(s));
        token  = token_i && (token_slot_i == BG_SLOT_W'(s));
        if (token && token_start_i) begin
          held_o[s]    <= '0;
          pending_q[s] <= '0;
        end else if (beat) begin
          held_o[s]    <= pending_q[s] | joined;
          pending_q[s] <= '0;
        end else if (token) begin
          pending_q[s] <= '0;
        end else begin
          pending_q[s] <= pending_q[s] | joined;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_never_holds_itself :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_i |-> !seen_mask_i[seen_slot_i])
  else $error("a window reported its own slot as overlapping");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !amp_ready_o)
  else $error("amplitude ready during reset");
`endif

endmodule

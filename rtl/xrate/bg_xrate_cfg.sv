// Active copy of the slot settings that the cross-rate unit uses, taken from the config broadcast.
// Words of one broadcast are staged and applied together with its last beat, which also tells the
// interval table whether the commit enabled (or restarted) or disabled the slot. RATIO and
// RATIO_CANCEL are kept squared, as the interferer test and the cancel limit use them.
module bg_xrate_cfg #(
    parameter  bg_pkg::bg_cfg_t CFG          = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             cfgbc_t      = bg_pkg::bg_cfgbc_t,
    localparam int unsigned     StationW     = 8,
    localparam int unsigned     CodeW        = 16,
    localparam int unsigned     RatioW       = 8,
    localparam int unsigned     RatioSquareW = 2 * RatioW,
    localparam int unsigned     GainW        = 16,
    localparam int unsigned     LimitW       = 7,
    localparam int unsigned     LimitSquareW = 2 * LimitW
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 alive_i,
    input  logic                                                 cfg_valid_i,
    output logic                                                 cfg_ready_o,
    input  cfgbc_t                                               cfg_i,
    output logic   [ bg_pkg::BG_SLOTS-1:0]                       en_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][        StationW-1:0] station_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_PULSE_W:0] npulses_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][           CodeW-1:0] code_a_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][           CodeW-1:0] code_b_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][    RatioSquareW-1:0] ratio_square_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0]                       allow_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][           GainW-1:0] gain_o,
    output logic   [ bg_pkg::BG_SLOTS-1:0][    LimitSquareW-1:0] limit_square_o,
    output logic                                                 restart_o,
    output logic                                                 disable_o,
    output logic   [bg_pkg::BG_SLOT_W-1:0]                       event_slot_o
);

  import bg_pkg::*;

  // Word fields
  localparam int unsigned CtrlEnBit = 0;
  localparam int unsigned CtrlRestartBit = 1;
  localparam int unsigned CtrlIdLsb = 8;
  localparam int unsigned CtrlNLsb = 16;
  localparam int unsigned XrateAllowBit = 8;
  localparam int unsigned XrateLimitLsb = 9;
  localparam int unsigned XrateGainLsb = 16;

  logic beat;
  assign cfg_ready_o = alive_i;
  assign beat = cfg_valid_i && cfg_ready_o;

  // The E channel's weight rides on every beat and is not a cross-rate setting
  logic unused_ext;
  assign unused_ext = ^cfg_i.ext;

  // Staging of the words in use
  logic [31:0] ctrl_q;
  logic [31:0] code_q;
  logic [31:0] xrate_q;
  logic [31:0] ctrl_next;
  logic [31:0] code_next;
  logic [31:0] xrate_next;

  always_comb begin
    ctrl_next  = ctrl_q;
    code_next  = code_q;
    xrate_next = xrate_q;
    if (beat) begin
      if (cfg_i.word == BG_SW_CTRL) ctrl_next = cfg_i.data;
      if (cfg_i.word == BG_SW_CODE) code_next = cfg_i.data;
      if (cfg_i.word == BG_SW_XRATE) xrate_next = cfg_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q  <= '0;
      code_q  <= '0;
      xrate_q <= '0;
    end else begin
      ctrl_q  <= ctrl_next;
      code_q  <= code_next;
      xrate_q <= xrate_next;
    end
  end

  // Apply with the last beat
  logic apply;
  logic [BG_SLOT_W-1:0] slot;
  logic en_new;

  assign apply  = beat && cfg_i.last && (32'(cfg_i.slot) < 32'(CFG.num_slots));
  assign slot   = cfg_i.slot;
  assign en_new = ctrl_next[CtrlEnBit];

  logic [RatioW-1:0] ratio;
  logic [RatioSquareW-1:0] ratio_square;
  assign ratio = xrate_next[RatioW-1:0];
  assign ratio_square = RatioSquareW'(ratio) * RatioSquareW'(ratio);

  logic [LimitW-1:0] limit;
  logic [LimitSquareW-1:0] limit_square;
  assign limit = CFG.cancel_en ? xrate_next[XrateLimitLsb+:LimitW] : '0;
  assign limit_square = LimitSquareW'(limit) * LimitSquareW'(limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_o           <= '0;
      station_o      <= '0;
      npulses_o      <= '0;
      code_a_o       <= '0;
      code_b_o       <= '0;
      ratio_square_o <= '0;
      allow_o        <= '0;
      gain_o         <= '0;
      limit_square_o <= '0;
    end else if (apply) begin
      en_o[slot]           <= en_new;
      station_o[slot]      <= ctrl_next[CtrlIdLsb+:8];
      npulses_o[slot]      <= ctrl_next[CtrlNLsb+:BG_PULSE_W+1];
      code_a_o[slot]       <= code_next[CodeW-1:0];
      code_b_o[slot]       <= code_next[31:16];
      ratio_square_o[slot] <= ratio_square;
      allow_o[slot]        <= CFG.cancel_en && xrate_next[XrateAllowBit];
      gain_o[slot]         <= CFG.cancel_en ? xrate_next[XrateGainLsb+:16] : 16'd0;
      limit_square_o[slot] <= limit_square;
    end
  end

  // Commit events for the interval table, in the cycle the settings change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_o    <= 1'b0;
      disable_o    <= 1'b0;
      event_slot_o <= '0;
    end else begin
      restart_o    <= apply && en_new && (!en_o[slot] || ctrl_next[CtrlRestartBit]);
      disable_o    <= apply && !en_new;
      event_slot_o <= slot;
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cfg_ready_o)
  else $error("configuration ready during reset");

  a_restart_or_disable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(restart_o && disable_o))
  else $error("slot restarted and disabled in the same cycle");
`endif

endmodule

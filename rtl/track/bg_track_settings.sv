// Slot settings of the tracking unit, from the config broadcast. The control bits and the pulse
// spacing mod 10 sit in registers for the pulse path, and the loop and lock words in memories that
// the group engine reads with the slot's token. The broadcast is taken from the first cycle after
// reset.
module bg_track_settings #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Config broadcast
    /* verilator lint_off UNUSEDSIGNAL */  // ext and last are not needed
    input  cfgbc_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                cfg_valid_i,
    output logic                cfg_ready_o,
    output logic                cfg_take_o,
    // Settings of the pulse path
    output logic   [ SLOTS-1:0] data_accum_o,
    output logic   [ SLOTS-1:0] null_en_o,
    output logic   [       3:0] spacing_mod_o[SLOTS],
    // Loop and lock words of the group engine
    input  logic                slot_re_i,
    input  logic   [SLOT_W-1:0] slot_raddr_i,
    output logic   [      31:0] loop_word_o,
    output logic   [      31:0] lock_word_o
);

  import bg_pkg::*;

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Slot settings
  logic [SLOTS-1:0] data_accum_q;
  logic [SLOTS-1:0] null_en_q;
  logic [      3:0] spacing_mod_q[SLOTS];
  logic             cfg_take;

  function automatic logic [3:0] mod10_16(logic [15:0] value);
    logic [5:0] digits;
    logic [4:0] folded;
    logic [2:0] mod5;
    digits = 6'(value[3:0]) + 6'(value[7:4]) + 6'(value[11:8]) + 6'(value[15:12]);
    folded = 5'(digits[5:4]) + 5'(digits[3:0]);
    case (folded)
      5'd0, 5'd5, 5'd10, 5'd15: mod5 = 3'd0;
      5'd1, 5'd6, 5'd11, 5'd16: mod5 = 3'd1;
      5'd2, 5'd7, 5'd12, 5'd17: mod5 = 3'd2;
      5'd3, 5'd8, 5'd13, 5'd18: mod5 = 3'd3;
      default: mod5 = 3'd4;
    endcase
    return (mod5[0] == value[0]) ? 4'(mod5) : 4'(mod5) + 4'd5;
  endfunction

  assign cfg_ready_o = live_q;
  assign cfg_take    = cfg_valid_i && live_q;
  assign cfg_take_o  = cfg_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_accum_q <= '0;
      null_en_q    <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        spacing_mod_q[s] <= '0;
      end
    end else if (cfg_take) begin
      if (cfg_i.word == BG_SW_CTRL) begin
        data_accum_q[cfg_i.slot] <= cfg_i.data[BG_CTRL_DATA_ACCUM];
        null_en_q[cfg_i.slot]    <= CFG.e_en && cfg_i.data[BG_CTRL_NULL];
      end
      if (cfg_i.word == BG_SW_PULSES) begin
        spacing_mod_q[cfg_i.slot] <= mod10_16(cfg_i.data[15:0]);
      end
    end
  end

  assign data_accum_o  = data_accum_q;
  assign null_en_o     = null_en_q;
  assign spacing_mod_o = spacing_mod_q;

  // Loop and lock words
  logic loop_we;
  logic lock_we;

  assign loop_we = cfg_take && (cfg_i.word == BG_SW_LOOP);
  assign lock_we = cfg_take && (cfg_i.word == BG_SW_LOCK);

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(32)
  ) u_loop_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (loop_we),
      .waddr_i(cfg_i.slot),
      .wdata_i(cfg_i.data),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(loop_word_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(32)
  ) u_lock_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (lock_we),
      .waddr_i(cfg_i.slot),
      .wdata_i(cfg_i.data),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(lock_word_o)
  );

`ifndef SYNTHESIS
  track_settings_clear_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cfg_take && data_accum_q == '0 && null_en_q == '0)
  else $error("bg_track_settings: setting taken or flop settings not cleared during reset");
  if (!CFG.e_en) begin : g_no_null_en
    track_null_en_only_with_e :
    assert property (@(posedge clk_i) disable iff (!rst_ni) null_en_q == '0)
    else $error("bg_track_settings: NULL set in a build without the E channel");
  end
`endif

endmodule

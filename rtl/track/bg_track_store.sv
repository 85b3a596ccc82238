// Slot memories of the tracking unit that the pulse path and the group engine share. The pulse
// path has the accumulator and statistics read ports whenever it asks, and the group engine is
// granted them in the cycles in between. The group engine reads a slot's token, loop state and
// notch set together with one address; the notch set is written at the group's first window.
module bg_track_store #(
    parameter type notch_t = bg_pkg::bg_notch_dly_t,
    parameter int unsigned SLOTS = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned ACC_ADDR_W = bg_pkg::BG_SLOT_W + bg_pkg::BG_POINT_W,
    parameter int unsigned CHANS = bg_pkg::BG_CHANS,
    parameter int unsigned STAT_W = 408,
    parameter int unsigned TOKEN_W = 243,
    parameter int unsigned STATE_W = 100
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Group accumulators
    input  logic                    acc_we_i,
    input  logic   [ACC_ADDR_W-1:0] acc_waddr_i,
    input  logic   [          63:0] acc_wdata_i,
    input  logic                    pulse_acc_re_i,
    input  logic   [ACC_ADDR_W-1:0] pulse_acc_raddr_i,
    input  logic                    group_acc_req_i,
    input  logic   [ACC_ADDR_W-1:0] group_acc_addr_i,
    output logic                    group_acc_gnt_o,
    output logic   [          63:0] acc_rdata_o,
    // Per-pulse statistics
    input  logic                    stat_we_i,
    input  logic   [    SLOT_W-1:0] stat_waddr_i,
    input  logic   [    STAT_W-1:0] stat_wdata_i,
    input  logic                    pulse_stat_re_i,
    input  logic   [    SLOT_W-1:0] pulse_stat_raddr_i,
    input  logic                    group_stat_req_i,
    input  logic   [    SLOT_W-1:0] group_stat_addr_i,
    output logic                    group_stat_gnt_o,
    output logic   [    STAT_W-1:0] stat_rdata_o,
    // Tokens and expected phases
    input  logic                    token_we_i,
    input  logic   [    SLOT_W-1:0] token_waddr_i,
    input  logic   [   TOKEN_W-1:0] token_wdata_i,
    input  logic                    phase_we_i,
    input  logic   [    SLOT_W-1:0] phase_waddr_i,
    input  logic   [         127:0] phase_wdata_i,
    input  logic                    phase_re_i,
    input  logic   [    SLOT_W-1:0] phase_raddr_i,
    output logic   [         127:0] phase_rdata_o,
    // Loop state
    input  logic                    state_we_i,
    input  logic   [    SLOT_W-1:0] state_waddr_i,
    input  logic   [   STATE_W-1:0] state_wdata_i,
    // Notch set of the group's first window
    input  logic                    notch_we_i,
    input  logic   [    SLOT_W-1:0] notch_slot_i,
    input  logic   [  CHANS*32-1:0] rot_wdata_i,
    input  notch_t                  notch_i,
    input  logic                    rot_re_i,
    input  logic   [    SLOT_W-1:0] rot_raddr_i,
    output logic   [  CHANS*32-1:0] rot_rdata_o,
    // Group engine's reads of one slot
    input  logic                    slot_re_i,
    input  logic   [    SLOT_W-1:0] slot_raddr_i,
    output logic   [   TOKEN_W-1:0] token_rdata_o,
    output logic   [   STATE_W-1:0] state_rdata_o,
    output notch_t                  notch_rdata_o
);

  import bg_pkg::*;

  // Accumulators and statistics, the pulse path first
  assign group_acc_gnt_o  = group_acc_req_i && !pulse_acc_re_i;
  assign group_stat_gnt_o = group_stat_req_i && !pulse_stat_re_i;

  bg_ram_tp #(
      .DEPTH(SLOTS * BG_POINTS),
      .WIDTH(64)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (acc_we_i),
      .waddr_i(acc_waddr_i),
      .wdata_i(acc_wdata_i),
      .re_i   (pulse_acc_re_i || group_acc_req_i),
      .raddr_i(pulse_acc_re_i ? pulse_acc_raddr_i : group_acc_addr_i),
      .rdata_o(acc_rdata_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(STAT_W)
  ) u_stat_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (stat_we_i),
      .waddr_i(stat_waddr_i),
      .wdata_i(stat_wdata_i),
      .re_i   (pulse_stat_re_i || group_stat_req_i),
      .raddr_i(pulse_stat_re_i ? pulse_stat_raddr_i : group_stat_addr_i),
      .rdata_o(stat_rdata_o)
  );

  // Tokens, phases and loop state
  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(TOKEN_W)
  ) u_token_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (token_we_i),
      .waddr_i(token_waddr_i),
      .wdata_i(token_wdata_i),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(token_rdata_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(128)
  ) u_phase_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (phase_we_i),
      .waddr_i(phase_waddr_i),
      .wdata_i(phase_wdata_i),
      .re_i   (phase_re_i),
      .raddr_i(phase_raddr_i),
      .rdata_o(phase_rdata_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we_i),
      .waddr_i(state_waddr_i),
      .wdata_i(state_wdata_i),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(state_rdata_o)
  );

  // Notch set latched at each group's first window: phasors for the pulse path, delays for the
  // header
  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(CHANS * 32)
  ) u_rot_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (notch_we_i),
      .waddr_i(notch_slot_i),
      .wdata_i(rot_wdata_i),
      .re_i   (rot_re_i),
      .raddr_i(rot_raddr_i),
      .rdata_o(rot_rdata_o)
  );

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH($bits(notch_t))
  ) u_notch_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (notch_we_i),
      .waddr_i(notch_slot_i),
      .wdata_i(notch_i),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(notch_rdata_o)
  );

`ifndef SYNTHESIS
  track_acc_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_acc_req_i && !group_acc_gnt_o |=> group_acc_req_i && $stable(
      group_acc_addr_i
  ))
  else $error("bg_track_store: accumulator request dropped or moved before its grant");
  track_stat_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_stat_req_i && !group_stat_gnt_o |=> group_stat_req_i && $stable(
      group_stat_addr_i
  ))
  else $error("bg_track_store: statistics request dropped or moved before its grant");
`endif

endmodule

// Per-slot status of bg_host, taken from every group record before the record FIFO. The words
// live in a two-port RAM written once per record; lock state and the valid bits are flops. A
// lock flag that differs from the slot's lock state, or a slip flag, raises the slot's event.
module bg_host_status #(
    parameter bg_pkg::bg_cfg_t CFG   = bg_pkg::BG_CFG_DEFAULT,
    parameter type             rec_t = bg_pkg::bg_rec_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              rec_valid_i,
    input  rec_t                              rec_i,
    input  logic                              rd_en_i,
    input  logic [     bg_pkg::BG_SLOT_W-1:0] rd_slot_i,
    input  logic [bg_host_pkg::StatWordW-1:0] rd_word_i,
    output logic [ bg_host_pkg::RegDataW-1:0] rd_data_o,
    input  logic [      bg_pkg::BG_SLOTS-1:0] slot_enabled_i,
    output logic [      bg_pkg::BG_SLOTS-1:0] lock_state_o,
    output logic [      bg_pkg::BG_SLOTS-1:0] lock_event_o,
    output logic [      bg_pkg::BG_SLOTS-1:0] slip_event_o
);

  import bg_pkg::*;

  localparam int unsigned BitLock = 32;
  localparam int unsigned BitSlip = 33;

  typedef struct packed {
    logic [7:0]  cycle;
    logic [15:0] seq;
    logic [15:0] snr;
    logic [15:0] ecd;
    logic [31:0] ctoa;
    logic [31:0] etoa;
    logic [31:0] time_ns;
  } status_t;

  localparam int unsigned StatusW = $bits(status_t);

  // Record fields
  /* verilator lint_off UNUSEDSIGNAL */
  // The status shows a subset of the record fields
  logic [63:0] beat0;
  logic [63:0] beat1;
  logic [63:0] beat2;
  logic [63:0] beat3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_group;

  assign beat0 = rec_i[63:0];
  assign beat1 = rec_i[127:64];
  assign beat2 = rec_i[191:128];
  assign beat3 = rec_i[255:192];
  assign is_group = beat0[7:0] == BG_REC_GROUP && 7'(beat0[12:8]) < CFG.num_slots;

  logic upd_q;
  logic [BG_SLOT_W-1:0] upd_slot_q;
  logic upd_lock_q;
  logic upd_slip_q;
  status_t upd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q <= 1'b0;
      upd_slot_q <= '0;
      upd_lock_q <= 1'b0;
      upd_slip_q <= 1'b0;
    end else begin
      upd_q <= rec_valid_i && is_group;
      if (rec_valid_i && is_group) begin
        upd_slot_q <= beat0[12:8];
        upd_lock_q <= beat0[BitLock];
        upd_slip_q <= beat0[BitSlip];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i && is_group) begin
      upd_data_q <= '{
          cycle: beat3[23:16],
          seq: beat0[31:16],
          snr: beat3[47:32],
          ecd: beat3[15:0],
          ctoa: beat2[31:0],
          etoa: beat2[63:32],
          time_ns: beat1[31:0]
      };
    end
  end

  // Status words
  status_t ram_rdata;

  bg_ram_tp #(
      .DEPTH(BG_SLOTS),
      .WIDTH(StatusW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_q),
      .waddr_i(upd_slot_q),
      .wdata_i(upd_data_q),
      .re_i   (rd_en_i),
      .raddr_i(rd_slot_i),
      .rdata_o(ram_rdata)
  );

  // Lock state, events and valid bits
  logic [BG_SLOTS-1:0] seen_q;
  logic [BG_SLOTS-1:0] lock_q;
  logic [BG_SLOTS-1:0] upd_onehot;

  assign upd_onehot = upd_q ? (BG_SLOTS'(1) << upd_slot_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      lock_q <= '0;
      lock_event_o <= '0;
      slip_event_o <= '0;
    end else begin
      seen_q <= seen_q | upd_onehot;
      lock_q <= (lock_q & ~upd_onehot) | (upd_lock_q ? upd_onehot : '0);
      lock_event_o <= upd_onehot & (lock_q ^ (upd_lock_q ? '1 : '0));
      slip_event_o <= upd_slip_q ? upd_onehot : '0;
    end
  end

  assign lock_state_o = lock_q;

  // Read port
  logic rd_seen_q;
  logic [BG_SLOT_W-1:0] rd_slot_q;
  logic [bg_host_pkg::StatWordW-1:0] rd_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= 1'b0;
      rd_slot_q <= '0;
      rd_word_q <= '0;
    end else if (rd_en_i) begin
      rd_seen_q <= seen_q[rd_slot_i];
      rd_slot_q <= rd_slot_i;
      rd_word_q <= rd_word_i;
    end
  end

  always_comb begin
    rd_data_o = '0;
    if (rd_word_q == 3'd0) begin
      rd_data_o[0] = slot_enabled_i[rd_slot_q];
      rd_data_o[1] = lock_q[rd_slot_q];
    end
    if (rd_seen_q) begin
      unique case (rd_word_q)
        3'd0: begin
          rd_data_o[15:8]  = ram_rdata.cycle;
          rd_data_o[31:16] = ram_rdata.seq;
        end
        3'd1: rd_data_o[15:0] = ram_rdata.snr;
        3'd2: rd_data_o[15:0] = ram_rdata.ecd;
        3'd3: rd_data_o = ram_rdata.ctoa;
        3'd4: rd_data_o = ram_rdata.etoa;
        3'd5: rd_data_o = ram_rdata.time_ns;
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_events_single_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      lock_event_o
  ) && $onehot0(
      slip_event_o
  ))
  else $error("bg_host_status: lock or slip events of two slots in one cycle");
`endif

endmodule

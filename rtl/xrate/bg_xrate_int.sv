// Predicted pulse intervals of every slot, the last KEEP per slot in a ring, so that an entry keeps
// its identity until the slot's KEEP-th interval after it replaces it. Each entry carries the
// pulse's code sign and group parity, found by counting the slot's intervals through its groups,
// and a mark that the slot has been disabled since the interval arrived.
module bg_xrate_int #(
    parameter  type         xint_t = bg_pkg::bg_xint_t,
    parameter  int unsigned KEEP   = 4,
    localparam int unsigned CodeW  = 16
) (
    input  logic                                                                      clk_i,
    input  logic                                                                      rst_ni,
    input  logic                                                                      alive_i,
    input  logic                                                                      xint_valid_i,
    output logic                                                                      xint_ready_o,
    input  xint_t                                                                     xint_i,
    input  logic  [ bg_pkg::BG_SLOTS-1:0][bg_pkg::BG_PULSE_W:0]                       npulses_i,
    input  logic  [ bg_pkg::BG_SLOTS-1:0][           CodeW-1:0]                       code_a_i,
    input  logic  [ bg_pkg::BG_SLOTS-1:0][           CodeW-1:0]                       code_b_i,
    input  logic                                                                      restart_i,
    input  logic                                                                      disable_i,
    input  logic  [bg_pkg::BG_SLOT_W-1:0]                                             event_slot_i,
    input  logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0]                       expire_i,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0]                       valid_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0]                       code_neg_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0]                       parity_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][    $clog2(KEEP)-1:0]                       wptr_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0]                       gone_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0][bg_pkg::BG_IDX_W-1:0] first_o,
    output logic  [ bg_pkg::BG_SLOTS-1:0][            KEEP-1:0][bg_pkg::BG_IDX_W-1:0] last_o
);

  import bg_pkg::*;

  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned PtrW = $clog2(KEEP);

  logic take;
  logic [BG_SLOT_W-1:0] slot;
  logic [BG_PULSE_W-1:0] pulse;
  logic sign;
  logic wrap;

  assign xint_ready_o = alive_i;
  assign take = xint_valid_i && xint_ready_o;
  assign slot = xint_i.slot;

  // Pulse counter and group parity per slot
  logic [Slots-1:0][BG_PULSE_W-1:0] count_q;
  logic [Slots-1:0] parity_q;
  logic [Slots-1:0][PtrW-1:0] wptr_q;

  assign wptr_o = wptr_q;
  assign pulse  = count_q[slot];
  assign sign   = parity_q[slot] ? code_b_i[slot][pulse] : code_a_i[slot][pulse];
  assign wrap   = ({1'b0, pulse} + 1'b1) >= npulses_i[slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      parity_q <= '0;
      wptr_q   <= '0;
    end else begin
      if (take) begin
        count_q[slot] <= wrap ? '0 : pulse + 1'b1;
        if (wrap) parity_q[slot] <= !parity_q[slot];
        wptr_q[slot] <= (32'(wptr_q[slot]) == KEEP - 1) ? '0 : wptr_q[slot] + 1'b1;
      end
      // A restarting commit wins over an interval of the same cycle
      if (restart_i) begin
        count_q[event_slot_i]  <= '0;
        parity_q[event_slot_i] <= 1'b0;
      end
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= '0;
      gone_o  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int e = 0; e < KEEP; e++) begin
          if (expire_i[s][e]) valid_o[s][e] <= 1'b0;
        end
      end
      if (disable_i) gone_o[event_slot_i] <= '1;
      if (take) begin
        valid_o[slot][wptr_q[slot]] <= 1'b1;
        gone_o[slot][wptr_q[slot]]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      first_o[slot][wptr_q[slot]]    <= xint_i.first;
      last_o[slot][wptr_q[slot]]     <= xint_i.last;
      code_neg_o[slot][wptr_q[slot]] <= sign;
      parity_o[slot][wptr_q[slot]]   <= parity_q[slot];
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !xint_ready_o)
  else $error("interval ready during reset");
`endif

endmodule

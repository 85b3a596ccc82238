// Signature store of the weight engine. It holds each slot's spatial signature and count in one
// memory word and the exponent K of the slot's group, and folds each group's sum S into the
// signature in a read, compute and write sequence. The update takes the memory's read port ahead
// of the weight computation, which then waits a cycle.
module bg_track_null_signature #(
    parameter int unsigned SLOTS   = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W  = bg_pkg::BG_SLOT_W,
    parameter int unsigned PARTS   = 6,
    parameter int unsigned SIG_S_W = 180
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Exponent of the group that the slot's first window opened
    input  logic                      first_take_i,
    input  logic        [ SLOT_W-1:0] first_slot_i,
    input  logic        [        3:0] first_k_i,
    // Update from the group engine
    input  logic                      cap_i,
    input  logic        [SIG_S_W-1:0] s_i,
    input  logic                      upd_i,
    input  logic        [ SLOT_W-1:0] upd_slot_i,
    input  logic                      init_i,
    input  logic                      coast_i,
    // Read for the weight computation, shared with the pulse path's weight port
    input  logic                      read_wait_i,
    input  logic        [ SLOT_W-1:0] read_slot_i,
    input  logic                      port_free_i,
    output logic                      read_free_o,
    output logic signed [       31:0] sig_o       [PARTS],
    output logic        [       15:0] nsig_o
);

  localparam int unsigned SigW = 32;
  localparam int unsigned SumW = 30;
  localparam int unsigned NsigW = 16;
  localparam int unsigned SigRamW = PARTS * SigW + NsigW;
  localparam logic [NsigW-1:0] NsigMax = NsigW'(1 << 15);

  typedef enum logic [1:0] {
    UpdIdle,
    UpdRead,
    UpdCalc,
    UpdWrite
  } upd_state_e;

  // Signature step of one part: sig + ((S - sig) >>> K), which stays within 32 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [SigW-1:0] sig_step(logic signed [SigW-1:0] old,
                                                      logic signed [SumW-1:0] s, logic [3:0] k);
    logic signed [SigW:0] diff;
    logic signed [SigW:0] moved;
    diff  = (SigW + 1)'(s) - (SigW + 1)'(old);
    moved = (SigW + 1)'(old) + (diff >>> k);
    return moved[SigW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Signature exponent of each slot's group
  logic [3:0] k_q[SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        k_q[s] <= '0;
      end
    end else if (first_take_i) begin
      k_q[first_slot_i] <= first_k_i;
    end
  end

  // Signature memory: sig per channel and part, then nsig
  upd_state_e               upd_state_q;
  logic                     sig_re;
  logic       [ SLOT_W-1:0] sig_raddr;
  logic       [SigRamW-1:0] sig_rdata;
  logic                     sig_we;
  logic       [ SLOT_W-1:0] sig_waddr;
  logic       [SigRamW-1:0] sig_wdata;

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(SigRamW)
  ) u_sig_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (sig_we),
      .waddr_i(sig_waddr),
      .wdata_i(sig_wdata),
      .re_i   (sig_re),
      .raddr_i(sig_raddr),
      .rdata_o(sig_rdata)
  );

  // Signature update
  logic                      upd_pending_q;
  logic        [ SLOT_W-1:0] upd_slot_q;
  logic                      upd_init_q;
  logic                      upd_coast_q;
  logic        [        3:0] upd_k_q;
  logic signed [   SumW-1:0] upd_s_q       [PARTS];
  logic        [SigRamW-1:0] upd_word_q;

  always_ff @(posedge clk_i) begin
    if (cap_i) begin
      for (int i = 0; i < PARTS; i++) begin
        upd_s_q[i] <= s_i[SumW*(PARTS-1-i)+:SumW];
      end
    end
    if (upd_i) begin
      upd_slot_q  <= upd_slot_i;
      upd_init_q  <= init_i;
      upd_coast_q <= coast_i;
      upd_k_q     <= k_q[upd_slot_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_state_q   <= UpdIdle;
      upd_pending_q <= 1'b0;
    end else begin
      case (upd_state_q)
        UpdIdle:  if (upd_i) upd_state_q <= UpdRead;
        UpdRead:  upd_state_q <= UpdCalc;
        UpdCalc:  upd_state_q <= UpdWrite;
        UpdWrite: upd_state_q <= UpdIdle;
        default:  upd_state_q <= UpdIdle;
      endcase
      upd_pending_q <= (upd_state_q == UpdIdle) ? upd_i : (upd_state_q != UpdWrite);
    end
  end

  // sig = S when empty, else sig + ((S - sig) >>> K); the count saturates at 2^15
  logic [NsigW-1:0] upd_nsig_old;

  assign upd_nsig_old = upd_init_q ? '0 : sig_rdata[NsigW-1:0];

  always_ff @(posedge clk_i) begin
    if (upd_state_q == UpdCalc) begin
      upd_word_q <= sig_rdata;
      upd_word_q[NsigW-1:0] <= '0;
      if (!upd_coast_q) begin
        for (int i = 0; i < PARTS; i++) begin
          if (upd_nsig_old == '0) begin
            upd_word_q[NsigW+SigW*(PARTS-1-i)+:SigW] <= SigW'(upd_s_q[i]);
          end else begin
            upd_word_q[NsigW+SigW*(PARTS-1-i)+:SigW] <=
                sig_step(sig_rdata[NsigW+SigW*(PARTS-1-i)+:SigW], upd_s_q[i], upd_k_q);
          end
        end
        upd_word_q[NsigW-1:0] <= (upd_nsig_old == NsigMax) ? NsigMax : upd_nsig_old + 1'b1;
      end
    end
  end

  assign sig_we      = (upd_state_q == UpdWrite);
  assign sig_waddr   = upd_slot_q;
  assign sig_wdata   = upd_word_q;

  // The computation's read goes with the weights, in a cycle the update leaves free
  assign read_free_o = (upd_state_q != UpdRead) && port_free_i;
  assign sig_re      = (upd_state_q == UpdRead) || (read_wait_i && read_free_o);
  assign sig_raddr   = (upd_state_q == UpdRead) ? upd_slot_q : read_slot_i;

  for (genvar i = 0; i < PARTS; i++) begin : g_sig
    assign sig_o[i] = sig_rdata[NsigW+SigW*(PARTS-1-i)+:SigW];
  end

  assign nsig_o = sig_rdata[NsigW-1:0];

`ifndef SYNTHESIS
  null_update_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i |-> upd_state_q == UpdIdle);
  null_update_not_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_pending_q && read_wait_i |-> upd_slot_q != read_slot_i);
`endif

endmodule

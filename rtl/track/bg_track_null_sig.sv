// Signature store of the weight engine: each slot's signature and count in a two-port RAM, and the
// signature rules that the group engine asks for at the end of each group. An update reads the
// slot's word, moves it and writes it back over three cycles, and it takes the RAM's read port
// ahead of the weight engine.
module bg_track_null_sig
  import bg_track_null_pkg::*;
#(
    parameter int unsigned SLOTS   = bg_pkg::BG_SLOTS,
    parameter int unsigned SLOT_W  = bg_pkg::BG_SLOT_W,
    parameter int unsigned SIG_S_W = 180,
    parameter int unsigned WORD_W  = NULL_PARTS * NULL_SIG_W + NULL_NSIG_W
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // The group's signature exponent, fixed at its first window
    input  logic                first_take_i,
    input  logic [  SLOT_W-1:0] first_slot_i,
    input  logic [NULL_K_W-1:0] first_k_i,
    // Signature rules of a group from the group engine
    input  logic                sig_cap_i,
    input  logic [ SIG_S_W-1:0] sig_s_i,
    input  logic                sig_upd_i,
    input  logic [  SLOT_W-1:0] sig_slot_i,
    input  logic                sig_init_i,
    input  logic                sig_count_i,
    input  logic                sig_clear_i,
    // The weight engine's read, in a cycle in which the weight port is free as well
    input  logic                read_req_i,
    input  logic [  SLOT_W-1:0] read_slot_i,
    input  logic                wgt_free_i,
    output logic                read_free_o,
    output logic [  WORD_W-1:0] rdata_o
);

  localparam int unsigned Parts = NULL_PARTS;
  localparam int unsigned SigW = NULL_SIG_W;
  localparam int unsigned SumW = NULL_SUM_W;
  localparam int unsigned NsigW = NULL_NSIG_W;
  localparam int unsigned KW = NULL_K_W;
  localparam logic [NsigW-1:0] NsigMax = NsigW'(1 << 15);

  typedef enum logic [1:0] {
    UpdIdle,
    UpdRead,
    UpdCalc,
    UpdWrite
  } upd_state_e;

  // Signature step of one part
  /* verilator lint_off UNUSEDSIGNAL */  // sig + ((S - sig) >>> K) stays within 32 bits
  function automatic logic signed [SigW-1:0] sig_step(logic signed [SigW-1:0] old,
                                                      logic signed [SumW-1:0] s, logic [KW-1:0] k);
    logic signed [SigW:0] diff;
    logic signed [SigW:0] moved;
    diff  = (SigW + 1)'(s) - (SigW + 1)'(old);
    moved = (SigW + 1)'(old) + (diff >>> k);
    return moved[SigW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Signature exponent of each slot's group
  logic [KW-1:0] k_q[SLOTS];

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
  upd_state_e              upd_state_q;
  logic                    sig_re;
  logic       [SLOT_W-1:0] sig_raddr;
  logic       [WORD_W-1:0] sig_rdata;
  logic                    sig_we;
  logic       [WORD_W-1:0] upd_word_q;
  logic       [SLOT_W-1:0] upd_slot_q;

  assign read_free_o = (upd_state_q != UpdRead) && wgt_free_i;
  assign sig_re      = (upd_state_q == UpdRead) || (read_req_i && read_free_o);
  assign sig_raddr   = (upd_state_q == UpdRead) ? upd_slot_q : read_slot_i;
  assign sig_we      = (upd_state_q == UpdWrite);
  assign rdata_o     = sig_rdata;

  bg_ram_tp #(
      .DEPTH(SLOTS),
      .WIDTH(WORD_W)
  ) u_sig_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (sig_we),
      .waddr_i(upd_slot_q),
      .wdata_i(upd_word_q),
      .re_i   (sig_re),
      .raddr_i(sig_raddr),
      .rdata_o(sig_rdata)
  );

  // Signature rules
  logic                   upd_pending_q;
  logic                   upd_init_q;
  logic                   upd_count_q;
  logic                   upd_clear_q;
  logic        [  KW-1:0] upd_k_q;
  logic signed [SumW-1:0] upd_s_q       [Parts];

  always_ff @(posedge clk_i) begin
    if (sig_cap_i) begin
      for (int i = 0; i < Parts; i++) begin
        upd_s_q[i] <= sig_s_i[SumW*(Parts-1-i)+:SumW];
      end
    end
    if (sig_upd_i) begin
      upd_slot_q  <= sig_slot_i;
      upd_init_q  <= sig_init_i;
      upd_count_q <= sig_count_i;
      upd_clear_q <= sig_clear_i;
      upd_k_q     <= k_q[sig_slot_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_state_q   <= UpdIdle;
      upd_pending_q <= 1'b0;
    end else begin
      case (upd_state_q)
        UpdIdle:  if (sig_upd_i) upd_state_q <= UpdRead;
        UpdRead:  upd_state_q <= UpdCalc;
        UpdCalc:  upd_state_q <= UpdWrite;
        UpdWrite: upd_state_q <= UpdIdle;
        default:  upd_state_q <= UpdIdle;
      endcase
      upd_pending_q <= (upd_state_q == UpdIdle) ? sig_upd_i : (upd_state_q != UpdWrite);
    end
  end

  // New signature word
  logic [NsigW-1:0] upd_nsig_old;
  logic [NsigW-1:0] upd_nsig_counted;

  assign upd_nsig_old = upd_init_q ? '0 : sig_rdata[NsigW-1:0];
  assign upd_nsig_counted = !upd_count_q ? upd_nsig_old :
      (upd_nsig_old == NsigMax) ? NsigMax : upd_nsig_old + 1'b1;

  always_ff @(posedge clk_i) begin
    if (upd_state_q == UpdCalc) begin
      upd_word_q <= sig_rdata;
      if (upd_count_q) begin
        for (int i = 0; i < Parts; i++) begin
          if (upd_nsig_old == '0) begin
            upd_word_q[NsigW+SigW*(Parts-1-i)+:SigW] <= SigW'(upd_s_q[i]);
          end else begin
            upd_word_q[NsigW+SigW*(Parts-1-i)+:SigW] <=
                sig_step(sig_rdata[NsigW+SigW*(Parts-1-i)+:SigW], upd_s_q[i], upd_k_q);
          end
        end
      end
      upd_word_q[NsigW-1:0] <= upd_clear_q ? '0 : upd_nsig_counted;
    end
  end

`ifndef SYNTHESIS
  null_update_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_upd_i |-> upd_state_q == UpdIdle)
  else $error("bg_track_null_sig: signature update while the previous one runs");
  null_update_not_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_pending_q && read_req_i |-> upd_slot_q != read_slot_i)
  else $error("bg_track_null_sig: signature read for a slot whose update is pending");
`endif

endmodule

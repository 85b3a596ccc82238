// Group token: stores the token's header fields for the group engine and computes the group's
// expected carrier phase -frac(G/10). G mod 10 comes from the sum of G's hexadecimal digits
// (16 = 1 mod 5) and its low bit, and the division of the remainder and fraction by ten runs
// on the library divider while the pulse path holds its input.
module bg_track_token #(
    parameter type rsp_t = bg_pkg::bg_corr_rsp_t,
    parameter int unsigned SLOT_W = bg_pkg::BG_SLOT_W,
    parameter int unsigned TOKEN_W = 243
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               token_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the token's header fields are kept
    input  rsp_t               rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               busy_o,
    output logic               token_we_o,
    output logic [ SLOT_W-1:0] token_waddr_o,
    output logic [TOKEN_W-1:0] token_wdata_o,
    output logic               phase_we_o,
    output logic [ SLOT_W-1:0] phase_waddr_o,
    output logic [      127:0] phase_wdata_o
);

  import bg_pkg::*;

  localparam int unsigned NumW = 36;

  typedef enum logic [1:0] {
    TokenIdle,
    TokenMod,
    TokenDiv,
    TokenWait
  } token_state_e;

  token_state_e                state_q;
  logic         [  SLOT_W-1:0] slot_q;
  bg_stime_t                   g_q;
  bg_time_t                    ts_q;
  logic         [BG_SEQ_W-1:0] seq_q;
  logic                        parity_q;
  logic                        start_q;
  logic                        late_q;
  logic         [    NumW-1:0] num_q;
  logic                        div_req_ready;
  logic                        div_rsp_valid;
  logic         [        31:0] div_quo;
  logic         [         3:0] div_rem;
  logic                        div_zero;
  logic                        div_overflow;
  logic                        div_tag;
  logic         [        31:0] phase;

  // Remainder of a 64-bit index modulo 10
  function automatic logic [3:0] mod10(logic [63:0] value);
    logic [7:0] digits;
    logic [4:0] folded;
    logic [2:0] mod5;
    digits = '0;
    for (int i = 0; i < 16; i++) begin
      digits = digits + 8'(value[4*i+:4]);
    end
    folded = 5'(digits[7:4]) + 5'(digits[3:0]);
    case (folded)
      5'd0, 5'd5, 5'd10, 5'd15, 5'd20, 5'd25, 5'd30: mod5 = 3'd0;
      5'd1, 5'd6, 5'd11, 5'd16, 5'd21, 5'd26, 5'd31: mod5 = 3'd1;
      5'd2, 5'd7, 5'd12, 5'd17, 5'd22, 5'd27: mod5 = 3'd2;
      5'd3, 5'd8, 5'd13, 5'd18, 5'd23, 5'd28: mod5 = 3'd3;
      default: mod5 = 3'd4;
    endcase
    return (mod5[0] == value[0]) ? 4'(mod5) : 4'(mod5) + 4'd5;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TokenIdle;
    end else begin
      case (state_q)
        TokenIdle: if (token_valid_i) state_q <= TokenMod;
        TokenMod:  state_q <= TokenDiv;
        TokenDiv:  if (div_req_ready) state_q <= TokenWait;
        TokenWait: if (div_rsp_valid) state_q <= TokenIdle;
        default:   state_q <= TokenIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TokenIdle && token_valid_i) begin
      slot_q   <= rsp_i.job.slot;
      g_q      <= rsp_i.job.g;
      ts_q     <= rsp_i.job.ts;
      seq_q    <= rsp_i.job.seq;
      parity_q <= rsp_i.job.parity;
      start_q  <= rsp_i.job.start;
      late_q   <= rsp_i.job.late;
    end
    if (state_q == TokenMod) begin
      num_q <= {mod10(g_q.n), g_q.frac};
    end
  end

  assign busy_o = (state_q != TokenIdle);

  bg_div #(
      .NUM_W (NumW),
      .DEN_W (4),
      .QUO_W (32),
      .FRAC_W(0),
      .TAG_T (logic)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (state_q == TokenDiv),
      .req_ready_o   (div_req_ready),
      .req_num_i     (num_q),
      .req_den_i     (4'd10),
      .req_tag_i     (1'b0),
      .rsp_valid_o   (div_rsp_valid),
      .rsp_ready_i   (1'b1),
      .rsp_quo_o     (div_quo),
      .rsp_rem_o     (div_rem),
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (div_tag)
  );

  // Expected phase -frac(G/10)
  assign phase = 32'd0 - div_quo;

  assign token_we_o    = (state_q == TokenWait) && div_rsp_valid;
  assign token_waddr_o = slot_q;
  assign token_wdata_o = {g_q, ts_q, seq_q, parity_q, start_q, late_q, phase};
  assign phase_we_o    = token_we_o;
  assign phase_waddr_o = slot_q;
  assign phase_wdata_o = {ts_q, phase};

  // Unused divider outputs
  logic unused_div;
  assign unused_div = ^{div_rem, div_zero, div_overflow, div_tag};

`ifndef SYNTHESIS
  token_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid_i |-> state_q == TokenIdle)
  else $error("bg_track_token: token while one is in progress");
  token_no_div_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   div_rsp_valid |-> !div_zero && !div_overflow)
  else $error("bg_track_token: divider error");
`endif

endmodule

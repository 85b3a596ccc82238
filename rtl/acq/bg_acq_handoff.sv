// Handoff projection. A command is checked against the frozen peak table at once; an accepted one
// takes the distance D from the peak's first start to now plus the lead and asks the divider for
// the remainder R of D over the fold interval 2 x GRI, both in 2^-32 samples. The projected start
// is then now + lead - R, plus one fold interval when R is not zero, so no multiply is needed.
// Sample indices wrap at 2^64 and an origin may lie before sample 0, so D is a signed difference
// modulo 2^64, and a D that is not positive answers the first start itself.
module bg_acq_handoff #(
    parameter type hreq_t = bg_pkg::bg_handoff_req_t,
    parameter type hrsp_t = bg_pkg::bg_handoff_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,
    input logic [bg_pkg::BG_SAMPLE_W-1:0] now_i,
    // Frozen table
    input logic done_i,
    input logic [bg_acq_pkg::ACQ_PASS_W-1:0] pass_i,
    input bg_pkg::bg_acq_peak_t [bg_pkg::BG_PEAKS-1:0] peaks_i,
    input logic [bg_pkg::BG_SAMPLE_W-1:0] origin_i,
    input logic [bg_acq_pkg::ACQ_GRI_W-1:0] gri_i,
    input logic [bg_pkg::BG_FRAC_W-1:0] gri_frac_i,
    input logic [bg_acq_pkg::ACQ_CODES-1:0][bg_acq_pkg::ACQ_CODE_W-1:0] codes_i,
    // Command and answer
    input logic hreq_valid_i,
    output logic hreq_ready_o,
    input hreq_t hreq_i,
    output logic hrsp_valid_o,
    input logic hrsp_ready_i,
    output hrsp_t hrsp_o
);

  import bg_pkg::*;

  localparam int unsigned DenW = 57;
  localparam int unsigned QuoW = 56;

  typedef enum logic [1:0] {
    IDLE,
    DIVIDE,
    ANSWER
  } state_e;

  state_e                                                        state_q;
  hrsp_t                                                         rsp_q;
  logic   [          BG_SAMPLE_W-1:0]                            target_q;
  logic   [                 DenW-1:0]                            den_q;
  logic                                                          div_req_q;
  logic                                                          accept;
  logic                                                          peak_valid;
  logic                                                          peak_set;
  logic   [bg_pkg::BG_FOLD_IDX_W-1:0]                            peak_offset;
  logic   [             BG_PEAKS-1:0]                            valid_bits;
  logic   [             BG_PEAKS-1:0]                            set_bits;
  logic   [             BG_PEAKS-1:0][bg_pkg::BG_FOLD_IDX_W-1:0] offsets;
  logic                                                          ok;
  logic   [          BG_SAMPLE_W-1:0]                            target;
  logic   [          BG_SAMPLE_W-1:0]                            first_start;
  logic   [          BG_SAMPLE_W-1:0]                            distance;
  logic                                                          ahead;

  assign accept = hreq_valid_i && hreq_ready_o;
  assign hreq_ready_o = alive_i && state_q == IDLE;
  // The energies are not needed here
  for (genvar i = 0; i < BG_PEAKS; i++) begin : g_peak
    assign valid_bits[i] = peaks_i[i].valid;
    assign set_bits[i] = peaks_i[i].code_set;
    assign offsets[i] = peaks_i[i].offset;
  end

  assign peak_valid = valid_bits[hreq_i.peak];
  assign peak_set = set_bits[hreq_i.peak];
  assign peak_offset = offsets[hreq_i.peak];
  assign ok = done_i && hreq_i.pass == pass_i && peak_valid;
  assign target = now_i + 64'(hreq_i.lead);
  assign first_start = origin_i + {42'd0, peak_offset, 4'd0};
  assign distance = target - first_start;
  assign ahead = !distance[BG_SAMPLE_W-1] && distance != '0;

  // Divider for the remainder
  logic            div_ready;
  logic            div_valid;
  logic [QuoW-1:0] div_quo;
  logic [DenW-1:0] div_rem;
  logic            div_zero;
  logic            div_overflow;
  logic            unused_div;
  logic            unused_tag;

  assign unused_div = (^div_quo) ^ div_zero ^ div_overflow ^ unused_tag;

  bg_div #(
      .NUM_W (64),
      .DEN_W (DenW),
      .QUO_W (QuoW),
      .FRAC_W(32),
      .TAG_T (logic)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (div_req_q),
      .req_ready_o   (div_ready),
      .req_num_i     (target_q - rsp_q.start.n),
      .req_den_i     (den_q),
      .req_tag_i     (1'b0),
      .rsp_valid_o   (div_valid),
      .rsp_ready_i   (1'b1),
      .rsp_quo_o     (div_quo),
      .rsp_rem_o     (div_rem),
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (unused_tag)
  );

  logic [95:0] start_q32;
  assign start_q32 = {target_q, 32'd0} - 96'(div_rem) + ((div_rem != '0) ? 96'(den_q) : 96'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= IDLE;
      rsp_q     <= '0;
      target_q  <= '0;
      den_q     <= '0;
      div_req_q <= 1'b0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (accept) begin
            rsp_q            <= '0;
            rsp_q.slot       <= hreq_i.slot;
            rsp_q.ok         <= ok;
            rsp_q.start.n    <= first_start;
            rsp_q.start.frac <= '0;
            rsp_q.code_a     <= peak_set ? codes_i[2] : codes_i[0];
            rsp_q.code_b     <= peak_set ? codes_i[3] : codes_i[1];
            target_q         <= target;
            den_q            <= {gri_i, gri_frac_i, 1'b0};
            if (!ok) begin
              rsp_q.start  <= '0;
              rsp_q.code_a <= '0;
              rsp_q.code_b <= '0;
              state_q      <= ANSWER;
            end else if (!ahead) begin
              state_q <= ANSWER;
            end else begin
              div_req_q <= 1'b1;
              state_q   <= DIVIDE;
            end
          end
        end
        DIVIDE: begin
          if (div_req_q && div_ready) begin
            div_req_q <= 1'b0;
          end
          if (div_valid) begin
            rsp_q.start.n    <= start_q32[95:32];
            rsp_q.start.frac <= start_q32[31:0];
            state_q          <= ANSWER;
          end
        end
        ANSWER: begin
          if (hrsp_ready_i) begin
            state_q <= IDLE;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  assign hrsp_valid_o = state_q == ANSWER;
  assign hrsp_o = rsp_q;

`ifndef SYNTHESIS
  logic [BG_SAMPLE_W-1:0] start_late;
  assign start_late = start_q32[95:32] - target_q;

  // Assertions
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hrsp_valid_o && !hrsp_ready_i |=> hrsp_valid_o && $stable(
      hrsp_o
  ))
  else $error("bg_acq_handoff: answer changed while waiting");
  a_div_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_valid |-> !div_zero && !div_overflow)
  else $error("bg_acq_handoff: divider out of range");
  a_start_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DIVIDE && div_valid |-> !start_late[BG_SAMPLE_W-1]
      && start_late <= BG_SAMPLE_W'(den_q[DenW-1:32]))
  else $error("bg_acq_handoff: start not within one fold interval after now plus the lead");
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !hreq_ready_o && !hrsp_valid_o)
  else $error("bg_acq_handoff: handshake during reset");
`endif

endmodule

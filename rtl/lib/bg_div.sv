// Iterative restoring divider for unsigned operands, one quotient bit per cycle. The numerator
// is extended by FRAC_W zero bits, so the quotient carries FRAC_W fraction bits. The dividend
// bits above the QUO_W quotient bits are compared with the denominator at the request: when they
// are not below it the quotient does not fit, and the result saturates with the overflow flag.
module bg_div #(
    parameter int unsigned NUM_W  = 32,
    parameter int unsigned DEN_W  = 32,
    parameter int unsigned QUO_W  = 32,
    parameter int unsigned FRAC_W = 0,
    parameter type         TAG_T  = logic
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  logic [NUM_W-1:0] req_num_i,
    input  logic [DEN_W-1:0] req_den_i,
    input  TAG_T             req_tag_i,
    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output logic [QUO_W-1:0] rsp_quo_o,
    output logic [DEN_W-1:0] rsp_rem_o,
    output logic             rsp_div_zero_o,
    output logic             rsp_overflow_o,
    output TAG_T             rsp_tag_o
);

  localparam int unsigned DividendW = NUM_W + FRAC_W;
  localparam int unsigned ExtW = (DividendW > QUO_W) ? DividendW : QUO_W;
  localparam int unsigned HighW = ExtW - QUO_W;
  localparam int unsigned StepW = $clog2(QUO_W);

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DONE
  } state_e;

  state_e             state_q;
  logic   [StepW-1:0] step_q;
  logic               div_zero_q;
  logic               overflow_q;
  logic   [DEN_W-1:0] den_q;
  logic   [DEN_W-1:0] rem_q;
  logic   [QUO_W-1:0] shift_q;
  TAG_T               tag_q;

  logic               accept;
  logic               move;
  logic               rsp_valid_q;

  // Dividend split into the starting remainder and the bits shifted in
  logic   [ ExtW-1:0] dividend;
  logic   [DEN_W-1:0] rem_in;
  logic               overflow_in;

  always_comb begin
    dividend = '0;
    dividend[FRAC_W+:NUM_W] = req_num_i;
  end

  if (HighW > 0) begin : g_high
    localparam int unsigned CmpW = (HighW > DEN_W) ? HighW : DEN_W;
    logic [CmpW-1:0] high;
    logic [CmpW-1:0] den;

    always_comb begin
      high = '0;
      den = '0;
      high[HighW-1:0] = dividend[ExtW-1:QUO_W];
      den[DEN_W-1:0] = req_den_i;
    end

    assign overflow_in = high >= den;
    assign rem_in = high[DEN_W-1:0];
  end else begin : g_no_high
    assign overflow_in = 1'b0;
    assign rem_in = '0;
  end

  // Restoring step
  logic [DEN_W:0] trial;
  logic [DEN_W+1:0] diff;
  logic fits;

  assign trial = {rem_q, shift_q[QUO_W-1]};
  assign diff = {1'b0, trial} - {2'b0, den_q};
  assign fits = !diff[DEN_W+1];

  // Engine control
  assign req_ready_o = state_q == IDLE || (state_q == DONE && !rsp_valid_q);
  assign accept = req_valid_i && req_ready_o;
  assign move = state_q == DONE && (!rsp_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= IDLE;
      step_q     <= '0;
      div_zero_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (accept) begin
        state_q    <= RUN;
        step_q     <= '0;
        div_zero_q <= req_den_i == '0;
        overflow_q <= overflow_in;
      end else if (state_q == RUN) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(QUO_W - 1)) begin
          state_q <= DONE;
        end
      end else if (move) begin
        state_q <= IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      den_q   <= req_den_i;
      rem_q   <= rem_in;
      shift_q <= dividend[QUO_W-1:0];
      tag_q   <= req_tag_i;
    end else if (state_q == RUN) begin
      rem_q   <= fits ? diff[DEN_W-1:0] : trial[DEN_W-1:0];
      shift_q <= {shift_q[QUO_W-2:0], fits};
    end
  end

  // Output register, saturated on a zero denominator or an overflow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (move) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      rsp_quo_o      <= (div_zero_q || overflow_q) ? '1 : shift_q;
      rsp_rem_o      <= (div_zero_q || overflow_q) ? '0 : rem_q;
      rsp_div_zero_o <= div_zero_q;
      rsp_overflow_o <= overflow_q && !div_zero_q;
      rsp_tag_o      <= tag_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;

`ifndef SYNTHESIS
  initial begin
    a_widths :
    assert (QUO_W >= 2 && DEN_W >= 1 && NUM_W >= 1)
    else $error("bg_div: QUO_W needs 2 bits, NUM_W and DEN_W 1");
  end

  logic req_stall;
  logic rsp_stall;
  assign req_stall = req_valid_i && !req_ready_o;
  assign rsp_stall = rsp_valid_o && !rsp_ready_i;

  // Request held while stalled
  a_req_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> req_valid_i)
  else $error("bg_div: request withdrawn while stalled");
  a_req_num_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_num_i))
  else $error("bg_div: req_num_i changed while stalled");
  a_req_den_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_den_i))
  else $error("bg_div: req_den_i changed while stalled");
  a_req_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_tag_i))
  else $error("bg_div: req_tag_i changed while stalled");

  // Response held while stalled
  a_rsp_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> rsp_valid_o)
  else $error("bg_div: response withdrawn while stalled");
  a_rsp_quo_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_quo_o))
  else $error("bg_div: rsp_quo_o changed while stalled");
  a_rsp_rem_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_rem_o))
  else $error("bg_div: rsp_rem_o changed while stalled");
  a_rsp_div_zero_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_div_zero_o))
  else $error("bg_div: rsp_div_zero_o changed while stalled");
  a_rsp_overflow_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_overflow_o))
  else $error("bg_div: rsp_overflow_o changed while stalled");
  a_rsp_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_tag_o))
  else $error("bg_div: rsp_tag_o changed while stalled");

  // Remainder below the denominator on every valid division
  a_rem_below_den :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == DONE && !div_zero_q && !overflow_q |-> rem_q < den_q)
  else $error("bg_div: remainder not below the denominator");

  // Every request finishes its steps a fixed number of cycles after it is accepted
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ##(QUO_W+1) state_q == DONE)
  else $error("bg_div: request not done QUO_W+1 cycles after it was accepted");

  // No valid during reset
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !rsp_valid_o && !req_valid_i)
  else $error("bg_div: valid during reset");
`endif

endmodule

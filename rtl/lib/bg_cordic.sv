// Iterative CORDIC with one shift-add micro-rotation per cycle, in vectoring mode (angle and
// magnitude of a vector) or rotation mode (a vector turned by an angle). A request is first
// turned by half a turn where needed, so that vectoring starts in the right half-plane and
// rotation with a residual angle within a quarter turn. After ITER steps the result is rounded
// into an output register, which frees the engine for the next request.
module bg_cordic #(
    parameter int unsigned IN_W        = 16,
    parameter int unsigned ANGLE_W     = 16,
    parameter int unsigned ITER        = 16,
    parameter int unsigned GUARD       = 2,
    parameter int unsigned ANGLE_GUARD = 4,
    parameter type         TAG_T       = logic
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  logic                      req_rotate_i,
    input  logic signed [   IN_W-1:0] req_x_i,
    input  logic signed [   IN_W-1:0] req_y_i,
    input  logic        [ANGLE_W-1:0] req_angle_i,
    input  TAG_T                      req_tag_i,
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output logic signed [   IN_W+1:0] rsp_x_o,
    output logic signed [   IN_W+1:0] rsp_y_o,
    output logic        [ANGLE_W-1:0] rsp_angle_o,
    output logic                      rsp_zero_o,
    output TAG_T                      rsp_tag_o
);

  import bg_cordic_atan_pkg::*;

  localparam int unsigned XyW = IN_W + 2 + GUARD;
  localparam int unsigned OutW = IN_W + 2;
  localparam int unsigned ZW = ANGLE_W + ANGLE_GUARD;
  localparam int unsigned StepW = $clog2(ITER);

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DONE
  } state_e;

  state_e                  state_q;
  logic        [StepW-1:0] step_q;
  logic                    rotate_q;
  logic                    zero_q;
  logic signed [  XyW-1:0] x_q;
  logic signed [  XyW-1:0] y_q;
  logic        [   ZW-1:0] z_q;
  TAG_T                    tag_q;

  logic                    accept;
  logic                    move;
  logic                    rsp_valid_q;

  // Angle table, atan(2^-i) in turns rounded half up to ZW fraction bits
  logic        [   ZW-1:0] atan_rom    [2**StepW];

  for (genvar i = 0; i < ITER; i++) begin : g_atan
    localparam logic [ATAN_FRAC_W:0] Half = (ATAN_FRAC_W + 1)'(1) << (ATAN_FRAC_W - ZW - 1);
    localparam logic [ATAN_FRAC_W:0] Sum = {1'b0, atan_turns(i)} + Half;
    assign atan_rom[i] = ZW'(Sum >> (ATAN_FRAC_W - ZW));
  end

  for (genvar i = ITER; i < 2 ** StepW; i++) begin : g_atan_unused
    assign atan_rom[i] = '0;
  end

  // Half-turn pre-rotation
  logic                  flip;
  logic signed [XyW-1:0] x_in;
  logic signed [XyW-1:0] y_in;
  logic        [ ZW-1:0] z_in;

  assign flip = req_rotate_i ? req_angle_i[ANGLE_W-1] ^ req_angle_i[ANGLE_W-2] : req_x_i[IN_W-1];
  assign x_in = XyW'(req_x_i) <<< GUARD;
  assign y_in = XyW'(req_y_i) <<< GUARD;
  assign z_in = req_rotate_i ? {req_angle_i, ANGLE_GUARD'(0)} ^ {flip, (ZW - 1)'(0)} :
      {flip, (ZW - 1)'(0)};

  // Micro-rotation: counter-clockwise subtracts the step angle from z
  logic                  ccw;
  logic signed [XyW-1:0] x_shift;
  logic signed [XyW-1:0] y_shift;
  logic signed [XyW-1:0] x_next;
  logic signed [XyW-1:0] y_next;
  logic        [ ZW-1:0] z_next;

  assign ccw = rotate_q ? !z_q[ZW-1] : y_q[XyW-1];
  assign x_shift = x_q >>> step_q;
  assign y_shift = y_q >>> step_q;
  assign x_next = ccw ? x_q - y_shift : x_q + y_shift;
  assign y_next = ccw ? y_q + x_shift : y_q - x_shift;
  assign z_next = ccw ? z_q - atan_rom[step_q] : z_q + atan_rom[step_q];

  // Engine control
  assign req_ready_o = state_q == IDLE || (state_q == DONE && !rsp_valid_q);
  assign accept = req_valid_i && req_ready_o;
  assign move = state_q == DONE && (!rsp_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= IDLE;
      step_q   <= '0;
      rotate_q <= 1'b0;
      zero_q   <= 1'b0;
    end else begin
      if (accept) begin
        state_q  <= RUN;
        step_q   <= '0;
        rotate_q <= req_rotate_i;
        zero_q   <= req_x_i == '0 && req_y_i == '0;
      end else if (state_q == RUN) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(ITER - 1)) begin
          state_q <= DONE;
        end
      end else if (move) begin
        state_q <= IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      x_q   <= flip ? -x_in : x_in;
      y_q   <= flip ? -y_in : y_in;
      z_q   <= z_in;
      tag_q <= req_tag_i;
    end else if (state_q == RUN) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
    end
  end

  // Rounding half up into the output register
  localparam logic signed [XyW-1:0] XyHalf = XyW'(1) <<< (GUARD - 1);
  localparam logic [ZW-1:0] ZHalf = ZW'(1) << (ANGLE_GUARD - 1);

  logic signed [   OutW-1:0] x_round;
  logic signed [   OutW-1:0] y_round;
  logic        [ANGLE_W-1:0] z_round;

  assign x_round = OutW'((x_q + XyHalf) >>> GUARD);
  assign y_round = OutW'((y_q + XyHalf) >>> GUARD);
  assign z_round = ANGLE_W'((z_q + ZHalf) >> ANGLE_GUARD);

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
      rsp_x_o     <= x_round;
      rsp_y_o     <= y_round;
      rsp_angle_o <= (zero_q && !rotate_q) ? '0 : z_round;
      rsp_zero_o  <= zero_q;
      rsp_tag_o   <= tag_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;

`ifndef SYNTHESIS
  initial begin
    a_widths :
    assert (IN_W >= 2 && ANGLE_W >= 2 && GUARD >= 1 && ANGLE_GUARD >= 1)
    else $error("bg_cordic: IN_W and ANGLE_W need 2 bits, GUARD and ANGLE_GUARD 1");
    a_iterations :
    assert (ITER >= 2 && ITER <= ATAN_LEN && ZW < ATAN_FRAC_W)
    else $error("bg_cordic: ITER or ANGLE_W + ANGLE_GUARD beyond the atan table");
  end

  logic req_stall;
  logic rsp_stall;
  assign req_stall = req_valid_i && !req_ready_o;
  assign rsp_stall = rsp_valid_o && !rsp_ready_i;

  // Request held while stalled
  a_req_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> req_valid_i)
  else $error("bg_cordic: request withdrawn while stalled");
  a_req_rotate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_rotate_i))
  else $error("bg_cordic: req_rotate_i changed while stalled");
  a_req_x_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_x_i))
  else $error("bg_cordic: req_x_i changed while stalled");
  a_req_y_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_y_i))
  else $error("bg_cordic: req_y_i changed while stalled");
  a_req_angle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_angle_i))
  else $error("bg_cordic: req_angle_i changed while stalled");
  a_req_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(req_tag_i))
  else $error("bg_cordic: req_tag_i changed while stalled");

  // Response held while stalled
  a_rsp_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> rsp_valid_o)
  else $error("bg_cordic: response withdrawn while stalled");
  a_rsp_x_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_x_o))
  else $error("bg_cordic: rsp_x_o changed while stalled");
  a_rsp_y_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_y_o))
  else $error("bg_cordic: rsp_y_o changed while stalled");
  a_rsp_angle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_angle_o))
  else $error("bg_cordic: rsp_angle_o changed while stalled");
  a_rsp_zero_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_zero_o))
  else $error("bg_cordic: rsp_zero_o changed while stalled");
  a_rsp_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_tag_o))
  else $error("bg_cordic: rsp_tag_o changed while stalled");

  // Every request finishes its steps a fixed number of cycles after it is accepted
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ##(ITER+1) state_q == DONE)
  else $error("bg_cordic: request not done ITER+1 cycles after it was accepted");

  // No valid during reset
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !rsp_valid_o && !req_valid_i)
  else $error("bg_cordic: valid during reset");
`endif

endmodule

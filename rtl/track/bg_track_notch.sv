// Notch rotation of both loops. One rotation CORDIC turns each loop's notch phase delay into a
// unit phasor in turn. Both loops work from one snapshot of the delay report, and the snapshot and
// its two phasors are published together, so a user that latches them gets a consistent set. The
// angle is the delay over ten samples per carrier cycle, taken as a product with 2^26/10.
module bg_track_notch #(
    parameter type notch_t = bg_pkg::bg_notch_dly_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  notch_t             notch_i,
    output notch_t             notch_o,
    output logic signed [15:0] rot_re_o[2],
    output logic signed [15:0] rot_im_o[2]
);

  localparam int unsigned AngleW = 16;
  localparam logic [22:0] TenthQ26 = 23'd6710886;
  localparam logic signed [15:0] UnitX = 16'sd19897;
  localparam logic signed [17:0] RotMax = 18'sd32767;

  typedef enum logic [1:0] {
    NotchIdle,
    NotchProd,
    NotchSum,
    NotchWait
  } notch_state_e;

  notch_state_e              state_q;
  notch_t                    snap_q;
  logic signed  [      15:0] first_re_q;
  logic signed  [      15:0] first_im_q;
  logic                      rsp_pending_q;
  logic                      loop_q;
  logic signed  [      31:0] delay_q;
  logic signed  [      39:0] part_lo_q;
  logic signed  [      38:0] part_hi_q;
  logic         [AngleW-1:0] angle_q;
  logic                      req_valid;
  logic                      req_ready;
  logic                      rsp_valid;
  logic signed  [      17:0] rsp_x;
  logic signed  [      17:0] rsp_y;
  logic         [AngleW-1:0] rsp_angle;
  logic                      rsp_zero;
  logic                      rsp_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // the angle is taken modulo one turn
  logic signed  [      47:0] angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [15:0] clamp16(logic signed [17:0] value);
    if (value > RotMax) return 16'sd32767;
    if (value < -RotMax) return -16'sd32767;
    return value[15:0];
  endfunction

  // Angle in 2^-16 turns
  assign angle_sum = (48'(part_hi_q) <<< 16) + 48'(part_lo_q) + 48'sd33554432;

  // Published set: the snapshot with both phasors, updated after loop 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= NotchIdle;
      loop_q  <= 1'b0;
      notch_o <= '0;
      for (int l = 0; l < 2; l++) begin
        rot_re_o[l] <= 16'sd32767;
        rot_im_o[l] <= 16'sd0;
      end
    end else begin
      case (state_q)
        NotchIdle: state_q <= NotchProd;
        NotchProd: state_q <= NotchSum;
        NotchSum:  state_q <= NotchWait;
        NotchWait: begin
          if (rsp_valid) begin
            if (loop_q) begin
              notch_o     <= snap_q;
              rot_re_o[0] <= first_re_q;
              rot_im_o[0] <= first_im_q;
              rot_re_o[1] <= clamp16(rsp_x);
              rot_im_o[1] <= clamp16(rsp_y);
            end
            loop_q  <= ~loop_q;
            state_q <= NotchIdle;
          end
        end
        default:   state_q <= NotchIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == NotchIdle) begin
      if (!loop_q) begin
        snap_q <= notch_i;
      end
      delay_q <= loop_q ? snap_q.phase_delay1 : notch_i.phase_delay0;
    end
    if (state_q == NotchWait && rsp_valid && !loop_q) begin
      first_re_q <= clamp16(rsp_x);
      first_im_q <= clamp16(rsp_y);
    end
    if (state_q == NotchProd) begin
      part_lo_q <= $signed({1'b0, delay_q[15:0]}) * $signed({1'b0, TenthQ26});
      part_hi_q <= $signed(delay_q[31:16]) * $signed({1'b0, TenthQ26});
    end
    if (state_q == NotchSum) begin
      angle_q <= angle_sum[41:26];
    end
  end

  assign req_valid = (state_q == NotchWait) && !rsp_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pending_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      rsp_pending_q <= 1'b1;
    end else if (rsp_valid) begin
      rsp_pending_q <= 1'b0;
    end
  end

  bg_cordic #(
      .IN_W(16),
      .ANGLE_W(AngleW),
      .ITER(16),
      .TAG_T(logic)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_rotate_i(1'b1),
      .req_x_i     (UnitX),
      .req_y_i     (16'sd0),
      .req_angle_i (angle_q),
      .req_tag_i   (loop_q),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (1'b1),
      .rsp_x_o     (rsp_x),
      .rsp_y_o     (rsp_y),
      .rsp_angle_o (rsp_angle),
      .rsp_zero_o  (rsp_zero),
      .rsp_tag_o   (rsp_tag)
  );

  // Unused CORDIC outputs
  logic unused_rsp;
  assign unused_rsp = ^{rsp_angle, rsp_zero, rsp_tag};

`ifndef SYNTHESIS
  notch_rsp_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> rsp_pending_q);
`endif

endmodule

// Notch rotation of every channel. One rotation CORDIC turns each channel's notch phase delay
// plus the front end's DC removal delay into a unit phasor, over and over, from one snapshot of the
// delay report. We keep the current and the previous report with their phasors, and a snapshot of
// a new report pushes the current set down. A group's first window takes the newest report of a
// sample before its start plus 160 samples, which is always one of the two, so the choice does not
// depend on when the window arrives.
module bg_track_notch #(
    parameter type notch_t = bg_pkg::bg_notch_dly_t,
    parameter int unsigned CHANS = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  notch_t                                notch_i,
    input  logic        [bg_pkg::BG_SAMPLE_W-1:0] notch_n_i,
    input  logic        [                    3:0] dc_shift_i,
    input  logic        [   bg_pkg::BG_IDX_W-1:0] m0_i,
    output notch_t                                notch_o,
    output logic signed [                   15:0] rot_re_o  [CHANS],
    output logic signed [                   15:0] rot_im_o  [CHANS]
);

  import bg_track_pkg::dc_delay;

  localparam int unsigned AngleW = 16;
  localparam int unsigned DelayW = 33;
  localparam int unsigned IndexW = bg_pkg::BG_IDX_W + 2;
  localparam logic [IndexW-1:0] Lead = IndexW'(159);
  localparam logic [22:0] TenthQ26 = 23'd6710886;
  localparam logic signed [15:0] UnitX = 16'sd19897;
  localparam logic signed [17:0] RotMax = 18'sd32767;

  typedef enum logic [1:0] {
    NotchIdle,
    NotchProd,
    NotchSum,
    NotchWait
  } notch_state_e;

  // One report with its phasors
  typedef struct packed {
    notch_t                 report;
    logic [CHANS-1:0][15:0] rot_re;
    logic [CHANS-1:0][15:0] rot_im;
  } set_t;

  localparam int unsigned ChanW = 2;
  localparam logic [ChanW-1:0] LastChan = ChanW'(CHANS - 1);

  notch_state_e              state_q;
  notch_t                    snap_q;
  logic                      snap_known_q;
  logic         [IndexW-1:0] snap_base_q;
  logic signed  [      17:0] snap_dc_q;
  set_t                      cur_q;
  set_t                      prev_q;
  logic                      cur_known_q;
  logic         [IndexW-1:0] cur_base_q;
  set_t                      fresh;
  logic signed  [      15:0] done_re_q     [CHANS];
  logic signed  [      15:0] done_im_q     [CHANS];
  logic                      rsp_pending_q;
  logic         [ ChanW-1:0] chan_q;
  logic signed  [DelayW-1:0] delay_q;
  logic signed  [      39:0] part_lo_q;
  logic signed  [      40:0] part_hi_q;
  logic         [AngleW-1:0] angle_q;
  logic                      req_valid;
  logic                      req_ready;
  logic                      rsp_valid;
  logic signed  [      17:0] rsp_x;
  logic signed  [      17:0] rsp_y;
  logic         [AngleW-1:0] rsp_angle;
  logic                      rsp_zero;
  logic         [ ChanW-1:0] rsp_tag;
  logic signed  [      17:0] dc_now;
  logic         [IndexW-1:0] start_diff;
  logic                      take_cur;
  /* verilator lint_off UNUSEDSIGNAL */  // the angle is taken modulo one turn
  logic signed  [      47:0] angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [15:0] clamp16(logic signed [17:0] value);
    if (value > RotMax) return 16'sd32767;
    if (value < -RotMax) return -16'sd32767;
    return value[15:0];
  endfunction

  function automatic set_t reset_set();
    set_t set;
    set = '0;
    for (int c = 0; c < CHANS; c++) begin
      set.rot_re[c] = 16'sd32767;
    end
    return set;
  endfunction

  // Angle in 2^-16 turns
  assign angle_sum = (48'(part_hi_q) <<< 16) + 48'(part_lo_q) + 48'sd33554432;
  assign dc_now = dc_delay(dc_shift_i);

  // Set of the snapshot once the last channel is done
  always_comb begin
    fresh        = '0;
    fresh.report = snap_q;
    for (int c = 0; c < CHANS - 1; c++) begin
      fresh.rot_re[c] = done_re_q[c];
      fresh.rot_im[c] = done_im_q[c];
    end
    fresh.rot_re[CHANS-1] = clamp16(rsp_x);
    fresh.rot_im[CHANS-1] = clamp16(rsp_y);
  end

  // Published sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= NotchIdle;
      chan_q      <= '0;
      cur_q       <= reset_set();
      prev_q      <= reset_set();
      cur_known_q <= 1'b0;
      cur_base_q  <= '0 - Lead;
    end else begin
      case (state_q)
        NotchIdle: state_q <= NotchProd;
        NotchProd: state_q <= NotchSum;
        NotchSum:  state_q <= NotchWait;
        NotchWait: begin
          if (rsp_valid) begin
            if (chan_q == LastChan) begin
              cur_q       <= fresh;
              cur_known_q <= snap_known_q;
              cur_base_q  <= snap_base_q;
              if (snap_known_q != cur_known_q || snap_base_q != cur_base_q) begin
                prev_q <= cur_q;
              end
            end
            chan_q  <= (chan_q == LastChan) ? '0 : chan_q + 1'b1;
            state_q <= NotchIdle;
          end
        end
        default:   state_q <= NotchIdle;
      endcase
    end
  end

  // Snapshot and angle of each channel; the E channel's delays are left out of a build without it
  notch_t report_in;

  always_comb begin
    report_in = notch_i;
    if (CHANS < 3) begin
      report_in.phase_delay2 = '0;
      report_in.group_delay2 = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == NotchIdle) begin
      if (chan_q == '0) begin
        snap_q       <= report_in;
        snap_known_q <= notch_n_i != '0;
        // the report's index minus 159: a window start m0 takes the set when 4 m0 - base >= 0
        snap_base_q  <= notch_n_i[IndexW-1:0] - Lead;
        snap_dc_q    <= dc_now;
        delay_q      <= DelayW'(notch_i.phase_delay0) + DelayW'(dc_now);
      end else if (chan_q == ChanW'(1)) begin
        delay_q <= DelayW'(snap_q.phase_delay1) + DelayW'(snap_dc_q);
      end else begin
        delay_q <= DelayW'(snap_q.phase_delay2) + DelayW'(snap_dc_q);
      end
    end
    for (int c = 0; c < CHANS - 1; c++) begin
      if (state_q == NotchWait && rsp_valid && chan_q == ChanW'(c)) begin
        done_re_q[c] <= clamp16(rsp_x);
        done_im_q[c] <= clamp16(rsp_y);
      end
    end
    if (state_q == NotchProd) begin
      part_lo_q <= $signed({1'b0, delay_q[15:0]}) * $signed({1'b0, TenthQ26});
      part_hi_q <= $signed(delay_q[DelayW-1:16]) * $signed({1'b0, TenthQ26});
    end
    if (state_q == NotchSum) begin
      angle_q <= angle_sum[41:26];
    end
  end

  // Choice for a window starting at m0: the current set unless its report came too late
  assign start_diff = {m0_i, 2'b00} - cur_base_q;
  assign take_cur   = !cur_known_q || !start_diff[IndexW-1];

  always_comb begin
    notch_o = take_cur ? cur_q.report : prev_q.report;
    for (int l = 0; l < CHANS; l++) begin
      rot_re_o[l] = take_cur ? cur_q.rot_re[l] : prev_q.rot_re[l];
      rot_im_o[l] = take_cur ? cur_q.rot_im[l] : prev_q.rot_im[l];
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
      .TAG_T(logic [ChanW-1:0])
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_rotate_i(1'b1),
      .req_x_i     (UnitX),
      .req_y_i     (16'sd0),
      .req_angle_i (angle_q),
      .req_tag_i   (chan_q),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (1'b1),
      .rsp_x_o     (rsp_x),
      .rsp_y_o     (rsp_y),
      .rsp_angle_o (rsp_angle),
      .rsp_zero_o  (rsp_zero),
      .rsp_tag_o   (rsp_tag)
  );

  // Unused CORDIC outputs and index bits above the compared range
  logic unused_rsp;
  assign unused_rsp = ^{rsp_angle, rsp_zero, rsp_tag, notch_n_i[bg_pkg::BG_SAMPLE_W-1:IndexW]};

`ifndef SYNTHESIS
  notch_rsp_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> rsp_pending_q)
  else $error("bg_track_notch: CORDIC result without a request");

  // The phasor of a result belongs to the channel in turn
  notch_rsp_of_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid |-> state_q == NotchWait && rsp_tag == chan_q)
  else $error("bg_track_notch: CORDIC result of another channel");

  // Reports come after samples with n mod 256 = 255
  notch_index_of_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      notch_n_i != '0 |-> notch_n_i[7:0] == 8'hFF)
  else $error("bg_track_notch: report index not at the end of a 256-sample period");
`endif

endmodule

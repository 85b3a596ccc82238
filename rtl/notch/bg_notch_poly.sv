// Value of 1 + b1 z^-1 + b2 z^-2 on the unit circle at one of the three report frequencies, in
// 2^-28. The four 32 x 31-bit products are built from 16 partial products on one 17 x 17-bit
// multiplier, one per cycle, so a request takes 18 cycles and the result waits in an output
// register until it is taken.
module bg_notch_poly #(
    parameter type TAG_T = logic
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  logic signed [31:0] req_b1_i,
    input  logic signed [31:0] req_b2_i,
    input  logic        [ 1:0] req_freq_i,
    input  TAG_T               req_tag_i,
    output logic               rsp_valid_o,
    input  logic               rsp_ready_i,
    output logic signed [31:0] rsp_re_o,
    output logic signed [31:0] rsp_im_o,
    output TAG_T               rsp_tag_o
);

  localparam int unsigned AccW = 64;
  localparam int unsigned Steps = 16;

  // cos(w), cos(2w), -sin(w), -sin(2w) in 2^-30 at 0.1 and 0.1 +- 2^-11 cycles per sample
  function automatic logic signed [31:0] trig(logic [1:0] freq, logic [1:0] term);
    case ({
      freq, term
    })
      4'b00_00: return 32'sd868675383;
      4'b00_01: return 32'sd331804471;
      4'b00_10: return -32'sd631129609;
      4'b00_11: return -32'sd1021189159;
      4'b01_00: return 32'sd866735017;
      4'b01_01: return 32'sd325532326;
      4'b01_10: return -32'sd633791697;
      4'b01_11: return -32'sd1023205849;
      4'b10_00: return 32'sd870607573;
      4'b10_01: return 32'sd338064124;
      4'b10_10: return -32'sd628461580;
      4'b10_11: return -32'sd1019134021;
      default:  return '0;
    endcase
  endfunction

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DRAIN
  } state_e;

  state_e state_q;
  logic [4:0] step_q;
  logic signed [31:0] b1_q;
  logic signed [31:0] b2_q;
  logic [1:0] freq_q;
  TAG_T tag_q;
  logic rsp_valid_q;

  assign req_ready_o = state_q == IDLE && !rsp_valid_q;

  // Partial product of this step: term in step[3:2], halves in step[1:0]
  logic [1:0] term;
  logic [1:0] part;
  logic signed [31:0] coef;
  logic signed [31:0] trig_value;
  logic signed [16:0] coef_half;
  logic signed [16:0] trig_half;

  assign term = step_q[3:2];
  assign part = step_q[1:0];
  assign coef = term[0] ? b2_q : b1_q;
  assign trig_value = trig(freq_q, term);
  assign coef_half = part[1] ? $signed({1'b0, coef[15:0]}) : $signed({coef[31], coef[31:16]});
  assign trig_half = part[0] ? $signed(
      {1'b0, trig_value[15:0]}
  ) : $signed(
      {trig_value[31], trig_value[31:16]}
  );

  // Multiply stage
  logic signed [33:0] prod_q;
  logic [5:0] prod_shift_q;
  logic prod_im_q;
  logic prod_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= state_q == RUN;
    end
  end

  always_ff @(posedge clk_i) begin
    prod_q       <= coef_half * trig_half;
    prod_shift_q <= (part == 2'd0) ? 6'd32 : (part == 2'd3) ? 6'd0 : 6'd16;
    prod_im_q    <= term[1];
  end

  // Accumulate stage
  logic signed [AccW-1:0] acc_re_q;
  logic signed [AccW-1:0] acc_im_q;
  logic signed [AccW-1:0] shifted;

  assign shifted = AccW'(prod_q) <<< prod_shift_q;

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (prod_valid_q) begin
      if (prod_im_q) begin
        acc_im_q <= acc_im_q + shifted;
      end else begin
        acc_re_q <= acc_re_q + shifted;
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (req_valid_i && req_ready_o) begin
            state_q <= RUN;
            step_q  <= '0;
          end
        end
        RUN: begin
          step_q <= step_q + 5'd1;
          if (step_q == 5'(Steps - 1)) begin
            state_q <= DRAIN;
          end
        end
        default: begin
          if (!prod_valid_q) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      b1_q   <= req_b1_i;
      b2_q   <= req_b2_i;
      freq_q <= req_freq_i;
      tag_q  <= req_tag_i;
    end
  end

  // Rounded result
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< 29;
  logic finish;
  logic signed [AccW-1:0] re_wide;
  logic signed [AccW-1:0] im_wide;

  assign finish  = state_q == DRAIN && !prod_valid_q;
  assign re_wide = ((acc_re_q + Half) >>> 30) + (AccW'(1) <<< 28);
  assign im_wide = (acc_im_q + Half) >>> 30;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (finish) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      rsp_re_o  <= re_wide[31:0];
      rsp_im_o  <= im_wide[31:0];
      rsp_tag_o <= tag_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;

  // Upper bits of the results, sign only by the range assertions
  logic unused;
  assign unused = ^{re_wide[AccW-1:32], im_wide[AccW-1:32]};

`ifndef SYNTHESIS
  // Results fit 32 bits
  a_re_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> re_wide == AccW'($signed(
      re_wide[31:0]
  )))
  else $error("notch report value out of range");
  a_im_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> im_wide == AccW'($signed(
      im_wide[31:0]
  )))
  else $error("notch report value out of range");

  // Response held while stalled
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_re_o
  ) && $stable(
      rsp_im_o
  ))
  else $error("notch report value changed while stalled");
`endif

endmodule

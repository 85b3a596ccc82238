// DC removal for each channel, one sample every two cycles.
// The output uses the estimate before the update; the accumulator update is split over two
// cycles (difference and shift, then the add), so the next sample is taken only after it.
module bg_fe_dc #(
    parameter  int unsigned CHANS  = 2,
    localparam int unsigned ShiftW = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    in_valid_i,
    output logic                                    in_ready_o,
    input  logic [ CHANS-1:0][bg_pkg::BG_ADC_W-1:0] in_i,
    input  logic [ShiftW-1:0]                       shift_i,
    output logic                                    out_valid_o,
    input  logic                                    out_ready_i,
    output logic [ CHANS-1:0][bg_pkg::BG_ADC_W-1:0] out_o
);

  import bg_pkg::*;

  localparam int unsigned Chans = CHANS;
  localparam int unsigned AccW = 32;
  localparam int unsigned DiffW = AccW + 1;
  localparam int unsigned WideW = BG_ADC_W + 2;
  localparam logic signed [WideW-1:0] SatMax = WideW'(32767);
  localparam logic signed [WideW-1:0] SatMin = -WideW'(32768);

  // Take and hold the input
  logic take;
  logic take_q;
  logic [Chans-1:0][BG_ADC_W-1:0] x_q;
  logic [3:0] shift_q;

  assign in_ready_o = !take_q && (!out_valid_o || out_ready_i);
  assign take = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q  <= 1'b0;
      x_q     <= '0;
      shift_q <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        x_q     <= in_i;
        shift_q <= shift_i;
      end
    end
  end

  // Output and accumulator step
  logic [Chans-1:0][AccW-1:0] acc_q;
  logic [Chans-1:0][DiffW-1:0] step_q;
  logic [Chans-1:0][BG_ADC_W-1:0] y_q;
  logic [Chans-1:0][WideW-1:0] y_wide;
  logic [Chans-1:0][DiffW-1:0] diff;
  logic [Chans-1:0][DiffW-1:0] diff_shifted;
  logic update_q;

  always_comb begin
    for (int l = 0; l < Chans; l++) begin
      // Rounding half up adds bit 15 of the accumulator to its upper half
      y_wide[l] = WideW'($signed(x_q[l])) - WideW'($signed(acc_q[l][AccW-1:16])) -
          WideW'({1'b0, acc_q[l][15]});
      diff[l] = {x_q[l][BG_ADC_W-1], x_q[l], 16'h0} - {acc_q[l][AccW-1], acc_q[l]};
      diff_shifted[l] = DiffW'($signed(diff[l]) >>> shift_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      step_q      <= '0;
      y_q         <= '0;
      update_q    <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      update_q <= take_q;
      if (take_q) begin
        step_q <= diff_shifted;
        for (int l = 0; l < Chans; l++) begin
          if ($signed(y_wide[l]) > SatMax) begin
            y_q[l] <= 16'h7FFF;
          end else if ($signed(y_wide[l]) < SatMin) begin
            y_q[l] <= 16'h8000;
          end else begin
            y_q[l] <= y_wide[l][BG_ADC_W-1:0];
          end
        end
      end
      if (update_q) begin
        for (int l = 0; l < Chans; l++) begin
          // The sum always fits in 32 bits, so the step's top bit can be dropped
          acc_q[l] <= acc_q[l] + step_q[l][AccW-1:0];
        end
      end
      if (take_q) begin
        out_valid_o <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_o <= 1'b0;
      end
    end
  end

  assign out_o = y_q;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("DC output changed while stalled");

  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_q |-> !out_valid_o || out_ready_i)
  else $error("DC output overwritten");

`endif

endmodule

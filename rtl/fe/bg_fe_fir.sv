// 27-tap symmetric FIR at 250 kHz with one shared multiplier for its channels (four for the loops,
// two for the E channel). A new CIC output is shifted into the delay lines, then 14 pre-added tap
// pairs per channel run through read, pre-add, multiply and accumulate stages; a last stage rounds
// and saturates each channel. The 250 kHz output leaves when the last channel is done, and every
// fourth output also leaves on the 62.5 kHz port.
module bg_fe_fir #(
    parameter  type         bb_t  = bg_pkg::bg_bb_t,
    parameter  int unsigned CHANS = 4,
    localparam int unsigned DataW = 20
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      in_valid_i,
    input  logic [bg_pkg::BG_SAMPLE_W-3:0]            in_m_i,
    input  logic [              CHANS-1:0][DataW-1:0] in_d_i,
    output logic                                      in_pop_o,
    output logic                                      bb_valid_o,
    output bb_t                                       bb_o,
    output logic                                      acq_valid_o,
    output bb_t                                       acq_o
);

  import bg_pkg::*;

  localparam int unsigned Chans = CHANS;
  localparam int unsigned ChanW = $clog2(Chans);
  localparam int unsigned Taps = 27;
  localparam int unsigned Half = 14;
  localparam int unsigned HalfW = 4;
  localparam int unsigned CoefSize = 1 << HalfW;
  localparam int unsigned PairW = DataW + 1;
  localparam int unsigned CoefW = 16;
  localparam int unsigned ProdW = PairW + CoefW;
  localparam int unsigned AccW = 38;
  localparam int unsigned BlockW = BG_SAMPLE_W - 2;
  localparam int unsigned OutW = 16;

  // Taps 0 to 13, padded to 16 entries with zeros; tap 26 - j equals tap j
  localparam logic [CoefSize-1:0][CoefW-1:0] Coef = {
    {(CoefSize - Half) {16'sd0}},
    16'sd6566,
    16'sd6068,
    16'sd4727,
    16'sd2958,
    16'sd1260,
    16'sd21,
    -16'sd601,
    -16'sd693,
    -16'sd485,
    -16'sd216,
    -16'sd30,
    16'sd40,
    16'sd37,
    16'sd15
  };

  // Delay lines and step counters
  logic [Chans-1:0][Taps-1:0][DataW-1:0] line_q;
  logic [BlockW-1:0] block_q;
  logic running_q;
  logic [ChanW-1:0] chan_q;
  logic [HalfW-1:0] tap_q;
  logic last_step;

  assign in_pop_o  = in_valid_i && !running_q;
  assign last_step = (chan_q == ChanW'(Chans - 1)) && (tap_q == HalfW'(Half - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q    <= '0;
      block_q   <= '0;
      running_q <= 1'b0;
      chan_q    <= '0;
      tap_q     <= '0;
    end else if (in_pop_o) begin
      for (int c = 0; c < Chans; c++) begin
        line_q[c] <= {line_q[c][Taps-2:0], in_d_i[c]};
      end
      block_q   <= in_m_i;
      running_q <= 1'b1;
      chan_q    <= '0;
      tap_q     <= '0;
    end else if (running_q) begin
      if (last_step) begin
        running_q <= 1'b0;
      end
      if (tap_q == HalfW'(Half - 1)) begin
        tap_q  <= '0;
        chan_q <= chan_q + 1'b1;
      end else begin
        tap_q <= tap_q + 1'b1;
      end
    end
  end

  // Read
  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  logic [ChanW-1:0] read_chan_q;
  logic [DataW-1:0] read_near_q;
  logic [DataW-1:0] read_far_q;
  logic [CoefW-1:0] read_coef_q;
  logic [BlockW-1:0] read_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_chan_q  <= '0;
      read_near_q  <= '0;
      read_far_q   <= '0;
      read_coef_q  <= '0;
      read_block_q <= '0;
    end else begin
      read_valid_q <= running_q;
      if (running_q) begin
        read_first_q <= tap_q == '0;
        read_last_q  <= tap_q == HalfW'(Half - 1);
        read_chan_q  <= chan_q;
        read_near_q  <= line_q[chan_q][tap_q];
        // The centre tap has no partner
        read_far_q   <= (tap_q == HalfW'(Half - 1)) ? '0 : line_q[chan_q][Taps-1-int'(tap_q)];
        read_coef_q  <= Coef[tap_q];
        read_block_q <= block_q;
      end
    end
  end

  // Pre-add
  logic pair_valid_q;
  logic pair_first_q;
  logic pair_last_q;
  logic [ChanW-1:0] pair_chan_q;
  logic [PairW-1:0] pair_q;
  logic [CoefW-1:0] pair_coef_q;
  logic [BlockW-1:0] pair_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
      pair_chan_q  <= '0;
      pair_q       <= '0;
      pair_coef_q  <= '0;
      pair_block_q <= '0;
    end else begin
      pair_valid_q <= read_valid_q;
      if (read_valid_q) begin
        pair_first_q <= read_first_q;
        pair_last_q  <= read_last_q;
        pair_chan_q  <= read_chan_q;
        pair_q       <= PairW'($signed(read_near_q)) + PairW'($signed(read_far_q));
        pair_coef_q  <= read_coef_q;
        pair_block_q <= read_block_q;
      end
    end
  end

  // Multiply
  logic mul_valid_q;
  logic mul_first_q;
  logic mul_last_q;
  logic [ChanW-1:0] mul_chan_q;
  logic [ProdW-1:0] mul_q;
  logic [BlockW-1:0] mul_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_first_q <= 1'b0;
      mul_last_q  <= 1'b0;
      mul_chan_q  <= '0;
      mul_q       <= '0;
      mul_block_q <= '0;
    end else begin
      mul_valid_q <= pair_valid_q;
      if (pair_valid_q) begin
        mul_first_q <= pair_first_q;
        mul_last_q  <= pair_last_q;
        mul_chan_q  <= pair_chan_q;
        mul_q       <= ProdW'($signed(pair_q) * $signed(pair_coef_q));
        mul_block_q <= pair_block_q;
      end
    end
  end

  // Accumulate
  logic [AccW-1:0] acc_q;
  logic [AccW-1:0] acc_sum;
  logic sum_valid_q;
  logic [ChanW-1:0] sum_chan_q;
  logic [AccW-1:0] sum_q;
  logic [BlockW-1:0] sum_block_q;

  assign acc_sum = (mul_first_q ? '0 : acc_q) + AccW'($signed(mul_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      sum_valid_q <= 1'b0;
      sum_chan_q  <= '0;
      sum_q       <= '0;
      sum_block_q <= '0;
    end else begin
      sum_valid_q <= mul_valid_q && mul_last_q;
      if (mul_valid_q) begin
        acc_q <= acc_sum;
        if (mul_last_q) begin
          sum_chan_q  <= mul_chan_q;
          sum_q       <= acc_sum;
          sum_block_q <= mul_block_q;
        end
      end
    end
  end

  // Round half up and saturate
  logic [AccW-1:0] sum_rounded;
  logic [AccW-18:0] sum_shifted;
  logic [OutW-1:0] sum_out;
  logic [Chans-2:0][OutW-1:0] chan_out_q;

  assign sum_rounded = sum_q + AccW'(1 << 16);
  assign sum_shifted = sum_rounded[AccW-1:17];

  logic unused_fraction;
  assign unused_fraction = ^sum_rounded[16:0];

  always_comb begin
    if (!sum_shifted[AccW-18] && (sum_shifted[AccW-19:OutW-1] != '0)) begin
      sum_out = 16'h7FFF;
    end else if (sum_shifted[AccW-18] && (sum_shifted[AccW-19:OutW-1] != '1)) begin
      sum_out = 16'h8000;
    end else begin
      sum_out = sum_shifted[OutW-1:0];
    end
  end

  logic out_valid_q;
  logic acq_valid_q;
  bb_t out_q;
  logic [Chans-1:0][OutW-1:0] result;
  bg_cplx16_t [1:0] pair_out;

  assign result = {sum_out, chan_out_q};

  always_comb begin
    pair_out = '0;
    for (int l = 0; l < Chans / 2; l++) begin
      pair_out[l] = '{re: result[2*l], im: result[2*l+1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_out_q  <= '0;
      out_valid_q <= 1'b0;
      acq_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= 1'b0;
      acq_valid_q <= 1'b0;
      if (sum_valid_q) begin
        if (sum_chan_q == ChanW'(Chans - 1)) begin
          out_valid_q <= 1'b1;
          acq_valid_q <= sum_block_q[1:0] == 2'd3;
          out_q.m     <= {2'b00, sum_block_q};
          out_q.loop0 <= pair_out[0];
          out_q.loop1 <= pair_out[1];
        end else begin
          chan_out_q[sum_chan_q] <= sum_out;
        end
      end
    end
  end

  assign bb_valid_o  = out_valid_q;
  assign bb_o        = out_q;
  assign acq_valid_o = acq_valid_q;

  always_comb begin
    acq_o   = out_q;
    acq_o.m = {2'b00, out_q.m[BG_SAMPLE_W-1:2]};
  end

`ifndef SYNTHESIS
  a_no_pop_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> !in_pop_o)
  else $error("FIR input taken while running");

  a_sum_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_q |=> !sum_valid_q)
  else $error("FIR channel results too close");
`endif

endmodule

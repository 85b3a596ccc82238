// 100 kHz mixer and CIC decimator by 4 for each real channel, one sample per cycle.
// Each real sample is multiplied by the ten-phase cosine and negated sine table, and the
// I and Q channels run through four pipelined integrators. Every sample that ends a block of four
// goes on through four combs and the rounding to the FIR's 20-bit input.
module bg_fe_mix #(
    parameter  int unsigned REALS  = 2,
    parameter  int unsigned CHANS  = 2 * REALS,
    localparam int unsigned FirInW = 20
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 in_valid_i,
    input  logic [bg_pkg::BG_SAMPLE_W-1:0]                       in_n_i,
    input  logic [ bg_pkg::BG_PHASE_W-1:0]                       in_phase_i,
    input  logic [              REALS-1:0][bg_pkg::BG_ADC_W-1:0] in_i,
    output logic                                                 out_valid_o,
    output logic [bg_pkg::BG_SAMPLE_W-3:0]                       out_m_o,
    output logic [              CHANS-1:0][          FirInW-1:0] out_d_o
);

  import bg_pkg::*;

  localparam int unsigned Chans = CHANS;
  localparam int unsigned CoefW = 16;
  localparam int unsigned ProdW = 32;
  localparam int unsigned MixW = 19;
  localparam int unsigned CicW = 27;
  localparam int unsigned Stages = 4;
  localparam int unsigned BlockW = BG_SAMPLE_W - 2;
  localparam int unsigned Phases = 10;
  localparam int unsigned TableSize = 1 << BG_PHASE_W;

  // Ten-phase table, round(32767 cos) and -round(32767 sin), padded to 16 entries with zeros
  localparam logic signed [TableSize-1:0][CoefW-1:0] CosTable = {
    {(TableSize - Phases) {16'sd0}},
    16'sd26509,
    16'sd10126,
    -16'sd10126,
    -16'sd26509,
    -16'sd32767,
    -16'sd26509,
    -16'sd10126,
    16'sd10126,
    16'sd26509,
    16'sd32767
  };
  localparam logic signed [TableSize-1:0][CoefW-1:0] NegSinTable = {
    {(TableSize - Phases) {16'sd0}},
    16'sd19260,
    16'sd31163,
    16'sd31163,
    16'sd19260,
    16'sd0,
    -16'sd19260,
    -16'sd31163,
    -16'sd31163,
    -16'sd19260,
    16'sd0
  };

  // Input register and table lookup
  logic in_q;
  logic [Chans-1:0][BG_ADC_W-1:0] data_q;
  logic [Chans-1:0][CoefW-1:0] coef_q;
  logic end_q;
  logic [BlockW-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q    <= 1'b0;
      data_q  <= '0;
      coef_q  <= '0;
      end_q   <= 1'b0;
      block_q <= '0;
    end else begin
      in_q <= in_valid_i;
      if (in_valid_i) begin
        for (int r = 0; r < REALS; r++) begin
          data_q[2*r]   <= in_i[r];
          data_q[2*r+1] <= in_i[r];
          coef_q[2*r]   <= CosTable[in_phase_i];
          coef_q[2*r+1] <= NegSinTable[in_phase_i];
        end
        end_q   <= in_n_i[1:0] == 2'd3;
        block_q <= in_n_i[BG_SAMPLE_W-1:2];
      end
    end
  end

  // Multiply
  logic prod_valid_q;
  logic prod_end_q;
  logic [BlockW-1:0] prod_block_q;
  logic [Chans-1:0][ProdW-1:0] prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_end_q   <= 1'b0;
      prod_block_q <= '0;
      prod_q       <= '0;
    end else begin
      prod_valid_q <= in_q;
      if (in_q) begin
        prod_end_q   <= end_q;
        prod_block_q <= block_q;
        for (int c = 0; c < Chans; c++) begin
          prod_q[c] <= ProdW'($signed(data_q[c]) * $signed(coef_q[c]));
        end
      end
    end
  end

  // Round to 19 bits, half up
  logic mix_valid_q;
  logic mix_end_q;
  logic [BlockW-1:0] mix_block_q;
  logic [Chans-1:0][MixW-1:0] mix_q;
  logic [Chans-1:0][ProdW-1:0] prod_rounded;

  always_comb begin
    for (int c = 0; c < Chans; c++) begin
      prod_rounded[c] = prod_q[c] + ProdW'(1 << 12);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_valid_q <= 1'b0;
      mix_end_q   <= 1'b0;
      mix_block_q <= '0;
      mix_q       <= '0;
    end else begin
      mix_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        mix_end_q   <= prod_end_q;
        mix_block_q <= prod_block_q;
        for (int c = 0; c < Chans; c++) begin
          mix_q[c] <= prod_rounded[c][ProdW-1-:MixW];
        end
      end
    end
  end

  // Integrators, one stage per cycle
  logic [Stages-1:0] int_valid_q;
  logic [Stages-1:0] int_end_q;
  logic [Stages-1:0][BlockW-1:0] int_block_q;
  logic [Stages-1:0][Chans-1:0][CicW-1:0] int_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_valid_q <= '0;
      int_end_q   <= '0;
      int_block_q <= '0;
      int_q       <= '0;
    end else begin
      int_valid_q[0] <= mix_valid_q;
      if (mix_valid_q) begin
        int_end_q[0]   <= mix_end_q;
        int_block_q[0] <= mix_block_q;
        for (int c = 0; c < Chans; c++) begin
          int_q[0][c] <= int_q[0][c] + CicW'($signed(mix_q[c]));
        end
      end
      for (int s = 1; s < Stages; s++) begin
        int_valid_q[s] <= int_valid_q[s-1];
        if (int_valid_q[s-1]) begin
          int_end_q[s]   <= int_end_q[s-1];
          int_block_q[s] <= int_block_q[s-1];
          for (int c = 0; c < Chans; c++) begin
            int_q[s][c] <= int_q[s][c] + int_q[s-1][c];
          end
        end
      end
    end
  end

  // Combs at the block rate
  logic comb_in;
  logic [Stages-1:0] comb_valid_q;
  logic [Stages-1:0][BlockW-1:0] comb_block_q;
  logic [Stages-1:0][Chans-1:0][CicW-1:0] comb_q;
  logic [Stages-1:0][Chans-1:0][CicW-1:0] comb_delay_q;
  logic [Stages-1:0][Chans-1:0][CicW-1:0] comb_input;

  assign comb_in = int_valid_q[Stages-1] && int_end_q[Stages-1];

  always_comb begin
    comb_input[0] = int_q[Stages-1];
    for (int s = 1; s < Stages; s++) begin
      comb_input[s] = comb_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_valid_q <= '0;
      comb_block_q <= '0;
      comb_q       <= '0;
      comb_delay_q <= '0;
    end else begin
      comb_valid_q[0] <= comb_in;
      if (comb_in) begin
        comb_block_q[0] <= int_block_q[Stages-1];
        comb_delay_q[0] <= comb_input[0];
        for (int c = 0; c < Chans; c++) begin
          comb_q[0][c] <= comb_input[0][c] - comb_delay_q[0][c];
        end
      end
      for (int s = 1; s < Stages; s++) begin
        comb_valid_q[s] <= comb_valid_q[s-1];
        if (comb_valid_q[s-1]) begin
          comb_block_q[s] <= comb_block_q[s-1];
          comb_delay_q[s] <= comb_input[s];
          for (int c = 0; c < Chans; c++) begin
            comb_q[s][c] <= comb_input[s][c] - comb_delay_q[s][c];
          end
        end
      end
    end
  end

  // Round to the FIR input, half up
  logic [Chans-1:0][CicW-1:0] comb_rounded;
  logic out_valid_q;
  logic [BlockW-1:0] out_block_q;
  logic [Chans-1:0][FirInW-1:0] out_d_q;

  always_comb begin
    for (int c = 0; c < Chans; c++) begin
      comb_rounded[c] = comb_q[Stages-1][c] + CicW'(1 << 6);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_block_q <= '0;
      out_d_q     <= '0;
    end else begin
      out_valid_q <= comb_valid_q[Stages-1];
      if (comb_valid_q[Stages-1]) begin
        out_block_q <= comb_block_q[Stages-1];
        for (int c = 0; c < Chans; c++) begin
          out_d_q[c] <= comb_rounded[c][CicW-1-:FirInW];
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_m_o = out_block_q;
  assign out_d_o = out_d_q;

`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_phase_i < BG_PHASE_W'(Phases))
  else $error("mixer phase out of range");

  // The CIC output magnitude stays below 2^25, so the 27-bit wrap never shows
  function automatic bit cic_in_range(logic [Chans-1:0][CicW-1:0] value);
    for (int c = 0; c < Chans; c++) begin
      if (!(value[c][CicW-1-:2] inside {2'b00, 2'b11})) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_cic_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comb_valid_q[Stages-1] |-> cic_in_range(
      comb_q[Stages-1]
  ))
  else $error("CIC output beyond 2^25");
`endif

endmodule

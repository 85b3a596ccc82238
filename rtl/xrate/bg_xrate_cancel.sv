// Canceller on the correlator's sample feed. For a beat whose window carries a cancel request it
// reads the cancelled station's tap at the beat's place in the reconstructed pulse, forms the
// tap times the code sign and the beat channel's cancel amplitude, and subtracts it from the
// sample.
// Every beat leaves exactly once, in order, after a fixed latency; only the sample changes.
module bg_xrate_cancel #(
    parameter type feed_t = bg_pkg::bg_corr_feed_t,
    localparam int unsigned TapPair = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      feed_valid_i,
    input  feed_t                                     feed_i,
    output logic                                      feed_valid_o,
    output feed_t                                     feed_o,
    output logic                                      ctap_bank_o,
    output logic               [bg_pkg::BG_TAP_W-1:0] ctap_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The second tap is there for interpolation, and the reconstruction uses whole taps
    input  bg_pkg::bg_cplx16_t [         TapPair-1:0] ctap_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bg_pkg::*;

  localparam int unsigned ProdW = 32;
  localparam int unsigned SumW = 33;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned DiffW = 19;
  localparam int signed SampleMax = 32767;
  localparam int signed SampleMin = -32768;

  function automatic logic signed [15:0] sat16(logic signed [DiffW-1:0] value);
    if (value > DiffW'(SampleMax)) return 16'(SampleMax);
    if (value < DiffW'(SampleMin)) return 16'(SampleMin);
    return value[15:0];
  endfunction

  // Tap address straight from the incoming beat, so that the tap arrives with the registered beat
  logic signed [16:0] tap_index;
  logic tap_valid;

  assign tap_index = $signed(
      {10'd0, feed_i.index}
  ) - $signed(
      {feed_i.cancel.offset[15], feed_i.cancel.offset}
  );
  assign tap_valid = (tap_index >= 0) && (tap_index < 17'(BG_TAPS));
  assign ctap_bank_o = feed_i.bank;
  assign ctap_addr_o = tap_index[BG_TAP_W-1:0];

  // Stage 1: tap arrives and takes the code sign
  logic  b1_valid_q;
  feed_t b1_beat_q;
  logic  b1_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= feed_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (feed_valid_i) begin
      b1_beat_q <= feed_i;
      b1_use_q  <= feed_i.cancel.en && tap_valid;
    end
  end

  logic b2_valid_q;
  feed_t b2_beat_q;
  logic b2_use_q;
  bg_cplx16_t b2_tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q;
    end
  end

  // Taps are stored within plus or minus 32,767, so the negation is exact
  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_beat_q   <= b1_beat_q;
      b2_use_q    <= b1_use_q;
      b2_tap_q.re <= b1_beat_q.cancel.code_neg ? -ctap_i[0].re : ctap_i[0].re;
      b2_tap_q.im <= b1_beat_q.cancel.code_neg ? -ctap_i[0].im : ctap_i[0].im;
    end
  end

  // Stage 2: products
  bg_cplx16_t b2_amp;

  always_comb begin
    unique case (b2_beat_q.chan)
      BG_CHAN_W'(1): b2_amp = b2_beat_q.cancel.amp1;
      BG_CHAN_W'(2): b2_amp = b2_beat_q.cancel.amp2;
      default: b2_amp = b2_beat_q.cancel.amp0;
    endcase
  end

  logic b3_valid_q;
  feed_t b3_beat_q;
  logic b3_use_q;
  logic signed [3:0][ProdW-1:0] b3_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b3_valid_q <= 1'b0;
    end else begin
      b3_valid_q <= b2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b2_valid_q) begin
      b3_beat_q    <= b2_beat_q;
      b3_use_q     <= b2_use_q;
      b3_prod_q[0] <= ProdW'(b2_amp.re * b2_tap_q.re);
      b3_prod_q[1] <= ProdW'(b2_amp.im * b2_tap_q.im);
      b3_prod_q[2] <= ProdW'(b2_amp.re * b2_tap_q.im);
      b3_prod_q[3] <= ProdW'(b2_amp.im * b2_tap_q.re);
    end
  end

  // Stage 3: complex combine and rounding
  logic signed [SumW-1:0] b3_re;
  logic signed [SumW-1:0] b3_im;

  // An element of a packed array is unsigned, so each product is signed again before it widens
  assign b3_re = SumW'($signed(
      b3_prod_q[0]
  )) - SumW'($signed(
      b3_prod_q[1]
  )) + SumW'(1 << (RoundShift - 1));
  assign b3_im = SumW'($signed(
      b3_prod_q[2]
  )) + SumW'($signed(
      b3_prod_q[3]
  )) + SumW'(1 << (RoundShift - 1));

  logic b4_valid_q;
  feed_t b4_beat_q;
  logic signed [DiffW-1:0] b4_recon_re_q;
  logic signed [DiffW-1:0] b4_recon_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b4_valid_q <= 1'b0;
    end else begin
      b4_valid_q <= b3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b3_valid_q) begin
      b4_beat_q     <= b3_beat_q;
      b4_recon_re_q <= b3_use_q ? DiffW'(b3_re >>> RoundShift) : '0;
      b4_recon_im_q <= b3_use_q ? DiffW'(b3_im >>> RoundShift) : '0;
    end
  end

  // Stage 4: subtract and saturate
  logic  b5_valid_q;
  feed_t b5_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b5_valid_q <= 1'b0;
    end else begin
      b5_valid_q <= b4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b4_valid_q) begin
      b5_beat_q      <= b4_beat_q;
      b5_beat_q.s.re <= sat16(DiffW'(b4_beat_q.s.re) - b4_recon_re_q);
      b5_beat_q.s.im <= sat16(DiffW'(b4_beat_q.s.im) - b4_recon_im_q);
    end
  end

  assign feed_valid_o = b5_valid_q;
  assign feed_o = b5_beat_q;

`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !feed_valid_o)
  else $error("feed valid during reset");

  a_feed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) feed_valid_i |-> ##5 feed_valid_o)
  else $error("feed beat did not leave the canceller five cycles later");

  a_feed_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   feed_valid_i |-> feed_i.chan < BG_CHAN_W'(BG_CHANS))
  else $error("feed beat of a channel that does not exist");
`endif

endmodule

// Acquisition chunk sequencer of the correlator. A chunk header loads the coefficient register and
// is taken only when tracking has nothing to start; its sample beats then go straight into the
// datapath, and the tap sums return through a response FIFO that is reserved for every beat in
// flight, so the datapath never has to stall.
module bg_corr_acq #(
    parameter type acq_req_t = bg_pkg::bg_acq_req_t,
    parameter type acq_smp_t = bg_pkg::bg_acq_smp_t,
    parameter type acq_rsp_t = bg_pkg::bg_acq_rsp_t,
    localparam int unsigned BeatSums = 4,
    localparam int unsigned SumCountW = 3
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alive_i,
    // Chunk ports
    input  acq_req_t                                    acq_req_i,
    input  logic                                        acq_req_valid_i,
    output logic                                        acq_req_ready_o,
    input  acq_smp_t                                    acq_smp_i,
    input  logic                                        acq_smp_valid_i,
    output logic                                        acq_smp_ready_o,
    output acq_rsp_t                                    acq_rsp_o,
    output logic                                        acq_rsp_valid_o,
    input  logic                                        acq_rsp_ready_i,
    // Arbitration with tracking
    input  logic                                        allow_i,
    output logic                                        active_o,
    // Operations into the datapath
    output logic                                        op_valid_o,
    output bg_pkg::bg_acq_mode_e                        op_mode_o,
    output bg_pkg::bg_cplx16_t   [        BeatSums-1:0] op_smp_o,
    output logic                                        op_push_o,
    output logic                                        op_sum_o,
    output logic                                        op_last_o,
    output logic                                        coef_load_o,
    output bg_pkg::bg_cplx16_t   [bg_pkg::BG_LANES-1:0] coef_o,
    // Results from the datapath
    input  logic                                        sum_valid_i,
    input  bg_pkg::bg_cplx40_t   [        BeatSums-1:0] sum_i,
    input  logic                 [       SumCountW-1:0] sum_count_i,
    input  logic                                        sum_last_i
);

  import bg_pkg::*;

  localparam int unsigned RspDepth = 8;
  localparam int unsigned CountW = $clog2(RspDepth + 1);
  localparam int unsigned BeatW = 16;
  localparam int unsigned MaxBeats = 256;

  function automatic bg_cplx16_t unpack_word(logic [31:0] word);
    bg_cplx16_t value;
    value.re = word[15:0];
    value.im = word[31:16];
    return value;
  endfunction

  // Response FIFO with reservations for every producing beat in flight
  acq_rsp_t rsp_in;
  logic [CountW-1:0] rsp_count;
  logic [CountW-1:0] reserved_q;
  logic credit;
  logic rsp_in_ready;
  logic fifo_full;
  logic fifo_empty;
  logic unused_fifo;

  assign unused_fifo = fifo_full ^ fifo_empty;

  assign credit = (CountW + 1)'(rsp_count) + (CountW + 1)'(reserved_q) < (CountW + 1)'(RspDepth);

  always_comb begin
    rsp_in = '0;
    rsp_in.sum = sum_i;
    rsp_in.count = sum_count_i;
    rsp_in.last = sum_last_i;
  end

  bg_fifo #(
      .T    (acq_rsp_t),
      .DEPTH(RspDepth)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_valid_i),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(acq_rsp_valid_o),
      .out_ready_i(acq_rsp_ready_i),
      .out_data_o (acq_rsp_o),
      .count_o    (rsp_count),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // Chunk state
  logic active_q;
  bg_acq_mode_e mode_q;
  logic [BeatW-1:0] nbeats_q;
  logic [BeatW-1:0] beat_q;
  logic issued_q;
  logic req_accept;
  logic smp_accept;
  logic [BeatW-1:0] fill_beats;
  logic producing;

  assign acq_req_ready_o = alive_i && !active_q && allow_i && !issued_q && credit;
  assign req_accept = acq_req_valid_i && acq_req_ready_o;
  assign acq_smp_ready_o = alive_i && active_q && credit;
  assign smp_accept = acq_smp_valid_i && acq_smp_ready_o;
  assign active_o = active_q;

  always_comb begin
    unique case (mode_q)
      BG_ACQ_SUM16: fill_beats = BeatW'(16);
      BG_ACQ_SUM8: fill_beats = BeatW'(4);
      default: fill_beats = BeatW'(1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      mode_q   <= BG_ACQ_SUM16;
      nbeats_q <= '0;
      beat_q   <= '0;
      issued_q <= 1'b0;
    end else begin
      issued_q <= smp_accept;
      if (req_accept) begin
        active_q <= (acq_req_i.nbeats != '0);
        mode_q   <= acq_req_i.mode;
        nbeats_q <= acq_req_i.nbeats;
        beat_q   <= '0;
      end else if (smp_accept) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == nbeats_q - 1'b1) active_q <= 1'b0;
      end
    end
  end

  // Operations: a sample beat, or the lone end beat of an empty chunk
  assign op_valid_o = smp_accept || (req_accept && (acq_req_i.nbeats == '0));
  assign op_mode_o  = mode_q;
  assign op_push_o  = smp_accept;
  assign op_sum_o   = smp_accept && (beat_q >= fill_beats);
  assign op_last_o  = !smp_accept || (beat_q == nbeats_q - 1'b1);
  assign producing  = op_valid_o && (op_sum_o || op_last_o);

  for (genvar q = 0; q < 4; q++) begin : g_smp
    assign op_smp_o[q] = unpack_word(acq_smp_i.smp[q]);
  end

  assign coef_load_o = req_accept;
  for (genvar k = 0; k < BG_LANES; k++) begin : g_coef
    assign coef_o[k] = unpack_word(acq_req_i.coef[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CountW'(producing) - CountW'(sum_valid_i);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_req_valid_i && !acq_req_ready_o |=> acq_req_valid_i && $stable(
      acq_req_i
  ))
  else $error("bg_corr_acq: chunk header dropped or changed while waiting");
  a_smp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_smp_valid_i && !acq_smp_ready_o && active_q |=> acq_smp_valid_i && $stable(
      acq_smp_i
  ))
  else $error("bg_corr_acq: sample beat dropped or changed while waiting");
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_rsp_valid_o && !acq_rsp_ready_i |=> acq_rsp_valid_o && $stable(
      acq_rsp_o
  ))
  else $error("bg_corr_acq: response changed while waiting");
  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !acq_req_ready_o && !acq_smp_ready_o
                                               && !acq_rsp_valid_o)
  else $error("bg_corr_acq: handshake during reset");
  a_sum_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_valid_i |-> rsp_in_ready && (reserved_q != '0))
  else $error("bg_corr_acq: sum without a reserved FIFO entry");
  a_chunk_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_accept |-> acq_req_i.nbeats <= BeatW'(MaxBeats))
  else $error("bg_corr_acq: chunk longer than 256 beats");
  a_smp_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      smp_accept |-> (acq_smp_i.last == (beat_q == nbeats_q - 1'b1)))
  else $error("bg_corr_acq: sample last flag does not match the beat count");
`endif

endmodule

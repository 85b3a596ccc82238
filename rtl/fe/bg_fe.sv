// Front end: DC removal, notch hook, 100 kHz mixer, CIC and FIR decimation for both loops and, when
// the build has it, the E channel. Samples wait in a FIFO, pass DC removal to the notch hook and
// come back into the mixer and CIC at up to one per cycle. A block-ending sample is taken from the
// hook only while the FIR's two-entry queue has room for its CIC output, so the shared FIR
// multiplier is never overrun. The E channel has its own FIR, started by the same block, so the
// loops' timing is unchanged.
module bg_fe #(
    parameter bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter type             glb_t    = bg_pkg::bg_glb_t,
    parameter type             sample_t = bg_pkg::bg_sample_t,
    parameter type             real_t   = bg_pkg::bg_real_t,
    parameter type             bb_t     = bg_pkg::bg_bb_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  glb_t    glb_i,
    input  logic    sample_valid_i,
    output logic    sample_ready_o,
    input  sample_t sample_i,
    output logic    notch_valid_o,
    input  logic    notch_ready_i,
    output real_t   notch_o,
    input  logic    notch_valid_i,
    output logic    notch_ready_o,
    input  real_t   notch_i,
    output logic    bb_valid_o,
    input  logic    bb_ready_i,
    output bb_t     bb_o,
    output logic    acq_valid_o,
    input  logic    acq_ready_i,
    output bb_t     acq_o
);

  import bg_pkg::*;

  localparam int unsigned InDepth = 256;
  localparam int unsigned InCntW = $clog2(InDepth + 1);
  localparam int unsigned Phases = 10;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned CreditW = 2;
  localparam int unsigned BlockW = BG_SAMPLE_W - 2;
  localparam int unsigned Loops = 2;
  localparam int unsigned Reals = CFG.e_en ? 3 : 2;
  localparam int unsigned LoopChans = 2 * Loops;
  localparam int unsigned MixChans = 2 * Reals;
  localparam int unsigned FirInW = 20;

  typedef logic [Reals-1:0][BG_ADC_W-1:0] real_set_t;

  typedef struct packed {
    logic [BlockW-1:0]               m;
    logic [MixChans-1:0][FirInW-1:0] d;
  } block_t;

  // Input FIFO
  real_set_t in_data;
  real_set_t fifo_data;
  logic fifo_valid;
  logic fifo_ready;
  logic [InCntW-1:0] fifo_count;
  logic fifo_full;
  logic fifo_empty;

  always_comb begin
    in_data[0] = sample_i.a;
    in_data[1] = sample_i.b;
    if (CFG.e_en) begin
      in_data[Reals-1] = sample_i.e;
    end
  end

  bg_fifo #(
      .T    (real_set_t),
      .DEPTH(InDepth)
  ) u_input (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sample_valid_i),
      .in_ready_o (sample_ready_o),
      .in_data_i  (in_data),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_ready),
      .out_data_o (fifo_data),
      .count_o    (fifo_count),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // DC removal
  real_set_t dc_out;

  bg_fe_dc #(
      .CHANS(Reals)
  ) u_dc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_valid),
      .in_ready_o (fifo_ready),
      .in_i       (fifo_data),
      .shift_i    (glb_i.dc_shift),
      .out_valid_o(notch_valid_o),
      .out_ready_i(notch_ready_i),
      .out_o      (dc_out)
  );

  // Sample numbering towards the notch hook
  logic [BG_SAMPLE_W-1:0] count_q;
  logic [ BG_PHASE_W-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      phase_q <= '0;
    end else if (notch_valid_o && notch_ready_i) begin
      count_q <= count_q + 1'b1;
      phase_q <= (phase_q == BG_PHASE_W'(Phases - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  always_comb begin
    notch_o       = '0;
    notch_o.n     = count_q;
    notch_o.phase = phase_q;
    notch_o.a     = dc_out[0];
    notch_o.b     = dc_out[1];
    if (CFG.e_en) begin
      notch_o.e = dc_out[Reals-1];
    end
  end

  // Credits for the FIR queue
  logic block_end;
  logic notch_take;
  logic fir_pop;
  logic [CreditW-1:0] credit_q;

  assign block_end = notch_i.n[1:0] == 2'd3;
  assign notch_ready_o = !block_end || (credit_q != '0);
  assign notch_take = notch_valid_i && notch_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(QueueDepth);
    end else begin
      credit_q <= credit_q - CreditW'(notch_take && block_end) + CreditW'(fir_pop);
    end
  end

  // Mixer and CIC
  logic mix_valid;
  logic [BlockW-1:0] mix_m;
  logic [MixChans-1:0][FirInW-1:0] mix_d;
  real_set_t mix_in;

  always_comb begin
    mix_in[0] = notch_i.a;
    mix_in[1] = notch_i.b;
    if (CFG.e_en) begin
      mix_in[Reals-1] = notch_i.e;
    end
  end

  bg_fe_mix #(
      .REALS(Reals)
  ) u_mix (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (notch_take),
      .in_n_i     (notch_i.n),
      .in_phase_i (notch_i.phase),
      .in_i       (mix_in),
      .out_valid_o(mix_valid),
      .out_m_o    (mix_m),
      .out_d_o    (mix_d)
  );

  // FIR queue
  block_t queue_in;
  block_t queue_out;
  logic queue_ready;
  logic queue_valid;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  logic queue_full;
  logic queue_empty;

  assign queue_in = '{m: mix_m, d: mix_d};

  bg_fifo #(
      .T    (block_t),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mix_valid),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(fir_pop),
      .out_data_o (queue_out),
      .count_o    (queue_count),
      .full_o     (queue_full),
      .empty_o    (queue_empty)
  );

  // FIR of the loops
  bb_t  loop_bb;
  bb_t  loop_acq;
  logic e_pop;
  logic e_bb_valid;
  logic e_acq_valid;
  bb_t  e_bb;
  bb_t  e_acq;

  bg_fe_fir #(
      .bb_t (bb_t),
      .CHANS(LoopChans)
  ) u_fir (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_valid),
      .in_m_i     (queue_out.m),
      .in_d_i     (queue_out.d[LoopChans-1:0]),
      .in_pop_o   (fir_pop),
      .bb_valid_o (bb_valid_o),
      .bb_o       (loop_bb),
      .acq_valid_o(acq_valid_o),
      .acq_o      (loop_acq)
  );

  // FIR of the E channel, taking each block with the loops' one and done 28 steps earlier. Its
  // result register holds until its next block, so it is read when the loops' result leaves.
  if (CFG.e_en) begin : g_e_fir
    bg_fe_fir #(
        .bb_t (bb_t),
        .CHANS(MixChans - LoopChans)
    ) u_fir_e (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fir_pop),
        .in_m_i     (queue_out.m),
        .in_d_i     (queue_out.d[MixChans-1:LoopChans]),
        .in_pop_o   (e_pop),
        .bb_valid_o (e_bb_valid),
        .bb_o       (e_bb),
        .acq_valid_o(e_acq_valid),
        .acq_o      (e_acq)
    );

    always_comb begin
      bb_o        = loop_bb;
      bb_o.loop2  = e_bb.loop0;
      acq_o       = loop_acq;
      acq_o.loop2 = e_acq.loop0;
    end

    logic unused_e;
    assign unused_e = ^{e_bb_valid, e_acq_valid, e_bb.loop1, e_bb.loop2, e_acq.m, e_acq.loop1,
                        e_acq.loop2};
  end else begin : g_no_e_fir
    assign bb_o        = loop_bb;
    assign acq_o       = loop_acq;
    assign e_pop       = fir_pop;
    assign e_bb_valid  = 1'b0;
    assign e_acq_valid = 1'b0;
    assign e_bb        = loop_bb;
    assign e_acq       = '0;

    logic unused_e;
    assign unused_e = ^{e_bb_valid, e_acq_valid, e_bb, e_acq};
  end

  // Unused inputs and status
  logic unused;
  assign unused = ^{glb_i, sample_i, fifo_count, fifo_full, fifo_empty, queue_count,
                    queue_full,
                    queue_empty};

`ifndef SYNTHESIS
  // Sample numbers on the input follow the unit's own count
  logic [BG_SAMPLE_W-1:0] expect_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_n_q <= '0;
    end else if (sample_valid_i && sample_ready_o) begin
      expect_n_q <= expect_n_q + 1'b1;
    end
  end

  a_input_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_i |-> sample_ready_o)
  else $error("input FIFO full; the time base cannot wait");

  a_input_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_valid_i |-> sample_i.n == expect_n_q)
  else $error("sample index does not follow the front end's count");

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mix_valid |-> queue_ready)
  else $error("FIR queue overrun");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(QueueDepth))
  else $error("FIR credit out of range");

  a_notch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      notch_valid_o && !notch_ready_i |=> $stable(
      notch_o
  ))
  else $error("notch output changed while stalled");

  a_bb_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_o |-> bb_ready_i)
  else $error("250 kHz output not accepted at once");

  a_acq_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acq_valid_o |-> acq_ready_i)
  else $error("62.5 kHz output not accepted at once");

  a_e_fir_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fir_pop |-> e_pop)
  else $error("E-channel FIR busy when the loops' FIR takes a block");

  a_e_fir_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_o |-> e_bb.m == loop_bb.m)
  else $error("E-channel FIR result of another block");

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !notch_valid_o && !bb_valid_o && !acq_valid_o)
  else $error("valid output during reset");
`endif

endmodule

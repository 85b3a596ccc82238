// Sample ring and window sequencer of the correlator. Jobs wait in a head register while their
// template is loaded, are checked against the ring's write index, and then either become a
// one-beat marker or issue one ring read per cycle for every channel of the window (both loops,
// and the E channel when it is built). Each read sample leaves on the canceller hook with the
// control that the datapath needs.
module bg_corr_feed #(
    parameter  bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             bb_t     = bg_pkg::bg_bb_t,
    parameter  type             job_t    = bg_pkg::bg_job_t,
    parameter  type             feed_t   = bg_pkg::bg_corr_feed_t,
    parameter  type             err_t    = bg_pkg::bg_err_t,
    localparam int unsigned     OutBanks = 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    alive_i,
    // Baseband samples
    input  bb_t                                     bb_i,
    input  logic                                    bb_valid_i,
    // Jobs
    input  job_t                                    job_i,
    input  logic                                    job_valid_i,
    output logic                                    job_ready_o,
    // Template loads and bank release
    output logic                                    ld_valid_o,
    input  logic                                    ld_ready_i,
    output logic            [bg_pkg::BG_SLOT_W-1:0] ld_slot_o,
    output logic            [   bg_pkg::BG_TAP_W:0] ld_ntaps_o,
    output logic                                    ld_neg_o,
    output logic                                    ld_cancel_o,
    output logic            [bg_pkg::BG_SLOT_W-1:0] ld_cslot_o,
    input  logic                                    ld_bank_i,
    input  logic                                    ld_done_i,
    output logic                                    rel_valid_o,
    output logic                                    rel_bank_o,
    // Result descriptors
    output logic                                    desc_valid_o,
    input  logic                                    desc_ready_i,
    output job_t                                    desc_job_o,
    output bg_pkg::bg_res_e                         desc_res_o,
    output logic                                    desc_bank_o,
    input  logic            [         OutBanks-1:0] obank_free_i,
    // Samples towards the canceller hook
    output feed_t                                   feed_o,
    output logic                                    feed_valid_o,
    // A job's final beat has reached the datapath
    input  logic                                    done_i,
    // Arbitration with acquisition
    input  logic                                    acq_active_i,
    output logic                                    acq_allow_o,
    output logic                                    track_ready_o,
    output err_t                                    err_o
);

  import bg_pkg::*;

  localparam int unsigned RingDepth = 256;
  localparam int unsigned RingAddrW = 8;
  localparam int unsigned Chans = CFG.e_en ? BG_CHANS : BG_LOOPS;
  localparam int unsigned SampleW = 2 * BG_BB_W;
  localparam int unsigned RingW = Chans * SampleW;
  localparam logic [BG_CHAN_W-1:0] LastChan = BG_CHAN_W'(Chans - 1);
  localparam int unsigned FillW = 9;
  localparam int unsigned IndexW = 7;
  localparam int unsigned InflightW = 8;
  // A window reads its oldest sample for the last time up to 79 cycles per channel after the
  // check (159 with the E channel), so we keep room for three more ring writes below the ring
  // size, where DIV 32 allows two
  localparam int signed LostDistance = 252;
  localparam int unsigned FillFull = RingDepth;

  typedef enum logic [1:0] {
    HEAD_EMPTY,
    HEAD_LOAD,
    HEAD_WAIT,
    HEAD_READY
  } head_state_e;

  // Ring
  logic [BG_IDX_W-1:0] write_index_q;
  logic [FillW-1:0] fill_q;
  logic [RingW-1:0] ring_rdata;
  logic ring_re;
  logic [RingAddrW-1:0] ring_raddr;
  logic [RingW-1:0] ring_wdata;

  if (CFG.e_en) begin : g_ring_e
    assign ring_wdata = {bb_i.loop2, bb_i.loop1, bb_i.loop0};
  end else begin : g_ring_loops
    logic unused_loop2;
    assign unused_loop2 = ^bb_i.loop2;
    assign ring_wdata   = {bb_i.loop1, bb_i.loop0};
  end

  bg_ram_tp #(
      .DEPTH(RingDepth),
      .WIDTH(RingW)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bb_valid_i && alive_i),
      .waddr_i(bb_i.m[RingAddrW-1:0]),
      .wdata_i(ring_wdata),
      .re_i   (ring_re),
      .raddr_i(ring_raddr),
      .rdata_o(ring_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      fill_q <= '0;
    end else if (bb_valid_i && alive_i) begin
      write_index_q <= bb_i.m[BG_IDX_W-1:0];
      if (fill_q != FillW'(FillFull)) fill_q <= fill_q + 1'b1;
    end
  end

  // Job head
  head_state_e head_q;
  job_t head_job_q;
  logic head_bank_q;
  logic [BG_TAP_W:0] head_ntaps;
  logic head_run;
  logic job_accept;
  logic start;

  assign head_run = (head_job_q.kind == BG_JOB_WINDOW) && !head_job_q.lost && !head_job_q.blank;
  assign head_ntaps = ((head_job_q.ntaps == '0) || (head_job_q.ntaps > (BG_TAP_W + 1)'(BG_TAPS)))
                      ? (BG_TAP_W + 1)'(BG_TAPS) : head_job_q.ntaps;
  assign job_ready_o = alive_i && ((head_q == HEAD_EMPTY) || start);
  assign job_accept = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= HEAD_EMPTY;
      head_bank_q <= 1'b0;
    end else begin
      if (job_accept) begin
        if ((job_i.kind == BG_JOB_WINDOW) && !job_i.lost && !job_i.blank) begin
          head_q <= HEAD_LOAD;
        end else begin
          head_q <= HEAD_READY;
        end
      end else if (start) begin
        head_q <= HEAD_EMPTY;
      end else if ((head_q == HEAD_LOAD) && ld_ready_i) begin
        head_q <= HEAD_WAIT;
        head_bank_q <= ld_bank_i;
      end else if ((head_q == HEAD_WAIT) && ld_done_i) begin
        head_q <= HEAD_READY;
      end
    end
  end

  // The job itself is data and needs no reset
  always_ff @(posedge clk_i) begin
    if (job_accept) head_job_q <= job_i;
  end

  assign ld_valid_o = (head_q == HEAD_LOAD);
  assign ld_slot_o = head_job_q.slot;
  assign ld_ntaps_o = head_ntaps;
  assign ld_neg_o = head_job_q.code_neg;
  assign ld_cancel_o = head_job_q.cancel.en;
  assign ld_cslot_o = head_job_q.cancel.slot;

  // Ring distance of the head window, one cycle behind the write index
  logic signed [BG_IDX_W-1:0] distance_q;
  logic distance_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q <= '0;
      distance_ok_q <= 1'b0;
    end else begin
      distance_q <= write_index_q - head_job_q.m0;
      distance_ok_q <= (head_q != HEAD_EMPTY) && !job_accept;
    end
  end

  // Start decision
  logic seq_active_q;
  logic seq_mark_q;
  logic [BG_CHAN_W-1:0] seq_chan_q;
  logic [IndexW-1:0] seq_index_q;
  logic [IndexW-1:0] seq_last_index_q;
  logic [RingAddrW-1:0] seq_m0_q;
  logic seq_tbank_q;
  logic seq_obank_q;
  bg_cancel_t seq_cancel_q;
  logic seq_last_op;
  logic seq_free;
  logic next_obank_q;

  logic samples_written;
  logic overwritten;
  logic [IndexW-1:0] last_index;
  bg_res_e res;
  logic run;
  logic can_start;

  assign last_index = IndexW'(head_ntaps) + IndexW'(14);
  assign samples_written = distance_ok_q && (fill_q != '0) && (distance_q >= $signed(
      {25'd0, last_index}
  ));
  assign overwritten = (distance_q >= LostDistance) || (distance_q >= $signed(
      {{(BG_IDX_W - FillW) {1'b0}}, fill_q}
  ));

  always_comb begin
    run = 1'b0;
    if (head_job_q.kind != BG_JOB_WINDOW) begin
      res = BG_RES_TOKEN;
    end else if (head_job_q.lost) begin
      res = BG_RES_LOST;
    end else if (head_job_q.blank) begin
      res = BG_RES_BLANK;
    end else if (overwritten) begin
      res = BG_RES_LOST;
    end else begin
      res = BG_RES_OK;
      run = 1'b1;
    end
  end

  assign seq_free = !seq_active_q || seq_last_op;
  assign can_start = (head_q == HEAD_READY) && seq_free && desc_ready_i
                     && (!head_run || (samples_written && (!run || obank_free_i[next_obank_q])));
  assign start = can_start && !acq_active_i;
  assign track_ready_o = can_start;

  assign desc_valid_o = start;
  assign desc_job_o = head_job_q;
  assign desc_res_o = res;
  assign desc_bank_o = next_obank_q;
  assign rel_valid_o = start && head_run && !run;
  assign rel_bank_o = head_bank_q;

  // Sequencer: one marker beat, or every channel of a window
  assign seq_last_op = seq_active_q && (seq_mark_q || ((seq_chan_q == LastChan)
                                                       && (seq_index_q == seq_last_index_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q <= 1'b0;
      seq_mark_q <= 1'b0;
      seq_chan_q <= '0;
      seq_index_q <= '0;
      seq_last_index_q <= '0;
      next_obank_q <= 1'b0;
    end else begin
      if (start) begin
        seq_active_q <= 1'b1;
        seq_mark_q <= !run;
        seq_chan_q <= '0;
        seq_index_q <= '0;
        seq_last_index_q <= last_index;
        if (run) next_obank_q <= !next_obank_q;
      end else if (seq_last_op) begin
        seq_active_q <= 1'b0;
      end else if (seq_active_q) begin
        if (seq_index_q == seq_last_index_q) begin
          seq_chan_q  <= seq_chan_q + 1'b1;
          seq_index_q <= '0;
        end else begin
          seq_index_q <= seq_index_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      seq_m0_q <= head_job_q.m0[RingAddrW-1:0];
      seq_tbank_q <= head_bank_q;
      seq_obank_q <= next_obank_q;
      seq_cancel_q <= (run && CFG.cancel_en) ? head_job_q.cancel : '0;
    end
  end

  assign ring_re = seq_active_q && !seq_mark_q;
  assign ring_raddr = seq_m0_q + RingAddrW'(seq_index_q);

  // Hook beat, the cycle after the ring read
  logic f1_valid_q;
  logic f1_mark_q;
  logic f1_last_q;
  logic [BG_CHAN_W-1:0] f1_chan_q;
  logic [IndexW-1:0] f1_index_q;
  logic f1_tbank_q;
  logic f1_obank_q;
  bg_cancel_t f1_cancel_q;
  bg_cplx16_t f1_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= seq_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_active_q) begin
      f1_mark_q   <= seq_mark_q;
      f1_last_q   <= seq_mark_q || (seq_index_q == seq_last_index_q);
      f1_chan_q   <= seq_chan_q;
      f1_index_q  <= seq_index_q;
      f1_tbank_q  <= seq_tbank_q;
      f1_obank_q  <= seq_obank_q;
      f1_cancel_q <= seq_mark_q ? '0 : seq_cancel_q;
    end
  end

  // The ring word holds channel c in bits [32c +: 32]
  bg_cplx16_t [Chans-1:0] ring_words;

  assign ring_words = ring_rdata;

  always_comb begin
    f1_sample = ring_words[0];
    for (int c = 1; c < Chans; c++) begin
      if (f1_chan_q == BG_CHAN_W'(c)) f1_sample = ring_words[c];
    end
  end

  always_comb begin
    feed_o = '0;
    feed_o.tag = {f1_mark_q, f1_last_q, f1_obank_q, 1'b0};
    feed_o.chan = f1_chan_q;
    feed_o.index = f1_index_q;
    feed_o.bank = f1_tbank_q;
    feed_o.cancel = f1_cancel_q;
    feed_o.s = f1_mark_q ? '0 : f1_sample;
  end
  assign feed_valid_o = f1_valid_q;

  // Jobs between the sequencer and the datapath
  logic [InflightW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(start) - InflightW'(done_i);
    end
  end

  assign acq_allow_o = alive_i && !seq_active_q && (inflight_q == '0) && !can_start;

  // Lost-window pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (start && head_run && !run) begin
        err_o.lost_window <= 1'b1;
        err_o.slot <= head_job_q.slot;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ))
  else $error("bg_corr_feed: job dropped or changed while waiting");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !job_ready_o)
  else $error("bg_corr_feed: job ready during reset");
  a_bb_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bb_valid_i && (fill_q != '0) |-> bb_i.m[BG_IDX_W-1:0] == write_index_q + 1'b1)
  else $error("bg_corr_feed: baseband index not contiguous");
  a_done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_i && (inflight_q == '0) && !start))
  else $error("bg_corr_feed: job completion without a job in flight");
  a_start_outside_acq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !acq_active_i)
  else $error("bg_corr_feed: tracking start during an acquisition chunk");
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q != '1)
  else $error("bg_corr_feed: in-flight counter overflow");
  a_chan_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_active_q |-> seq_chan_q <= LastChan)
  else $error("bg_corr_feed: channel count out of range");

  // A window that waits for its samples is legal here but never happens behind the scheduler
  c_window_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (head_q == HEAD_READY) && head_run && distance_ok_q && !samples_written);
`endif

endmodule

// Adaptive notch bank: eight LMS-tracked second-order notches per channel on the real 1 MSPS
// streams after DC removal. An accepted sample takes a snapshot of the notch registers and starts
// one pass of the section datapath, the loops' 16 notches in one lane and the E channel's eight
// in a second lane beside it, and the filtered sample leaves through a two-entry output FIFO.
// Every 256th pass also captures the coefficients for the delay report. In link mode notch i of
// every channel runs with loop 0's register and adapts on the vote of the three channels.
module bg_notch
  import bg_notch_pkg::*;
#(
    parameter type             real_t = bg_pkg::bg_real_t,
    parameter type             glb_t  = bg_pkg::bg_glb_t,
    parameter type             dly_t  = bg_pkg::bg_notch_dly_t,
    parameter type             stat_t = bg_pkg::bg_notch_stat_t,
    parameter bg_pkg::bg_cfg_t CFG    = bg_pkg::BG_CFG_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  glb_t                            glb_i,
    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  real_t                           in_i,
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output real_t                           out_o,
    output dly_t                            dly_o,
    output logic  [bg_pkg::BG_SAMPLE_W-1:0] dly_n_o,
    output stat_t                           stat_o
);

  localparam int unsigned Loops = 2;
  localparam int unsigned LoopEntries = NOTCHES * Loops;
  localparam int unsigned Chans = CFG.e_en ? 3 : 2;
  localparam int unsigned Entries = NOTCHES * Chans;
  // Sample count of the last sample in each 256-sample report period
  localparam logic [7:0] ReportCount = 8'd255;

  // Acceptance
  logic live_q;
  logic busy_q;
  logic fifo_ready;
  logic accept;
  logic done;

  assign in_ready_o = live_q && !busy_q && fifo_ready;
  assign accept     = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (accept) begin
        busy_q <= 1'b1;
      end else if (done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Register snapshot of the accepted sample, entry 2i + l for loop l and notch i, then E notch i
  // at 16 + i. In link mode every channel takes loop 0's words, and a change of the link restarts
  // every notch after the sample of the snapshot that changed it.
  cfg_t [Entries-1:0] cfg_q;
  real_t meta_q;
  logic [7:0] count_q;
  logic link;
  logic link_q;
  logic restart_q;

  logic [Chans-1:0][NOTCHES-1:0][31:0] word;

  function automatic int unsigned entry(int unsigned chan, int unsigned notch);
    return (chan < Loops) ? 2 * notch + chan : LoopEntries + notch;
  endfunction

  assign link = CFG.e_en && glb_i.notch_link;

  cfg_t [Entries-1:0] cfg_new;

  always_comb begin
    for (int c = 0; c < Chans; c++) begin
      word[c] = link ? glb_i.notch_cfg[0] : glb_i.notch_cfg[c];
      for (int i = 0; i < NOTCHES; i++) begin
        cfg_t value;
        value = '{
            en: glb_i.notch_en && word[c][i][0],
            frz: word[c][i][1],
            width: word[c][i][6:4],
            depth: word[c][i][15:8],
            init: word[c][i][31:16],
            step: glb_i.notch_step
        };
        cfg_new[entry(c, i)] = value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q     <= '0;
      count_q   <= '0;
      link_q    <= 1'b0;
      restart_q <= 1'b0;
    end else if (accept) begin
      cfg_q     <= cfg_new;
      count_q   <= count_q + 8'd1;
      link_q    <= link;
      restart_q <= link != link_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      meta_q <= in_i;
    end
  end

  // Loops' lane
  logic                            y_valid;
  logic signed [  Loops-1:0][15:0] y_loops;
  logic        [  Chans-1:0]       clip;
  logic        [Entries-1:0][15:0] freq;
  logic        [Entries-1:0]       limit;
  logic        [Entries-1:0]       guard;
  coef_t       [Entries-1:0]       coef;
  logic                            coef_valid;
  logic signed [ PROD_W-1:0]       loop_prod2;
  logic signed [ PROD_W-1:0]       loop_prod3;
  logic                            loop_chan3;
  grad_t                           loop_vote;

  bg_notch_sect #(
      .CHANS(Loops)
  ) u_sect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .x_i         ({in_i.b, in_i.a}),
      .cfg_i       (cfg_q[LoopEntries-1:0]),
      .report_i    (count_q == ReportCount),
      .restart_i   (restart_q),
      .link_i      (link_q),
      .vote_i      (loop_vote),
      .prod2_o     (loop_prod2),
      .prod3_o     (loop_prod3),
      .chan3_o     (loop_chan3),
      .y_valid_o   (y_valid),
      .y_o         (y_loops),
      .done_o      (done),
      .clip_o      (clip[Loops-1:0]),
      .freq_o      (freq[LoopEntries-1:0]),
      .limit_o     (limit[LoopEntries-1:0]),
      .guard_o     (guard[LoopEntries-1:0]),
      .coef_o      (coef[LoopEntries-1:0]),
      .coef_valid_o(coef_valid)
  );

  // E lane and the link vote. Loop 0's notch i is at stage 3 while loop 1's and the E channel's
  // are at stage 2, so loop 0 takes the sign of the gradient sum at once and the other two take it
  // registered one cycle later.
  logic signed [15:0] y_e;
  logic               y_valid_e;
  logic               done_e;
  logic               coef_valid_e;

  if (CFG.e_en) begin : g_e_lane
    logic signed [PROD_W-1:0] e_prod2;
    logic signed [PROD_W-1:0] e_prod3;
    logic                     e_chan3;
    logic signed [VOTE_W-1:0] vote_sum;
    grad_t                    vote;
    grad_t                    vote_q;

    bg_notch_sect #(
        .CHANS(1)
    ) u_sect_e (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (accept),
        .x_i         (in_i.e),
        .cfg_i       (cfg_q[Entries-1:LoopEntries]),
        .report_i    (count_q == ReportCount),
        .restart_i   (restart_q),
        .link_i      (link_q),
        .vote_i      (vote_q),
        .prod2_o     (e_prod2),
        .prod3_o     (e_prod3),
        .chan3_o     (e_chan3),
        .y_valid_o   (y_valid_e),
        .y_o         (y_e),
        .done_o      (done_e),
        .clip_o      (clip[Chans-1]),
        .freq_o      (freq[Entries-1:LoopEntries]),
        .limit_o     (limit[Entries-1:LoopEntries]),
        .guard_o     (guard[Entries-1:LoopEntries]),
        .coef_o      (coef[Entries-1:LoopEntries]),
        .coef_valid_o(coef_valid_e)
    );

    assign vote_sum = VOTE_W'(loop_prod3) + VOTE_W'(loop_prod2) + VOTE_W'(e_prod2);
    assign vote = (vote_sum == '0) ? grad_t'(0) : (vote_sum[VOTE_W-1] ? -grad_t'(1) : grad_t'(1));
    assign loop_vote = loop_chan3 ? vote_q : vote;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vote_q <= '0;
      end else begin
        vote_q <= vote;
      end
    end

    logic unused_e;
    assign unused_e = ^{e_prod3, e_chan3};
  end else begin : g_no_e_lane
    logic unused_link;
    assign y_e = '0;
    assign y_valid_e = y_valid;
    assign done_e = done;
    assign coef_valid_e = coef_valid;
    assign loop_vote = '0;
    assign unused_link = ^{loop_prod2, loop_prod3, loop_chan3};
  end

  // Output FIFO, checked for room before a sample is accepted
  real_t out_sample;
  logic fifo_full;
  logic fifo_empty;
  logic [1:0] fifo_count;

  always_comb begin
    out_sample   = meta_q;
    out_sample.a = y_loops[0];
    out_sample.b = y_loops[1];
    out_sample.e = y_e;
  end

  bg_fifo #(
      .T    (real_t),
      .DEPTH(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (y_valid),
      .in_ready_o (fifo_ready),
      .in_data_i  (out_sample),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (fifo_count),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // Saturation counts per channel
  logic [Chans-1:0][15:0] clip_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_count_q <= '0;
    end else if (done) begin
      for (int c = 0; c < Chans; c++) begin
        clip_count_q[c] <= clip_count_q[c] + 16'(clip[c]);
      end
    end
  end

  // Delay report
  localparam int unsigned PublishW = $clog2(PUBLISH_DELAY + 1);

  logic report_busy;
  logic report_mark;
  logic publish;
  logic [PublishW-1:0] publish_timer_q;

  // The report is computed in at most 3,957 cycles with all 24 notches running but is published
  // exactly PUBLISH_DELAY cycles after its sample was accepted, so that a reader can tell which
  // report a given cycle sees.
  assign report_mark = accept && count_q == ReportCount;
  assign publish     = publish_timer_q == PublishW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      publish_timer_q <= '0;
    end else if (report_mark) begin
      publish_timer_q <= PublishW'(PUBLISH_DELAY);
    end else if (publish_timer_q != '0) begin
      publish_timer_q <= publish_timer_q - PublishW'(1);
    end
  end

  // Sample index of the report, published with it
  logic [bg_pkg::BG_SAMPLE_W-1:0] report_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_n_q <= '0;
      dly_n_o    <= '0;
    end else begin
      if (report_mark) begin
        report_n_q <= in_i.n;
      end
      if (publish) begin
        dly_n_o <= report_n_q;
      end
    end
  end

  bg_notch_dly #(
      .dly_t(dly_t),
      .CHANS(Chans)
  ) u_dly (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (coef_valid),
      .coef_i   (coef),
      .publish_i(publish),
      .busy_o   (report_busy),
      .dly_o    (dly_o)
  );

  // Status
  always_comb begin
    stat_o = '0;
    for (int c = 0; c < Chans; c++) begin
      for (int i = 0; i < NOTCHES; i++) begin
        stat_o.freq[c][i]  = freq[entry(c, i)];
        stat_o.limit[c][i] = limit[entry(c, i)];
        stat_o.guard[c][i] = guard[entry(c, i)];
      end
      stat_o.clip[c] = clip_count_q[c];
    end
    stat_o.dly = dly_o;
  end

  // Unused inputs and status
  logic unused;
  assign unused = ^{CFG, glb_i, word, fifo_full, fifo_empty, fifo_count, report_busy};

`ifndef SYNTHESIS
  initial begin
    assert (CFG.notch_en)
    else $error("bg_notch instantiated in a build without the notch bank");
  end

  // Upstream holds a stalled sample
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("notch input changed while stalled");

  // The output FIFO always has room for the sample of a pass
  a_out_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) y_valid |-> !fifo_full)
  else $error("notch output FIFO overflow");

  // No transfer in reset
  a_no_transfer_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o && !out_valid_o)
  else $error("notch port active in reset");

  // Both lanes run in step
  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    y_valid_e == y_valid && done_e == done && coef_valid_e == coef_valid)
  else $error("notch lanes out of step");

  // A pass takes at most 28 cycles, so a sample per DIV of 32 is always taken
  logic [5:0] pass_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pass_cycles_q <= '0;
    else if (accept) pass_cycles_q <= 6'd1;
    else if (busy_q) pass_cycles_q <= pass_cycles_q + 6'd1;
  end
  a_pass_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> pass_cycles_q <= 6'd28)
  else $error("notch pass longer than 28 cycles");

  // The report of one snapshot ends before the next snapshot pass
  a_report_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_valid |-> !report_busy)
  else $error("notch delay report overrun");

  // The report's sample is the 256th of its run, as its index says
  a_report_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_mark |-> in_i.n[7:0] == 8'hFF)
  else $error("notch report sample index out of step with the sample count");

  // A report is complete when it is published, and the next one is not yet due
  a_publish_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) publish |-> !report_busy)
  else $error("notch delay report published before it was complete");

  a_report_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_mark |-> publish_timer_q == '0)
  else $error("notch delay report due while the previous one waits");
`endif

endmodule

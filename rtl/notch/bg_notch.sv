// Adaptive notch bank: eight LMS-tracked second-order notches per loop on the real 1 MSPS stream
// after DC removal. An accepted sample takes a snapshot of the notch registers and starts one
// pass of the shared section datapath over all 16 notches, and the filtered sample leaves through
// a two-entry output FIFO. Every 256th pass also captures the coefficients for the delay report.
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
  localparam int unsigned Notches = ENTRIES / Loops;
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

  // Register snapshot of the accepted sample, entry 2i + l for loop l and notch i
  cfg_t [ENTRIES-1:0] cfg_q;
  real_t meta_q;
  logic [7:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= '0;
      count_q <= '0;
    end else if (accept) begin
      count_q <= count_q + 8'd1;
      for (int l = 0; l < Loops; l++) begin
        for (int i = 0; i < Notches; i++) begin
          cfg_q[2*i+l] <= '{
              en: glb_i.notch_en && glb_i.notch_cfg[l][i][0],
              frz: glb_i.notch_cfg[l][i][1],
              width: glb_i.notch_cfg[l][i][6:4],
              depth: glb_i.notch_cfg[l][i][15:8],
              init: glb_i.notch_cfg[l][i][31:16],
              step: glb_i.notch_step
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      meta_q <= in_i;
    end
  end

  // Section datapath
  logic                            y_valid;
  logic signed [       15:0]       y0;
  logic signed [       15:0]       y1;
  logic        [        1:0]       clip;
  logic        [ENTRIES-1:0][15:0] freq;
  logic        [ENTRIES-1:0]       limit;
  coef_t       [ENTRIES-1:0]       coef;
  logic                            coef_valid;

  bg_notch_sect u_sect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .x0_i        (in_i.a),
      .x1_i        (in_i.b),
      .cfg_i       (cfg_q),
      .report_i    (count_q == ReportCount),
      .y_valid_o   (y_valid),
      .y0_o        (y0),
      .y1_o        (y1),
      .done_o      (done),
      .clip_o      (clip),
      .freq_o      (freq),
      .limit_o     (limit),
      .coef_o      (coef),
      .coef_valid_o(coef_valid)
  );

  // Output FIFO, checked for room before a sample is accepted
  real_t out_sample;
  logic fifo_full;
  logic fifo_empty;
  logic [1:0] fifo_count;

  always_comb begin
    out_sample   = meta_q;
    out_sample.a = y0;
    out_sample.b = y1;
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

  // Saturation counts per loop
  logic [Loops-1:0][15:0] clip_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_count_q <= '0;
    end else if (done) begin
      for (int l = 0; l < Loops; l++) begin
        clip_count_q[l] <= clip_count_q[l] + 16'(clip[l]);
      end
    end
  end

  // Delay report
  localparam int unsigned PublishW = $clog2(PUBLISH_DELAY + 1);

  logic report_busy;
  logic report_mark;
  logic publish;
  logic [PublishW-1:0] publish_timer_q;

  // The report is computed in at most 2,454 cycles but is published exactly PUBLISH_DELAY cycles
  // after its sample was accepted, so that a reader can tell which report a given cycle sees.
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
      .dly_t(dly_t)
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
    for (int l = 0; l < Loops; l++) begin
      for (int i = 0; i < Notches; i++) begin
        stat_o.freq[l][i]  = freq[2*i+l];
        stat_o.limit[l][i] = limit[2*i+l];
      end
    end
    stat_o.clip = clip_count_q;
    stat_o.dly  = dly_o;
  end

  // Unused inputs and status
  logic unused;
  assign unused = ^{CFG, glb_i, fifo_full, fifo_empty, fifo_count, report_busy};

`ifndef SYNTHESIS
  initial begin
    assert (CFG.notch_en)
    else $error("bg_notch instantiated in a build without the notch bank");
  end

  // Upstream holds a stalled sample
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("notch input changed while stalled");

  // The output FIFO always has room for the sample of a pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) y_valid |-> !fifo_full)
  else $error("notch output FIFO overflow");

  // No transfer in reset
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o && !out_valid_o)
  else $error("notch port active in reset");

  // A pass takes at most 28 cycles, so a sample per DIV of 32 is always taken
  logic [5:0] pass_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pass_cycles_q <= '0;
    else if (accept) pass_cycles_q <= 6'd1;
    else if (busy_q) pass_cycles_q <= pass_cycles_q + 6'd1;
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> pass_cycles_q <= 6'd28)
  else $error("notch pass longer than 28 cycles");

  // The report of one snapshot ends before the next snapshot pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_valid |-> !report_busy)
  else $error("notch delay report overrun");

  // The report's sample is the 256th of its run, as its index says
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_mark |-> in_i.n[7:0] == 8'hFF)
  else $error("notch report sample index out of step with the sample count");

  // A report is complete when it is published, and the next one is not yet due
  assert property (@(posedge clk_i) disable iff (!rst_ni) publish |-> !report_busy)
  else $error("notch delay report published before it was complete");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_mark |-> publish_timer_q == '0)
  else $error("notch delay report due while the previous one waits");
`endif

endmodule

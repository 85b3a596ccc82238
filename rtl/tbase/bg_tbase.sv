// Time base: converter strobe, sample pairing and timestamps, time of day and PPS.
// Each strobe queues its visible timestamp and issue cycle; every converter valid is paired
// with the oldest queued strobe, and a strobe still unanswered at its deadline gets a zero
// sample. The registered pairing result leaves as one sample and one tick, BG_TB_SAMPLE_LAT
// cycles after the valid or the deadline.
module bg_tbase #(
    parameter  bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             glb_t    = bg_pkg::bg_glb_t,
    parameter  type             cmd_t    = bg_pkg::bg_tb_cmd_t,
    parameter  type             sample_t = bg_pkg::bg_sample_t,
    parameter  type             tick_t   = bg_pkg::bg_tick_t,
    parameter  type             stat_t   = bg_pkg::bg_tb_stat_t,
    parameter  type             err_t    = bg_pkg::bg_err_t,
    localparam int unsigned     FineW    = 5,
    localparam int unsigned     AccFracW = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  glb_t                           glb_i,
    input  cmd_t                           cmd_i,
    output logic                           adc_sample_o,
    input  logic                           adc_valid_i,
    input  logic    [bg_pkg::BG_ADC_W-1:0] adc_a_i,
    input  logic    [bg_pkg::BG_ADC_W-1:0] adc_b_i,
    input  logic    [bg_pkg::BG_ADC_W-1:0] adc_e_i,
    output logic                           sample_valid_o,
    input  logic                           sample_ready_i,
    output sample_t                        sample_o,
    output logic                           tick_valid_o,
    input  logic                           tick_ready_i,
    output tick_t                          tick_o,
    output stat_t                          stat_o,
    output logic                           pps_o,
    output logic    [           FineW-1:0] pps_fine_o,
    output err_t                           err_o
);

  import bg_pkg::*;

  localparam int unsigned StampW = 13;
  // One entry above the 128 strobes that can be pending: a strobe leaves the list one cycle
  // after its valid, because the converter inputs are registered first.
  localparam int unsigned PendDepth = 129;
  localparam int unsigned PendCntW = $clog2(PendDepth + 1);
  localparam int unsigned PhaseCount = 10;

  typedef struct packed {
    bg_time_t          ts;
    logic [StampW-1:0] stamp;
  } pend_t;

  // Time of day
  logic [BG_SEC_W-1:0] acc_sec;
  logic [ BG_NS_W-1:0] acc_ns;
  logic [AccFracW-1:0] acc_frac;
  logic [BG_INC_W-1:0] acc_inc;

  bg_tbase_tod #(
      .cmd_t (cmd_t),
      .stat_t(stat_t)
  ) u_tod (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cmd_i     (cmd_i),
      .stat_o    (stat_o),
      .acc_sec_o (acc_sec),
      .acc_ns_o  (acc_ns),
      .acc_frac_o(acc_frac),
      .acc_inc_o (acc_inc)
  );

  // PPS
  logic pps_skip;

  bg_tbase_pps u_pps (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pps_en_i     (glb_i.pps_en),
      .offset_ns_i  (glb_i.pps_offset_ns),
      .offset_frac_i(glb_i.pps_offset_frac),
      .width_i      (glb_i.pps_width),
      .acc_sec_i    (acc_sec),
      .acc_ns_i     (acc_ns),
      .acc_frac_i   (acc_frac),
      .acc_inc_i    (acc_inc),
      .pps_o        (pps_o),
      .pps_fine_o   (pps_fine_o),
      .skip_o       (pps_skip)
  );

  // Strobe divider
  // The count runs on while adc_en is clear and rests at zero, so a quick clear and set of
  // adc_en cannot bring the next strobe closer than the period taken at the last one.
  logic [BG_DIV_W-1:0] div_count_q;
  logic div_done;
  logic strobe_q;
  logic [StampW-1:0] cycle_q;

  assign div_done = div_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_count_q <= '0;
      strobe_q    <= 1'b0;
      cycle_q     <= '0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      strobe_q <= glb_i.adc_en && div_done;
      if (!div_done) begin
        div_count_q <= div_count_q - 1'b1;
      end else if (glb_i.adc_en) begin
        div_count_q <= glb_i.div - 1'b1;
      end
    end
  end

  assign adc_sample_o = strobe_q;

  // Pending strobes
  pend_t pend_in;
  pend_t pend_head;
  logic pend_in_ready;
  logic pend_head_valid;
  logic pend_pop;
  logic [PendCntW-1:0] pend_count;
  logic pend_full;
  logic pend_empty;

  assign pend_in = '{ts: stat_o.now, stamp: cycle_q};

  bg_fifo #(
      .T    (pend_t),
      .DEPTH(PendDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (strobe_q),
      .in_ready_o (pend_in_ready),
      .in_data_i  (pend_in),
      .out_valid_o(pend_head_valid),
      .out_ready_i(pend_pop),
      .out_data_o (pend_head),
      .count_o    (pend_count),
      .full_o     (pend_full),
      .empty_o    (pend_empty)
  );

  // Converter inputs, registered
  logic valid_q;
  logic [BG_ADC_W-1:0] a_q;
  logic [BG_ADC_W-1:0] b_q;
  logic [BG_ADC_W-1:0] e_q;
  logic [BG_ADC_LAT_W-1:0] lat_q;
  logic [StampW-1:0] valid_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      a_q           <= '0;
      b_q           <= '0;
      e_q           <= '0;
      lat_q         <= '0;
      valid_cycle_q <= '0;
    end else begin
      valid_q       <= adc_valid_i;
      a_q           <= adc_a_i;
      b_q           <= adc_b_i;
      e_q           <= CFG.e_en ? adc_e_i : '0;
      lat_q         <= glb_i.adc_lat;
      valid_cycle_q <= cycle_q;
    end
  end

  // Pairing
  logic [StampW-1:0] head_age;
  logic pair;
  logic expire;
  logic drop;

  assign head_age = valid_cycle_q - pend_head.stamp;
  assign pair = valid_q && pend_head_valid;
  assign drop = valid_q && !pend_head_valid;
  assign expire = !valid_q && pend_head_valid && (head_age >= StampW'(lat_q));
  assign pend_pop = pair || expire;

  // Sample and tick out
  logic out_valid_q;
  logic frame_q;
  sample_t out_q;
  logic [BG_SAMPLE_W-1:0] index_q;
  logic [BG_PHASE_W-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      frame_q     <= 1'b0;
      out_q       <= '0;
      index_q     <= '0;
      phase_q     <= '0;
    end else begin
      out_valid_q <= pend_pop;
      frame_q     <= drop || expire;
      if (pend_pop) begin
        out_q.n <= index_q;
        out_q.phase <= phase_q;
        out_q.a <= pair ? a_q : '0;
        out_q.b <= pair ? b_q : '0;
        out_q.e <= pair ? e_q : '0;
        out_q.inserted <= expire;
        out_q.ts <= pend_head.ts;
        index_q <= index_q + 1'b1;
        phase_q <= (phase_q == BG_PHASE_W'(PhaseCount - 1)) ? '0 : phase_q + 1'b1;
      end
    end
  end

  assign sample_valid_o = out_valid_q;
  assign sample_o = out_q;
  assign tick_valid_o = out_valid_q;

  always_comb begin
    tick_o     = '0;
    tick_o.n   = out_q.n;
    tick_o.ts  = out_q.ts;
    tick_o.inc = stat_o.inc;
  end

  always_comb begin
    err_o           = '0;
    err_o.adc_frame = frame_q;
    err_o.pps_skip  = pps_skip;
  end

  // Unused inputs and counters
  logic unused;
  assign unused = ^{glb_i, adc_e_i, pend_count, pend_full, pend_empty};

`ifndef SYNTHESIS
  // Strobe spacing
  int unsigned strobe_since;
  int unsigned strobe_period;
  logic strobe_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_since  <= 0;
      strobe_period <= 0;
      strobe_seen   <= 1'b0;
    end else begin
      if (strobe_q) begin
        strobe_since <= 1;
        strobe_seen  <= 1'b1;
      end else if (strobe_since < BG_DIV_MAX) begin
        strobe_since <= strobe_since + 1;
      end
      if (glb_i.adc_en && div_done) strobe_period <= int'(glb_i.div);
    end
  end

  a_strobe_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      glb_i.adc_en && div_done && strobe_seen |-> strobe_since + 1 >= strobe_period)
  else $error("strobe closer than the period taken at the previous one");

  a_pending_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_q |-> pend_in_ready)
  else $error("pending strobe list overflow (DIV below 32?)");

  a_sample_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_o |-> sample_ready_i)
  else $error("sample stream was not accepted at once");

  a_tick_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_valid_o |-> tick_ready_i)
  else $error("tick was not accepted at once");

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !sample_valid_o && !tick_valid_o && !adc_sample_o)
  else $error("valid output during reset");

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q < BG_PHASE_W'(PhaseCount))
  else $error("mixer phase out of range");

  a_age_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_head_valid |-> head_age <= StampW'(BG_ADC_LAT_W'('1)) + StampW'(PendDepth))
  else $error("pending strobe older than the stamp range");
`endif

endmodule

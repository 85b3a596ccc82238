// Plain registers of bg_host: global, time base and PPS, notch bank of all three channels, data
// pulses and ECD weights. Each access on the internal bus is answered one cycle later. The
// time-base commands leave as one-cycle strobes beside operands taken straight from the registers.
module bg_host_regs
  import bg_host_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             bus_valid_i,
    input  bg_host_req_t                                     bus_req_i,
    output logic                                             rsp_valid_o,
    output bg_host_rsp_t                                     rsp_o,
    output bg_pkg::bg_glb_t                                  glb_o,
    output bg_pkg::bg_tb_cmd_t                               tb_cmd_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields these registers show are used: time of day, slew and step status, sample
    // index, and the counted error bits
    input  bg_pkg::bg_tb_stat_t                              tb_stat_i,
    input  logic                                             tick_valid_i,
    input  bg_pkg::bg_tick_t                                 tick_i,
    input  bg_pkg::bg_err_t                                  tbase_err_i,
    input  bg_pkg::bg_err_t                                  sched_err_i,
    input  bg_pkg::bg_err_t                                  corr_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bg_pkg::bg_notch_stat_t                           notch_stat_i,
    output logic                   [bg_pkg::BG_SAMPLE_W-1:0] sample_n_o,
    output logic                   [         StartLeadW-1:0] start_lead_o
);

  import bg_pkg::*;

  localparam logic [31:0] IdValue = 32'h4247_4C4E;
  localparam logic [31:0] VersionValue = 32'h0001_0001;
  localparam logic [4:0] FoldLog2 = 5'($clog2(CFG.fold_depth));
  localparam logic [31:0] BuildValue = {
    11'b0, FoldLog2, 1'b0, CFG.num_slots, 4'b0, CFG.e_en, CFG.ppm_en, CFG.cancel_en, CFG.notch_en
  };
  // The E channel's notches exist only with both the notch bank and the E channel
  localparam bit NotchE = CFG.notch_en && CFG.e_en;
  localparam logic [31:0] NsPerSecond = 32'd1_000_000_000;
  localparam int unsigned PpmOffsets = 8;

  localparam int unsigned WordAddrW = 10;

  // Word addresses (byte address [11:2])
  localparam logic [WordAddrW-1:0] AddrId = 10'h000;
  localparam logic [WordAddrW-1:0] AddrVersion = 10'h001;
  localparam logic [WordAddrW-1:0] AddrBuild = 10'h002;
  localparam logic [WordAddrW-1:0] AddrCtrl = 10'h004;
  localparam logic [WordAddrW-1:0] AddrDiv = 10'h005;
  localparam logic [WordAddrW-1:0] AddrAdcLat = 10'h006;
  localparam logic [WordAddrW-1:0] AddrFeCtrl = 10'h007;
  localparam logic [WordAddrW-1:0] AddrSampleLo = 10'h008;
  localparam logic [WordAddrW-1:0] AddrSampleHi = 10'h009;
  localparam logic [WordAddrW-1:0] AddrLostCount = 10'h00A;
  localparam logic [WordAddrW-1:0] AddrAdcErrCount = 10'h00B;
  localparam logic [WordAddrW-1:0] AddrLateCount = 10'h00C;
  localparam logic [WordAddrW-1:0] AddrStartLead = 10'h00D;
  localparam logic [WordAddrW-1:0] AddrXrateCtrl = 10'h00E;
  localparam logic [WordAddrW-1:0] AddrTbCmd = 10'h040;
  localparam logic [WordAddrW-1:0] AddrTbIncFrac = 10'h041;
  localparam logic [WordAddrW-1:0] AddrTbIncNs = 10'h042;
  localparam logic [WordAddrW-1:0] AddrTbLoadSecLo = 10'h044;
  localparam logic [WordAddrW-1:0] AddrTbLoadSecHi = 10'h045;
  localparam logic [WordAddrW-1:0] AddrTbLoadNs = 10'h046;
  localparam logic [WordAddrW-1:0] AddrTbLoadFrac = 10'h047;
  localparam logic [WordAddrW-1:0] AddrTbStepNs = 10'h048;
  localparam logic [WordAddrW-1:0] AddrTbStepFrac = 10'h049;
  localparam logic [WordAddrW-1:0] AddrTbSlewFrac = 10'h04A;
  localparam logic [WordAddrW-1:0] AddrTbSlewNs = 10'h04B;
  localparam logic [WordAddrW-1:0] AddrTbSlewCycles = 10'h04C;
  localparam logic [WordAddrW-1:0] AddrTbStatus = 10'h04D;
  localparam logic [WordAddrW-1:0] AddrTbSnapSecLo = 10'h050;
  localparam logic [WordAddrW-1:0] AddrTbSnapSecHi = 10'h051;
  localparam logic [WordAddrW-1:0] AddrTbSnapNs = 10'h052;
  localparam logic [WordAddrW-1:0] AddrTbSnapFrac = 10'h053;
  localparam logic [WordAddrW-1:0] AddrPpsCtrl = 10'h054;
  localparam logic [WordAddrW-1:0] AddrPpsOffsetNs = 10'h055;
  localparam logic [WordAddrW-1:0] AddrPpsOffsetFrac = 10'h056;
  localparam logic [WordAddrW-1:0] AddrPpsWidth = 10'h057;
  localparam logic [WordAddrW-1:0] AddrPpsSkipCount = 10'h058;
  localparam logic [WordAddrW-1:0] AddrNotchCtrl = 10'h180;
  localparam logic [WordAddrW-1:0] AddrNotchClip = 10'h181;
  localparam logic [WordAddrW-1:0] AddrNotchLink = 10'h182;
  localparam logic [WordAddrW-1:0] AddrNotchCfg = 10'h190;
  localparam logic [WordAddrW-1:0] AddrNotchPhaseDly0 = 10'h1BC;
  localparam logic [WordAddrW-1:0] AddrNotchPhaseDly1 = 10'h1BD;
  localparam logic [WordAddrW-1:0] AddrNotchGroupDly0 = 10'h1BE;
  localparam logic [WordAddrW-1:0] AddrNotchGroupDly1 = 10'h1BF;
  localparam logic [WordAddrW-1:0] AddrPpmCtrl = 10'h1C0;
  localparam logic [WordAddrW-1:0] AddrPpmOffset = 10'h1C8;
  localparam logic [WordAddrW-1:0] AddrEcdW0 = 10'h200;
  localparam logic [WordAddrW-1:0] AddrEcdW1 = 10'h210;
  localparam logic [WordAddrW-1:0] AddrNotchClip2 = 10'h281;
  localparam logic [WordAddrW-1:0] AddrNotchCfg2 = 10'h290;
  localparam logic [WordAddrW-1:0] AddrNotchPhaseDly2 = 10'h2BC;
  localparam logic [WordAddrW-1:0] AddrNotchGroupDly2 = 10'h2BE;

  // Settings
  logic ctrl_adc_en_q;
  logic ctrl_sched_en_q;
  logic [BG_DIV_W-1:0] div_q;
  logic [BG_ADC_LAT_W-1:0] adc_lat_q;
  logic [3:0] dc_shift_q;
  logic [63:32] sample_hi_q;
  logic [31:0] lost_count_q;
  logic [31:0] adc_err_count_q;
  logic [31:0] late_count_q;
  logic [23:0] start_lead_q;
  logic [15:0] xrate_guard_q;
  logic xrate_cancel_q;
  logic [31:0] pps_skip_count_q;
  logic [BG_SAMPLE_W-1:0] sample_n_q;

  logic [31:0] tb_inc_frac_q;
  logic [15:0] tb_inc_ns_q;
  logic [31:0] tb_load_sec_lo_q;
  logic [15:0] tb_load_sec_hi_q;
  logic [31:0] tb_load_ns_q;
  logic [15:0] tb_load_frac_q;
  logic [31:0] tb_step_ns_q;
  logic [15:0] tb_step_frac_q;
  logic [31:0] tb_slew_frac_q;
  logic [15:0] tb_slew_ns_q;
  logic [31:0] tb_slew_cycles_q;
  logic tb_stepped_q;
  bg_time_t snap_q;
  logic pps_en_q;
  logic [31:0] pps_offset_ns_q;
  logic [15:0] pps_offset_frac_q;
  logic [23:0] pps_width_q;

  logic load_q;
  logic step_q;
  logic slew_q;
  logic inc_set_q;
  logic slew_stop_q;

  logic notch_ctrl_en_q;
  logic [3:0] notch_step_q;
  // Enable, freeze, width, depth and initial frequency
  localparam logic [31:0] NotchCfgFields = 32'hFFFF_FF73;

  logic [1:0][BG_NOTCHES-1:0][31:0] notch_cfg_q;
  logic [BG_NOTCHES-1:0][31:0] notch_cfg2_q;
  logic notch_link_q;

  logic ppm_ctrl_en_q;
  logic [2:0] ppm_noff_q;
  logic [PpmOffsets-1:0][15:0] ppm_offset_q;
  logic [1:0][BG_POINTS-1:0][15:0] ecd_w_q;

  // Access decode
  logic sel;
  logic wr;
  logic [WordAddrW-1:0] word;
  logic [RegDataW-1:0] wdata;
  logic hit;
  logic refuse;
  logic [RegDataW-1:0] rdata;
  logic wr_ok;
  logic rd_ok;
  logic step_bad;
  logic [4:0] tb_cmd_bits;
  logic tb_cmd_one;
  logic [4:0] notch_index;
  logic [3:0] notch2_index;
  logic in_notch2;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_REGS;
  assign wr = bus_req_i.write;
  assign word = bus_req_i.addr[WordAddrW+1:2];
  assign wdata = bus_req_i.wdata;
  assign notch_index = word[4:0] - AddrNotchCfg[4:0];
  assign notch2_index = word[3:0];
  assign in_notch2 = word >= AddrNotchCfg2 && word < AddrNotchCfg2 + 10'd16;

  // A step of 10^9 ns or more in magnitude, in 2^-16 ns: {ns, frac} beyond +-10^9 * 2^16
  assign step_bad = ($signed(
      tb_step_ns_q
  ) >= $signed(
      NsPerSecond
  )) || ($signed(
      tb_step_ns_q
  ) < -$signed(
      NsPerSecond
  )) || ($signed(
      tb_step_ns_q
  ) == -$signed(
      NsPerSecond
  ) && tb_step_frac_q == '0);
  assign tb_cmd_bits = wdata[4:0];
  assign tb_cmd_one = tb_cmd_bits != '0 && (tb_cmd_bits & (tb_cmd_bits - 5'd1)) == '0;

  always_comb begin
    hit = 1'b1;
    refuse = 1'b0;
    rdata = '0;
    if (word >= AddrNotchCfg && word < AddrNotchCfg + 10'd32) begin
      if (CFG.notch_en) begin
        rdata = notch_index[0] ? {
          14'b0,
          notch_stat_i.guard[notch_index[4]][notch_index[3:1]],
          notch_stat_i.limit[notch_index[4]][notch_index[3:1]],
          notch_stat_i.freq[notch_index[4]][notch_index[3:1]]
        } : notch_cfg_q[notch_index[4]][notch_index[3:1]];
      end
    end else if (in_notch2) begin
      if (NotchE) begin
        rdata = notch2_index[0] ? {
          14'b0,
          notch_stat_i.guard[2][notch2_index[3:1]],
          notch_stat_i.limit[2][notch2_index[3:1]],
          notch_stat_i.freq[2][notch2_index[3:1]]
        } : notch_cfg2_q[notch2_index[3:1]];
      end
    end else if (word >= AddrPpmOffset && word < AddrPpmOffset + WordAddrW'(PpmOffsets)) begin
      if (CFG.ppm_en) begin
        rdata = {16'b0, ppm_offset_q[word[2:0]]};
      end
    end else if (word >= AddrEcdW0 && word < AddrEcdW1 + WordAddrW'(BG_POINTS)) begin
      rdata = {16'b0, ecd_w_q[word[4]][word[3:0]]};
    end else begin
      unique case (word)
        AddrId: rdata = IdValue;
        AddrVersion: rdata = VersionValue;
        AddrBuild: rdata = BuildValue;
        AddrCtrl: rdata = {30'b0, ctrl_sched_en_q, ctrl_adc_en_q};
        AddrDiv: begin
          rdata  = {22'b0, div_q};
          refuse = wr && (wdata < 32'(BG_DIV_MIN) || wdata > 32'(BG_DIV_MAX));
        end
        AddrAdcLat: begin
          rdata  = {20'b0, adc_lat_q};
          refuse = wr && ctrl_adc_en_q;
        end
        AddrFeCtrl: rdata = {28'b0, dc_shift_q};
        AddrSampleLo: rdata = sample_n_q[31:0];
        AddrSampleHi: rdata = sample_hi_q;
        AddrLostCount: rdata = lost_count_q;
        AddrAdcErrCount: rdata = adc_err_count_q;
        AddrLateCount: rdata = late_count_q;
        AddrStartLead: rdata = {8'b0, start_lead_q};
        AddrXrateCtrl: rdata = {15'b0, xrate_cancel_q, xrate_guard_q};
        AddrTbCmd: begin
          refuse = wr && (!tb_cmd_one
              || (tb_cmd_bits[0] && tb_load_ns_q >= NsPerSecond)
              || (tb_cmd_bits[1] && step_bad));
        end
        AddrTbIncFrac: rdata = tb_inc_frac_q;
        AddrTbIncNs: rdata = {16'b0, tb_inc_ns_q};
        AddrTbLoadSecLo: rdata = tb_load_sec_lo_q;
        AddrTbLoadSecHi: rdata = {16'b0, tb_load_sec_hi_q};
        AddrTbLoadNs: rdata = tb_load_ns_q;
        AddrTbLoadFrac: rdata = {16'b0, tb_load_frac_q};
        AddrTbStepNs: rdata = tb_step_ns_q;
        AddrTbStepFrac: rdata = {16'b0, tb_step_frac_q};
        AddrTbSlewFrac: rdata = tb_slew_frac_q;
        AddrTbSlewNs: rdata = {16'b0, tb_slew_ns_q};
        AddrTbSlewCycles: rdata = tb_slew_cycles_q;
        AddrTbStatus: rdata = {30'b0, tb_stepped_q, tb_stat_i.slew_active};
        AddrTbSnapSecLo: rdata = tb_stat_i.now.sec[31:0];
        AddrTbSnapSecHi: rdata = {16'b0, snap_q.sec[47:32]};
        AddrTbSnapNs: rdata = snap_q.ns;
        AddrTbSnapFrac: rdata = {16'b0, snap_q.frac};
        AddrPpsCtrl: rdata = {31'b0, pps_en_q};
        AddrPpsOffsetNs: begin
          rdata  = pps_offset_ns_q;
          refuse = wr && wdata >= NsPerSecond;
        end
        AddrPpsOffsetFrac: rdata = {16'b0, pps_offset_frac_q};
        AddrPpsWidth: begin
          rdata  = {8'b0, pps_width_q};
          refuse = wr && wdata[23:0] == '0;
        end
        AddrPpsSkipCount: rdata = pps_skip_count_q;
        AddrNotchCtrl: begin
          if (CFG.notch_en) begin
            rdata = {24'b0, notch_step_q, 3'b0, notch_ctrl_en_q};
          end
        end
        AddrNotchClip: rdata = CFG.notch_en ? {notch_stat_i.clip[1], notch_stat_i.clip[0]} : '0;
        AddrNotchPhaseDly0: rdata = CFG.notch_en ? notch_stat_i.dly.phase_delay0 : '0;
        AddrNotchPhaseDly1: rdata = CFG.notch_en ? notch_stat_i.dly.phase_delay1 : '0;
        AddrNotchGroupDly0: rdata = CFG.notch_en ? notch_stat_i.dly.group_delay0 : '0;
        AddrNotchGroupDly1: rdata = CFG.notch_en ? notch_stat_i.dly.group_delay1 : '0;
        AddrNotchLink: rdata = {31'b0, NotchE && notch_link_q};
        AddrNotchClip2: rdata = NotchE ? {16'b0, notch_stat_i.clip[2]} : '0;
        AddrNotchPhaseDly2: rdata = NotchE ? notch_stat_i.dly.phase_delay2 : '0;
        AddrNotchGroupDly2: rdata = NotchE ? notch_stat_i.dly.group_delay2 : '0;
        AddrPpmCtrl: begin
          if (CFG.ppm_en) begin
            rdata = {28'b0, ppm_noff_q, ppm_ctrl_en_q};
          end
        end
        default: hit = 1'b0;
      endcase
    end
  end

  assign wr_ok = sel && wr && hit && !refuse;
  assign rd_ok = sel && !wr && hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= sel;
      if (sel) begin
        rsp_o.err   <= !hit || refuse;
        rsp_o.rdata <= (hit && !wr) ? rdata : '0;
      end
    end
  end

  // Error counters
  logic [1:0] lost_inc;
  logic [1:0] adc_inc;
  logic [1:0] late_inc;
  logic [1:0] skip_inc;

  function automatic logic [31:0] count_next(logic [31:0] value, logic clear, logic [1:0] inc);
    logic [32:0] sum;
    if (clear) begin
      return {30'b0, inc};
    end
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  assign lost_inc = 2'(tbase_err_i.lost_window) + 2'(sched_err_i.lost_window)
      + 2'(corr_err_i.lost_window);
  assign adc_inc = 2'(tbase_err_i.adc_frame) + 2'(sched_err_i.adc_frame) + 2'(corr_err_i.adc_frame);
  assign late_inc = 2'(tbase_err_i.late_update) + 2'(sched_err_i.late_update)
      + 2'(corr_err_i.late_update);
  assign skip_inc = 2'(tbase_err_i.pps_skip) + 2'(sched_err_i.pps_skip) + 2'(corr_err_i.pps_skip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
      adc_err_count_q <= '0;
      late_count_q <= '0;
      pps_skip_count_q <= '0;
    end else begin
      lost_count_q <= count_next(lost_count_q, wr_ok && word == AddrLostCount, lost_inc);
      adc_err_count_q <= count_next(adc_err_count_q, wr_ok && word == AddrAdcErrCount, adc_inc);
      late_count_q <= count_next(late_count_q, wr_ok && word == AddrLateCount, late_inc);
      pps_skip_count_q <= count_next(pps_skip_count_q, wr_ok && word == AddrPpsSkipCount, skip_inc);
    end
  end

  // Sample index, snapshots and time-base status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_n_q <= '0;
      sample_hi_q <= '0;
      snap_q <= '0;
      tb_stepped_q <= 1'b0;
    end else begin
      if (tick_valid_i) begin
        sample_n_q <= tick_i.n;
      end
      if (rd_ok && word == AddrSampleLo) begin
        sample_hi_q <= sample_n_q[63:32];
      end
      if (rd_ok && word == AddrTbSnapSecLo) begin
        snap_q <= tb_stat_i.now;
      end
      tb_stepped_q <= tb_stat_i.stepped || (tb_stepped_q && !(rd_ok && word == AddrTbStatus));
    end
  end

  // Time-base command strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      step_q <= 1'b0;
      slew_q <= 1'b0;
      inc_set_q <= 1'b0;
      slew_stop_q <= 1'b0;
    end else begin
      load_q <= wr_ok && word == AddrTbCmd && tb_cmd_bits[0];
      step_q <= wr_ok && word == AddrTbCmd && tb_cmd_bits[1];
      slew_q <= wr_ok && word == AddrTbCmd && tb_cmd_bits[2];
      inc_set_q <= wr_ok && word == AddrTbCmd && tb_cmd_bits[3];
      slew_stop_q <= wr_ok && word == AddrTbCmd && tb_cmd_bits[4];
    end
  end

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_adc_en_q <= 1'b0;
      ctrl_sched_en_q <= 1'b0;
      div_q <= BG_DIV_W'(BG_DIV_RESET);
      adc_lat_q <= '0;
      dc_shift_q <= 4'd10;
      start_lead_q <= 24'd2000;
      tb_inc_frac_q <= BG_INC_RESET[31:0];
      tb_inc_ns_q <= BG_INC_RESET[47:32];
      tb_load_sec_lo_q <= '0;
      tb_load_sec_hi_q <= '0;
      tb_load_ns_q <= '0;
      tb_load_frac_q <= '0;
      tb_step_ns_q <= '0;
      tb_step_frac_q <= '0;
      tb_slew_frac_q <= '0;
      tb_slew_ns_q <= '0;
      tb_slew_cycles_q <= '0;
      pps_en_q <= 1'b0;
      pps_offset_ns_q <= '0;
      pps_offset_frac_q <= '0;
      pps_width_q <= 24'd3_200_000;
      xrate_guard_q <= '0;
      xrate_cancel_q <= 1'b0;
      notch_ctrl_en_q <= 1'b0;
      notch_step_q <= '0;
      notch_cfg_q <= '0;
      notch_cfg2_q <= '0;
      notch_link_q <= 1'b0;
      ppm_ctrl_en_q <= 1'b0;
      ppm_noff_q <= '0;
      ppm_offset_q <= '0;
      ecd_w_q <= '0;
    end else if (wr_ok) begin
      if (CFG.notch_en && word >= AddrNotchCfg && word < AddrNotchCfg + 10'd32
          && !notch_index[0]) begin
        notch_cfg_q[notch_index[4]][notch_index[3:1]] <= wdata & NotchCfgFields;
      end
      if (NotchE && in_notch2 && !notch2_index[0]) begin
        notch_cfg2_q[notch2_index[3:1]] <= wdata & NotchCfgFields;
      end
      if (CFG.ppm_en && word >= AddrPpmOffset
          && word < AddrPpmOffset + WordAddrW'(PpmOffsets)) begin
        ppm_offset_q[word[2:0]] <= wdata[15:0];
      end
      if (word >= AddrEcdW0 && word < AddrEcdW1 + WordAddrW'(BG_POINTS)) begin
        ecd_w_q[word[4]][word[3:0]] <= wdata[15:0];
      end
      unique case (word)
        AddrCtrl: begin
          ctrl_adc_en_q   <= wdata[0];
          ctrl_sched_en_q <= wdata[1];
        end
        AddrDiv: div_q <= wdata[BG_DIV_W-1:0];
        AddrAdcLat: adc_lat_q <= wdata[BG_ADC_LAT_W-1:0];
        AddrFeCtrl: dc_shift_q <= wdata[3:0];
        AddrStartLead: start_lead_q <= wdata[23:0];
        AddrXrateCtrl: begin
          xrate_guard_q  <= wdata[15:0];
          xrate_cancel_q <= CFG.cancel_en && wdata[16];
        end
        AddrTbIncFrac: tb_inc_frac_q <= wdata;
        AddrTbIncNs: tb_inc_ns_q <= wdata[15:0];
        AddrTbLoadSecLo: tb_load_sec_lo_q <= wdata;
        AddrTbLoadSecHi: tb_load_sec_hi_q <= wdata[15:0];
        AddrTbLoadNs: tb_load_ns_q <= wdata;
        AddrTbLoadFrac: tb_load_frac_q <= wdata[15:0];
        AddrTbStepNs: tb_step_ns_q <= wdata;
        AddrTbStepFrac: tb_step_frac_q <= wdata[15:0];
        AddrTbSlewFrac: tb_slew_frac_q <= wdata;
        AddrTbSlewNs: tb_slew_ns_q <= wdata[15:0];
        AddrTbSlewCycles: tb_slew_cycles_q <= wdata;
        AddrPpsCtrl: pps_en_q <= wdata[0];
        AddrPpsOffsetNs: pps_offset_ns_q <= wdata;
        AddrPpsOffsetFrac: pps_offset_frac_q <= wdata[15:0];
        AddrPpsWidth: pps_width_q <= wdata[23:0];
        AddrNotchCtrl: begin
          if (CFG.notch_en) begin
            notch_ctrl_en_q <= wdata[0];
            notch_step_q <= wdata[7:4];
          end
        end
        AddrPpmCtrl: begin
          if (CFG.ppm_en) begin
            ppm_ctrl_en_q <= wdata[0];
            ppm_noff_q <= wdata[3:1];
          end
        end
        AddrNotchLink: notch_link_q <= NotchE && wdata[0];
        default: ;
      endcase
    end
  end

  // Outputs
  always_comb begin
    glb_o = '0;
    glb_o.adc_en = ctrl_adc_en_q;
    glb_o.sched_en = ctrl_sched_en_q;
    glb_o.div = div_q;
    glb_o.adc_lat = adc_lat_q;
    glb_o.dc_shift = dc_shift_q;
    glb_o.pps_en = pps_en_q;
    glb_o.pps_offset_ns = pps_offset_ns_q;
    glb_o.pps_offset_frac = pps_offset_frac_q;
    glb_o.pps_width = pps_width_q;
    glb_o.ecd_w = ecd_w_q;
    glb_o.ppm_offset = CFG.ppm_en ? ppm_offset_q : '0;
    glb_o.ppm_en = CFG.ppm_en && ppm_ctrl_en_q;
    glb_o.ppm_noff = CFG.ppm_en ? ppm_noff_q : '0;
    glb_o.notch_en = CFG.notch_en && notch_ctrl_en_q;
    glb_o.notch_step = CFG.notch_en ? notch_step_q : '0;
    glb_o.notch_cfg[1:0] = CFG.notch_en ? notch_cfg_q : '0;
    glb_o.notch_cfg[2] = NotchE ? notch_cfg2_q : '0;
    glb_o.notch_link = NotchE && notch_link_q;
    glb_o.cancel_en = CFG.cancel_en && xrate_cancel_q;
    glb_o.xrate_guard = xrate_guard_q;
  end

  always_comb begin
    tb_cmd_o = '0;
    tb_cmd_o.load = load_q;
    tb_cmd_o.load_time = '{
        sec: {tb_load_sec_hi_q, tb_load_sec_lo_q},
        ns: tb_load_ns_q,
        frac: tb_load_frac_q
    };
    tb_cmd_o.step = step_q;
    tb_cmd_o.step_val = {tb_step_ns_q, tb_step_frac_q};
    tb_cmd_o.inc_set = inc_set_q;
    tb_cmd_o.inc = {tb_inc_ns_q, tb_inc_frac_q};
    tb_cmd_o.slew = slew_q;
    tb_cmd_o.slew_inc = {tb_slew_ns_q, tb_slew_frac_q};
    tb_cmd_o.slew_cycles = tb_slew_cycles_q;
    tb_cmd_o.slew_stop = slew_stop_q;
  end

  assign sample_n_o   = sample_n_q;
  assign start_lead_o = start_lead_q;

`ifndef SYNTHESIS
  a_one_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {load_q, step_q, slew_q, inc_set_q, slew_stop_q}
  ))
  else $error("bg_host_regs: two time-base commands in one cycle");
  a_div_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_q >= BG_DIV_W'(BG_DIV_MIN))
  else $error("bg_host_regs: strobe divider below its minimum");
  a_pps_width_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pps_width_q != '0)
  else $error("bg_host_regs: PPS width of zero");
  a_pps_offset_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pps_offset_ns_q < NsPerSecond)
  else $error("bg_host_regs: PPS offset of a second or more");
`endif

endmodule

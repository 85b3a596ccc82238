// Acquisition registers of bg_host (0x0400 to 0x05FF) and the handoff engine. The settings drive
// bg_acq directly, with START, STOP and REARM as one-cycle strobes, and the peak table reads
// straight from its status. A HANDOFF write that passes the slot checks claims the slot, asks
// bg_acq for the projected start, writes start, code and enable into the slot's shadow and then
// requests the slot's commit, so the handoff ends in an ordinary commit.
module bg_host_acq
  import bg_host_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG        = bg_pkg::BG_CFG_DEFAULT,
    parameter type             acq_cfg_t  = bg_pkg::bg_acq_cfg_t,
    parameter type             acq_stat_t = bg_pkg::bg_acq_stat_t,
    parameter type             hreq_t     = bg_pkg::bg_handoff_req_t,
    parameter type             hrsp_t     = bg_pkg::bg_handoff_t
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   bus_valid_i,
    input  bg_host_req_t                                           bus_req_i,
    output logic                                                   rsp_valid_o,
    output bg_host_rsp_t                                           rsp_o,
    output acq_cfg_t                                               acq_cfg_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The event pulses of the status go to the interrupt block instead
    input  acq_stat_t                                              acq_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                   hreq_valid_o,
    input  logic                                                   hreq_ready_i,
    output hreq_t                                                  hreq_o,
    input  logic                                                   hrsp_valid_i,
    output logic                                                   hrsp_ready_o,
    input  hrsp_t                                                  hrsp_i,
    input  logic         [                   bg_pkg::BG_SLOTS-1:0] slot_enabled_i,
    input  logic         [                   bg_pkg::BG_SLOTS-1:0] slot_pending_i,
    input  logic         [                   bg_pkg::BG_SLOTS-1:0] slot_configured_i,
    output logic                                                   claim_o,
    output logic         [                  bg_pkg::BG_SLOT_W-1:0] claim_slot_o,
    output logic                                                   ram_req_o,
    input  logic                                                   ram_gnt_i,
    output logic                                                   ram_we_o,
    output logic         [bg_pkg::BG_SLOT_W+bg_pkg::BG_WORD_W-1:0] ram_addr_o,
    output logic         [                           RegDataW-1:0] ram_wdata_o,
    input  logic         [                           RegDataW-1:0] ram_rdata_i,
    output logic                                                   commit_req_o,
    output logic                                                   refused_o
);

  import bg_pkg::*;

  localparam int unsigned Taps = BG_LANES;

  localparam int unsigned WordAddrW = 7;

  // Word addresses within the block (byte address [8:2])
  localparam logic [WordAddrW-1:0] AddrCtrl = 7'h00;
  localparam logic [WordAddrW-1:0] AddrGri = 7'h01;
  localparam logic [WordAddrW-1:0] AddrGriFrac = 7'h02;
  localparam logic [WordAddrW-1:0] AddrFolds = 7'h03;
  localparam logic [WordAddrW-1:0] AddrCodeM = 7'h04;
  localparam logic [WordAddrW-1:0] AddrCodeS = 7'h05;
  localparam logic [WordAddrW-1:0] AddrStatus = 7'h06;
  localparam logic [WordAddrW-1:0] AddrPulses = 7'h07;
  localparam logic [WordAddrW-1:0] AddrTap = 7'h10;
  localparam logic [WordAddrW-1:0] AddrPeak = 7'h20;
  localparam logic [WordAddrW-1:0] AddrPeakPass = 7'h40;
  localparam logic [WordAddrW-1:0] AddrPeakGri = 7'h41;
  localparam logic [WordAddrW-1:0] AddrPeakGriFrac = 7'h42;
  localparam logic [WordAddrW-1:0] AddrPeakOriginLo = 7'h43;
  localparam logic [WordAddrW-1:0] AddrPeakOriginHi = 7'h44;
  localparam logic [WordAddrW-1:0] AddrHandoff = 7'h48;
  localparam logic [WordAddrW-1:0] AddrHandoffLead = 7'h49;
  localparam logic [WordAddrW-1:0] AddrHandoffStatus = 7'h4A;

  // Refusal causes shown in HANDOFF_STATUS
  localparam logic [1:0] CauseHost = 2'd0;
  localparam logic [1:0] CauseAcq = 2'd1;

  // Settings
  logic [1:0] taps_q;
  logic [23:0] gri_q;
  logic [31:0] gri_frac_q;
  logic [6:0] folds_q;
  logic [31:0] code_m_q;
  logic [31:0] code_s_q;
  logic [4:0] pulses_q;
  logic [15:0] spacing_q;
  logic [Taps-1:0][31:0] tap_q;
  logic [23:0] lead_q;
  logic start_q;
  logic stop_q;
  logic rearm_q;

  // Handoff state
  typedef enum logic [2:0] {
    HoIdle,
    HoReq,
    HoRsp,
    HoRead,
    HoWrite,
    HoCommit
  } ho_state_e;

  ho_state_e ho_state_q;
  logic [BG_SLOT_W-1:0] ho_slot_q;
  logic [15:0] ho_pass_q;
  logic [2:0] ho_peak_q;
  logic [23:0] ho_lead_q;
  bg_stime_t ho_start_q;
  logic [31:0] ho_code_q;
  logic [2:0] ho_word_q;
  logic [31:0] ho_ctrl_q;
  logic ho_read_pend_q;
  logic st_refused_q;
  logic st_committed_q;
  logic [1:0] st_cause_q;
  logic [BG_SLOT_W-1:0] st_slot_q;

  // Access decode
  logic sel;
  logic wr;
  logic [WordAddrW-1:0] word;
  logic [RegDataW-1:0] wdata;
  logic hit;
  logic [RegDataW-1:0] rdata;
  logic wr_ok;
  bg_acq_peak_t peak;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_ACQ;
  assign wr = bus_req_i.write;
  assign word = bus_req_i.addr[WordAddrW+1:2];
  assign wdata = bus_req_i.wdata;
  assign peak = acq_stat_i.peaks[word[4:2]];

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    if (word >= AddrTap && word < AddrTap + WordAddrW'(Taps)) begin
      rdata = tap_q[word[3:0]];
    end else if (word >= AddrPeak && word < AddrPeak + WordAddrW'(4 * BG_PEAKS)) begin
      unique case (word[1:0])
        2'd0: rdata = 32'(peak.offset);
        2'd1: rdata = {30'b0, peak.valid, peak.code_set};
        2'd2: rdata = peak.energy[31:0];
        default: rdata = peak.energy[63:32];
      endcase
    end else begin
      unique case (word)
        AddrCtrl: rdata = {22'b0, taps_q, 8'b0};
        AddrGri: rdata = {8'b0, gri_q};
        AddrGriFrac: rdata = gri_frac_q;
        AddrFolds: rdata = {25'b0, folds_q};
        AddrCodeM: rdata = code_m_q;
        AddrCodeS: rdata = code_s_q;
        AddrStatus: begin
          rdata = {acq_stat_i.pass, 13'b0, acq_stat_i.err_depth, acq_stat_i.done, acq_stat_i.busy};
        end
        AddrPulses: rdata = {spacing_q, 11'b0, pulses_q};
        AddrPeakPass: rdata = {16'b0, acq_stat_i.peak_pass};
        AddrPeakGri: rdata = {8'b0, acq_stat_i.peak_gri};
        AddrPeakGriFrac: rdata = acq_stat_i.peak_gri_frac;
        AddrPeakOriginLo: rdata = acq_stat_i.peak_origin[31:0];
        AddrPeakOriginHi: rdata = acq_stat_i.peak_origin[63:32];
        AddrHandoff: rdata = '0;
        AddrHandoffLead: rdata = {8'b0, lead_q};
        AddrHandoffStatus: begin
          rdata = {
            19'b0, st_slot_q, 3'b0, st_cause_q, st_committed_q, st_refused_q, ho_state_q != HoIdle
          };
        end
        default: hit = 1'b0;
      endcase
    end
  end

  assign wr_ok = sel && wr && hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= sel;
      if (sel) begin
        rsp_o.err   <= !hit;
        rsp_o.rdata <= (hit && !wr) ? rdata : '0;
      end
    end
  end

  // Register writes and strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q <= '0;
      gri_q <= '0;
      gri_frac_q <= '0;
      folds_q <= '0;
      code_m_q <= '0;
      code_s_q <= '0;
      pulses_q <= '0;
      spacing_q <= '0;
      tap_q <= '0;
      lead_q <= 24'd2200;
      start_q <= 1'b0;
      stop_q <= 1'b0;
      rearm_q <= 1'b0;
    end else begin
      start_q <= wr_ok && word == AddrCtrl && wdata[0];
      stop_q  <= wr_ok && word == AddrCtrl && wdata[1];
      rearm_q <= wr_ok && word == AddrCtrl && wdata[2];
      if (wr_ok) begin
        if (word >= AddrTap && word < AddrTap + WordAddrW'(Taps)) begin
          tap_q[word[3:0]] <= wdata;
        end
        unique case (word)
          AddrCtrl: taps_q <= wdata[9:8];
          AddrGri: gri_q <= wdata[23:0];
          AddrGriFrac: gri_frac_q <= wdata;
          AddrFolds: folds_q <= wdata[6:0];
          AddrCodeM: code_m_q <= wdata;
          AddrCodeS: code_s_q <= wdata;
          AddrPulses: begin
            pulses_q  <= wdata[4:0];
            spacing_q <= wdata[31:16];
          end
          AddrHandoffLead: lead_q <= wdata[23:0];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    acq_cfg_o = '0;
    acq_cfg_o.start = start_q;
    acq_cfg_o.stop = stop_q;
    acq_cfg_o.rearm = rearm_q;
    acq_cfg_o.mode = (taps_q == 2'd3) ? BG_ACQ_SUM4 : bg_acq_mode_e'(taps_q);
    acq_cfg_o.gri = gri_q;
    acq_cfg_o.gri_frac = gri_frac_q;
    acq_cfg_o.folds = folds_q;
    acq_cfg_o.pulses = pulses_q;
    acq_cfg_o.spacing = spacing_q;
    acq_cfg_o.code_ma = code_m_q[15:0];
    acq_cfg_o.code_mb = code_m_q[31:16];
    acq_cfg_o.code_sa = code_s_q[15:0];
    acq_cfg_o.code_sb = code_s_q[31:16];
    acq_cfg_o.taps = tap_q;
  end

  // Handoff checks at the HANDOFF write
  logic ho_write;
  logic [BG_SLOT_W-1:0] ho_new_slot;
  logic ho_slot_ok;
  logic ho_pass;
  logic ho_answer;
  logic ho_word_take;
  logic ho_last_word;

  assign ho_write = wr_ok && word == AddrHandoff;
  assign ho_new_slot = wdata[28:24];
  assign ho_slot_ok = WordAddrW'(ho_new_slot) < CFG.num_slots && !slot_enabled_i[ho_new_slot]
      && !slot_pending_i[ho_new_slot] && slot_configured_i[ho_new_slot];
  assign ho_pass = ho_write && ho_state_q == HoIdle && ho_slot_ok;
  assign ho_answer = hrsp_valid_i && hrsp_ready_o;

  // Shadow writes: CTRL with ENABLE set, then START_LO, START_HI, START_FRAC and CODE
  logic [BG_WORD_W-1:0] ho_word_index;
  logic [ RegDataW-1:0] ho_word_data;

  always_comb begin
    unique case (ho_word_q)
      3'd0: begin
        ho_word_index = BG_SW_CTRL;
        ho_word_data  = ho_ctrl_q | 32'd1;
      end
      3'd1: begin
        ho_word_index = BG_SW_START_LO;
        ho_word_data  = ho_start_q.n[31:0];
      end
      3'd2: begin
        ho_word_index = BG_SW_START_HI;
        ho_word_data  = ho_start_q.n[63:32];
      end
      3'd3: begin
        ho_word_index = BG_SW_START_FRAC;
        ho_word_data  = ho_start_q.frac;
      end
      default: begin
        ho_word_index = BG_SW_CODE;
        ho_word_data  = ho_code_q;
      end
    endcase
  end

  assign ram_req_o = (ho_state_q == HoRead && !ho_read_pend_q) || ho_state_q == HoWrite;
  assign ram_we_o = ho_state_q == HoWrite;
  assign ram_addr_o = {ho_slot_q, ho_state_q == HoWrite ? ho_word_index : BG_SW_CTRL};
  assign ram_wdata_o = ho_word_data;
  assign ho_word_take = ho_state_q == HoWrite && ram_gnt_i;
  assign ho_last_word = ho_word_q == 3'd4;

  // The CTRL read data follows the granted request by one cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_state_q <= HoIdle;
      ho_slot_q <= '0;
      ho_pass_q <= '0;
      ho_peak_q <= '0;
      ho_lead_q <= '0;
      ho_start_q <= '0;
      ho_code_q <= '0;
      ho_word_q <= '0;
      ho_ctrl_q <= '0;
      ho_read_pend_q <= 1'b0;
      st_refused_q <= 1'b0;
      st_committed_q <= 1'b0;
      st_cause_q <= CauseHost;
      st_slot_q <= '0;
    end else begin
      ho_read_pend_q <= ho_state_q == HoRead && ram_req_o && ram_gnt_i;
      if (ho_write) begin
        st_slot_q <= ho_new_slot;
        st_refused_q <= !ho_pass;
        st_committed_q <= 1'b0;
        st_cause_q <= CauseHost;
      end
      unique case (ho_state_q)
        HoIdle: begin
          if (ho_pass) begin
            ho_state_q <= HoReq;
            ho_slot_q  <= ho_new_slot;
            ho_pass_q  <= wdata[15:0];
            ho_peak_q  <= wdata[18:16];
            ho_lead_q  <= lead_q;
          end
        end
        HoReq: begin
          if (hreq_ready_i) begin
            ho_state_q <= HoRsp;
          end
        end
        HoRsp: begin
          if (ho_answer) begin
            if (hrsp_i.ok) begin
              ho_state_q <= HoRead;
              ho_start_q <= hrsp_i.start;
              ho_code_q  <= {hrsp_i.code_b, hrsp_i.code_a};
            end else begin
              ho_state_q <= HoIdle;
              if (!ho_write) begin
                st_slot_q <= ho_slot_q;
                st_refused_q <= 1'b1;
                st_committed_q <= 1'b0;
                st_cause_q <= CauseAcq;
              end
            end
          end
        end
        HoRead: begin
          if (ho_read_pend_q) begin
            ho_ctrl_q  <= ram_rdata_i;
            ho_state_q <= HoWrite;
            ho_word_q  <= '0;
          end
        end
        HoWrite: begin
          if (ho_word_take) begin
            ho_word_q <= ho_word_q + 1'b1;
            if (ho_last_word) begin
              ho_state_q <= HoCommit;
            end
          end
        end
        HoCommit: begin
          ho_state_q <= HoIdle;
          if (!ho_write) begin
            st_slot_q <= ho_slot_q;
            st_refused_q <= 1'b0;
            st_committed_q <= 1'b1;
            st_cause_q <= CauseHost;
          end
        end
        default: ho_state_q <= HoIdle;
      endcase
    end
  end

  always_comb begin
    hreq_o = '0;
    hreq_o.pass = ho_pass_q;
    hreq_o.peak = ho_peak_q;
    hreq_o.slot = ho_slot_q;
    hreq_o.lead = ho_lead_q;
  end

  assign hreq_valid_o = ho_state_q == HoReq;
  assign hrsp_ready_o = rst_ni && ho_state_q == HoRsp;
  assign claim_o = ho_state_q != HoIdle;
  assign claim_slot_o = ho_slot_q;
  assign commit_req_o = ho_state_q == HoCommit;

  // A refusal at the write, or an answer with ok = 0
  assign refused_o = (ho_write && !ho_pass) || (ho_answer && !hrsp_i.ok);

`ifndef SYNTHESIS
  a_hreq_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hreq_valid_o && !hreq_ready_i |=> hreq_valid_o && $stable(
      hreq_o
  ))
  else $error("bg_host_acq: handoff request changed or dropped while it waited");
  a_hrsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hrsp_valid_i |-> ho_state_q == HoRsp)
  else $error("handoff answer without a request");
  a_hrsp_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ho_answer |-> hrsp_i.slot == ho_slot_q)
  else $error("handoff answer for another slot");
  a_no_hrsp_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !hrsp_valid_i)
  else $error("bg_host_acq: handoff answer during reset");
  a_claimed_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_o |-> !slot_enabled_i[ho_slot_q] && !slot_pending_i[ho_slot_q])
  else $error("claimed slot became enabled or pending during the handoff");
  a_strobes_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q |=> !start_q)
  else $error("bg_host_acq: start strobe longer than one cycle");
`endif

endmodule

// Interrupt registers of bg_host: sticky causes, per-slot lock, slip and commit events, and the
// interrupt output. A hardware set and a software clear in one cycle leave the bit set.
module bg_host_irq
  import bg_host_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   bus_valid_i,
    input  bg_host_req_t                           bus_req_i,
    output logic                                   rsp_valid_o,
    output bg_host_rsp_t                           rsp_o,
    input  logic            [bg_pkg::BG_SLOTS-1:0] lock_event_i,
    input  logic            [bg_pkg::BG_SLOTS-1:0] slip_event_i,
    input  logic            [bg_pkg::BG_SLOTS-1:0] lock_state_i,
    input  logic            [bg_pkg::BG_SLOTS-1:0] commit_err_i,
    input  logic                                   ring_thresh_i,
    input  logic                                   ring_err_i,
    input  logic                                   ring_ovf_i,
    input  logic                                   acq_done_i,
    input  logic                                   acq_refused_i,
    input  logic                                   handoff_refused_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot of an error pulse is not recorded
    input  bg_pkg::bg_err_t                        tbase_err_i,
    input  bg_pkg::bg_err_t                        sched_err_i,
    input  bg_pkg::bg_err_t                        corr_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   irq_o
);

  import bg_pkg::*;

  localparam int unsigned IrqBits = 13;
  localparam int unsigned BitLock = 0;
  localparam int unsigned BitSlip = 1;
  localparam int unsigned BitRingThresh = 2;
  localparam int unsigned BitRingErr = 3;
  localparam int unsigned BitRingOvf = 4;
  localparam int unsigned BitAcqDone = 5;
  localparam int unsigned BitAdcFrame = 6;
  localparam int unsigned BitLostWindow = 7;
  localparam int unsigned BitLateUpdate = 8;
  localparam int unsigned BitCommitRefused = 9;
  localparam int unsigned BitHandoffRefused = 10;
  localparam int unsigned BitPpsSkip = 11;
  localparam int unsigned BitAcqRefused = 12;

  localparam int unsigned WordAddrW = 6;

  localparam logic [WordAddrW-1:0] AddrStatus = 6'h00;
  localparam logic [WordAddrW-1:0] AddrEnable = 6'h01;
  localparam logic [WordAddrW-1:0] AddrLockEvent = 6'h02;
  localparam logic [WordAddrW-1:0] AddrLockMask = 6'h03;
  localparam logic [WordAddrW-1:0] AddrSlipEvent = 6'h04;
  localparam logic [WordAddrW-1:0] AddrSlipMask = 6'h05;
  localparam logic [WordAddrW-1:0] AddrCommitErr = 6'h06;
  localparam logic [WordAddrW-1:0] AddrLockState = 6'h07;

  logic [ IrqBits-1:0] sticky_q;
  logic [ IrqBits-1:0] enable_q;
  logic [BG_SLOTS-1:0] lock_event_q;
  logic [BG_SLOTS-1:0] lock_mask_q;
  logic [BG_SLOTS-1:0] slip_event_q;
  logic [BG_SLOTS-1:0] slip_mask_q;
  logic [BG_SLOTS-1:0] commit_err_q;
  logic [ IrqBits-1:0] status;
  logic [ IrqBits-1:0] sticky_set;

  // Status view
  always_comb begin
    status = sticky_q;
    status[BitLock] = |(lock_event_q & lock_mask_q);
    status[BitSlip] = |(slip_event_q & slip_mask_q);
  end

  always_comb begin
    sticky_set = '0;
    sticky_set[BitRingThresh] = ring_thresh_i;
    sticky_set[BitRingErr] = ring_err_i;
    sticky_set[BitRingOvf] = ring_ovf_i;
    sticky_set[BitAdcFrame] = tbase_err_i.adc_frame || sched_err_i.adc_frame
        || corr_err_i.adc_frame;
    sticky_set[BitLostWindow] = tbase_err_i.lost_window || sched_err_i.lost_window
        || corr_err_i.lost_window || tbase_err_i.queue_full || sched_err_i.queue_full
        || corr_err_i.queue_full;
    sticky_set[BitLateUpdate] = tbase_err_i.late_update || sched_err_i.late_update
        || corr_err_i.late_update;
    sticky_set[BitCommitRefused] = |commit_err_i;
    sticky_set[BitAcqDone] = acq_done_i;
    sticky_set[BitHandoffRefused] = handoff_refused_i;
    sticky_set[BitPpsSkip] = tbase_err_i.pps_skip || sched_err_i.pps_skip || corr_err_i.pps_skip;
    sticky_set[BitAcqRefused] = acq_refused_i;
  end

  // Access
  logic sel;
  logic wr;
  logic [WordAddrW-1:0] word;
  logic [RegDataW-1:0] wdata;
  logic hit;
  logic [RegDataW-1:0] rdata;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_IRQ;
  assign wr = bus_req_i.write;
  assign word = bus_req_i.addr[WordAddrW+1:2];
  assign wdata = bus_req_i.wdata;

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (word)
      AddrStatus: rdata = 32'(status);
      AddrEnable: rdata = 32'(enable_q);
      AddrLockEvent: rdata = 32'(lock_event_q);
      AddrLockMask: rdata = 32'(lock_mask_q);
      AddrSlipEvent: rdata = 32'(slip_event_q);
      AddrSlipMask: rdata = 32'(slip_mask_q);
      AddrCommitErr: rdata = 32'(commit_err_q);
      AddrLockState: rdata = 32'(lock_state_i);
      default: hit = 1'b0;
    endcase
  end

  function automatic logic [31:0] w1c(logic [31:0] value, logic [31:0] set, logic clear,
                                      logic [31:0] mask);
    return set | (value & ~(clear ? mask : '0));
  endfunction

  logic wr_ok;
  assign wr_ok = sel && wr && hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      sticky_q <= '0;
      enable_q <= '0;
      lock_event_q <= '0;
      lock_mask_q <= '0;
      slip_event_q <= '0;
      slip_mask_q <= '0;
      commit_err_q <= '0;
      irq_o <= 1'b0;
    end else begin
      rsp_valid_o <= sel;
      if (sel) begin
        rsp_o.err   <= !hit;
        rsp_o.rdata <= (hit && !wr) ? rdata : '0;
      end
      sticky_q <= IrqBits'(w1c(
          32'(sticky_q), 32'(sticky_set), wr_ok && word == AddrStatus, wdata & ~32'h3
      ));
      lock_event_q <= w1c(lock_event_q, lock_event_i, wr_ok && word == AddrLockEvent, wdata);
      slip_event_q <= w1c(slip_event_q, slip_event_i, wr_ok && word == AddrSlipEvent, wdata);
      commit_err_q <= w1c(commit_err_q, commit_err_i, wr_ok && word == AddrCommitErr, wdata);
      if (wr_ok && word == AddrEnable) begin
        enable_q <= wdata[IrqBits-1:0];
      end
      if (wr_ok && word == AddrLockMask) begin
        lock_mask_q <= wdata;
      end
      if (wr_ok && word == AddrSlipMask) begin
        slip_mask_q <= wdata;
      end
      irq_o <= |(status & enable_q);
    end
  end

`ifndef SYNTHESIS
  a_irq_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(|(status & enable_q)))
  else $error("bg_host_irq: irq_o does not follow the enabled status");
  a_event_bits_not_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sticky_q[1:0] == 2'b00)
  else $error("bg_host_irq: event bit 0 or 1 held in the sticky status");
`endif

endmodule

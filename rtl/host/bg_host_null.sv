// Adaptive nulling registers of bg_host. The settings go to bg_null, which takes them at its
// block ends; the status, the counters and the snapshot come from bg_null's status port and from
// the weight beats of bg_track. Every access is answered one cycle later, like the plain
// registers. Without the E channel the block reads zero and ignores writes.
module bg_host_null
  import bg_host_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG         = bg_pkg::BG_CFG_DEFAULT,
    parameter type             null_cfg_t  = bg_pkg::bg_null_cfg_t,
    parameter type             null_stat_t = bg_pkg::bg_null_stat_t,
    parameter type             null_u_t    = bg_pkg::bg_null_u_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         bus_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block decodes the word address [7:2]
    input  bg_host_req_t bus_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         rsp_valid_o,
    output bg_host_rsp_t rsp_o,
    output null_cfg_t    null_cfg_o,
    input  null_stat_t   null_stat_i,
    input  logic         nullu_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fallback bit is counted here; the weights go to the slot status
    input  null_u_t      nullu_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bg_pkg::*;

  localparam int unsigned RWords = 9;
  localparam logic [4:0] BlockMin = 5'(BG_NULL_BLOCK_MIN);
  localparam logic [4:0] BlockMax = 5'(BG_NULL_BLOCK_MAX);

  // The gate is on at reset, so that every tracked slot, and with it every NULL slot's own
  // station, is left out of R
  localparam logic [15:0] ThreshReset = 16'd0;
  localparam logic [11:0] TailReset = 12'd400;
  localparam logic GateEnReset = 1'b1;

  // Word addresses within the block (byte address [7:2])
  localparam logic [5:0] AddrMode = 6'h00;
  localparam logic [5:0] AddrBlock = 6'h01;
  localparam logic [5:0] AddrLoad = 6'h02;
  localparam logic [5:0] AddrAvg = 6'h03;
  localparam logic [5:0] AddrMin = 6'h04;
  localparam logic [5:0] AddrGate = 6'h05;
  localparam logic [5:0] AddrStatus = 6'h06;
  localparam logic [5:0] AddrLast = 6'h07;
  localparam logic [5:0] AddrSatCount = 6'h08;
  localparam logic [5:0] AddrSkipCount = 6'h09;
  localparam logic [5:0] AddrFallbackCount = 6'h0A;
  localparam logic [5:0] AddrPubCount = 6'h0B;
  localparam logic [5:0] AddrSnap = 6'h0C;
  localparam logic [5:0] AddrR = 6'h10;
  localparam logic [5:0] AddrMDiag01 = 6'h1C;
  localparam logic [5:0] AddrMDiag2 = 6'h1D;
  localparam logic [5:0] AddrMOff = 6'h1E;
  localparam logic [5:0] AddrMLast = 6'h21;

  // Settings with their reset values
  logic [1:0] mode_q;
  logic [4:0] block_q;
  logic [3:0] shift_q;
  logic [3:0] load_q;
  logic [5:0] den_e_q;
  logic [3:0] avg_q;
  logic [16:0] min_q;
  logic [15:0] thresh_q;
  logic [11:0] tail_q;
  logic gate_en_q;

  // Status, counters and snapshot
  logic last_ident_q;
  logic last_sat_q;
  logic [BG_IDX_W-1:0] last_m_q;
  logic [31:0] sat_count_q;
  logic [31:0] skip_count_q;
  logic [31:0] fallback_count_q;
  logic [31:0] pub_count_q;
  logic [RWords-1:0][31:0] snap_r_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the snapshot shows every field of the matrix but k
  bg_null_mat_t snap_m_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Access decode
  logic sel;
  logic wr;
  logic [5:0] word;
  /* verilator lint_off UNUSEDSIGNAL */  // no field holds bits [30:28]
  logic [31:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hit;
  logic refuse;
  logic [31:0] rdata;
  logic wr_ok;
  logic [RWords-1:0][31:0] snap_r_in;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_NULL;
  assign wr = bus_req_i.write;
  assign word = bus_req_i.addr[7:2];
  assign wdata = bus_req_i.wdata;

  always_comb begin
    hit = 1'b1;
    refuse = 1'b0;
    rdata = '0;
    // Snapshot words selected by comparison, because neither array is a power of two long
    if (word >= AddrR && word < AddrR + 6'(RWords)) begin
      for (int k = 0; k < RWords; k++) begin
        if (word == AddrR + 6'(k)) rdata = snap_r_q[k];
      end
    end else if (word >= AddrMOff && word < AddrMOff + 6'(BG_CHANS)) begin
      for (int c = 0; c < BG_CHANS; c++) begin
        if (word == AddrMOff + 6'(c)) rdata = {snap_m_q.off[c].im, snap_m_q.off[c].re};
      end
    end else begin
      unique case (word)
        AddrMode: begin
          rdata  = {30'b0, mode_q};
          refuse = wr && wdata[1:0] == 2'd3;
        end
        AddrBlock: begin
          rdata  = {20'b0, shift_q, 3'b0, block_q};
          refuse = wr && (wdata[4:0] < BlockMin || wdata[4:0] > BlockMax);
        end
        AddrLoad: rdata = {18'b0, den_e_q, 4'b0, load_q};
        AddrAvg: rdata = {28'b0, avg_q};
        AddrMin: rdata = {15'b0, min_q};
        AddrGate: rdata = {gate_en_q, 3'b0, tail_q, thresh_q};
        AddrStatus: begin
          rdata = {
            12'b0, null_stat_i.r_exp, 2'b0, null_stat_i.m_exp, 6'b0, last_sat_q, last_ident_q
          };
        end
        AddrLast: rdata = last_m_q;
        AddrSatCount: rdata = sat_count_q;
        AddrSkipCount: rdata = skip_count_q;
        AddrFallbackCount: rdata = fallback_count_q;
        AddrPubCount: rdata = pub_count_q;
        AddrSnap: ;
        AddrMDiag01: rdata = {snap_m_q.diag[1], snap_m_q.diag[0]};
        AddrMDiag2: rdata = {14'b0, snap_m_q.sat, snap_m_q.ident, snap_m_q.diag[2]};
        AddrMLast: rdata = snap_m_q.m_last;
        default: hit = 1'b0;
      endcase
    end
    if (!CFG.e_en) begin
      refuse = 1'b0;
      rdata  = '0;
    end
  end

  assign wr_ok = CFG.e_en && sel && wr && hit && !refuse;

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

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= BG_NULL_OFF;
      block_q <= 5'd12;
      shift_q <= 4'd2;
      load_q <= 4'd8;
      den_e_q <= 6'd16;
      avg_q <= 4'd4;
      min_q <= 17'd128;
      thresh_q <= ThreshReset;
      tail_q <= TailReset;
      gate_en_q <= GateEnReset;
    end else if (wr_ok) begin
      unique case (word)
        AddrMode: mode_q <= wdata[1:0];
        AddrBlock: begin
          block_q <= wdata[4:0];
          shift_q <= wdata[11:8];
        end
        AddrLoad: begin
          load_q  <= wdata[3:0];
          den_e_q <= wdata[13:8];
        end
        AddrAvg:  avg_q <= wdata[3:0];
        AddrMin:  min_q <= wdata[16:0];
        AddrGate: begin
          thresh_q  <= wdata[15:0];
          tail_q    <= wdata[27:16];
          gate_en_q <= wdata[31];
        end
        default:  ;
      endcase
    end
  end

  always_comb begin
    null_cfg_o = '0;
    if (CFG.e_en) begin
      null_cfg_o.mode = bg_null_mode_e'(mode_q);
      null_cfg_o.b = block_q;
      null_cfg_o.shift = shift_q;
      null_cfg_o.l = load_q;
      null_cfg_o.den_e = den_e_q;
      null_cfg_o.k = avg_q;
      null_cfg_o.min = min_q;
      null_cfg_o.gate_en = gate_en_q;
      null_cfg_o.thresh = thresh_q;
      null_cfg_o.tail = tail_q;
    end
  end

  // Counters
  function automatic logic [31:0] count_next(logic [31:0] value, logic clear, logic inc);
    logic [32:0] sum;
    if (clear) begin
      return {31'b0, inc};
    end
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic fallback_inc;
  assign fallback_inc = nullu_valid_i && nullu_i.fallback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_count_q <= '0;
      skip_count_q <= '0;
      fallback_count_q <= '0;
      pub_count_q <= '0;
    end else if (CFG.e_en) begin
      sat_count_q <= count_next(sat_count_q, wr_ok && word == AddrSatCount, null_stat_i.sat_evt);
      skip_count_q <= count_next(
          skip_count_q, wr_ok && word == AddrSkipCount, null_stat_i.skip_evt
      );
      fallback_count_q <= count_next(
          fallback_count_q, wr_ok && word == AddrFallbackCount, fallback_inc
      );
      pub_count_q <= count_next(pub_count_q, wr_ok && word == AddrPubCount, null_stat_i.pub_evt);
    end
  end

  // Last publication and snapshot
  always_comb begin
    for (int c = 0; c < BG_CHANS; c++) begin
      snap_r_in[c] = null_stat_i.r_diag[c];
      snap_r_in[BG_CHANS+2*c] = null_stat_i.r_off[c].re;
      snap_r_in[BG_CHANS+2*c+1] = null_stat_i.r_off[c].im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ident_q <= 1'b0;
      last_sat_q <= 1'b0;
      last_m_q <= '0;
      snap_r_q <= '0;
      snap_m_q <= '0;
    end else if (CFG.e_en) begin
      if (null_stat_i.pub_evt) begin
        last_ident_q <= null_stat_i.mat.ident;
        last_sat_q <= null_stat_i.mat.sat;
        last_m_q <= null_stat_i.mat.m_last;
      end
      if (wr_ok && word == AddrSnap) begin
        snap_r_q <= snap_r_in;
        snap_m_q <= null_stat_i.mat;
      end
    end
  end

`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_q != 2'd3)
  else $error("bg_host_null: mode 3 was stored");
  a_block_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_q >= BlockMin && block_q <= BlockMax)
  else $error("bg_host_null: block exponent outside its range was stored");
  a_req_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel |-> bus_req_i.addr[15:8] == 8'h09)
  else $error("bg_host_null: access outside the nulling page");
`endif

endmodule

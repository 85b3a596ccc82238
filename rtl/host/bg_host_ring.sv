// Ring writer of bg_host. Records from the two record ports pass one-record input registers into
// an 8-record FIFO, and the pointer logic turns the FIFO head into one aligned 4-beat burst, a
// counted drop or a discard. The ports are always ready, so a full FIFO drops instead of
// stalling tracking. The ring registers (0x300) are served here too.
module bg_host_ring
  import bg_host_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG   = bg_pkg::BG_CFG_DEFAULT,
    parameter type             rec_t = bg_pkg::bg_rec_t
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The record readies and bready follow the synchronized reset directly
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              bus_valid_i,
    input  bg_host_req_t                      bus_req_i,
    output logic                              rsp_valid_o,
    output bg_host_rsp_t                      rsp_o,
    input  logic                              rec_valid_i,
    output logic                              rec_ready_o,
    input  rec_t                              rec_i,
    input  logic                              pulse_rec_valid_i,
    output logic                              pulse_rec_ready_o,
    input  rec_t                              pulse_rec_i,
    output logic         [        AxiIdW-1:0] m_axi_awid,
    output logic         [CFG.axi_addr_w-1:0] m_axi_awaddr,
    output logic         [               7:0] m_axi_awlen,
    output logic         [               2:0] m_axi_awsize,
    output logic         [               1:0] m_axi_awburst,
    output logic         [               3:0] m_axi_awcache,
    output logic         [               2:0] m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic         [      AxiDataW-1:0] m_axi_wdata,
    output logic         [      AxiStrbW-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only ID 0 is ever issued; the assertions check the returned ID
    input  logic         [        AxiIdW-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [               1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    output logic                              thresh_o,
    output logic                              err_o,
    output logic                              ovf_o
);

  localparam int unsigned AddrW = int'(CFG.axi_addr_w);
  localparam int unsigned RecW = bg_pkg::BG_REC_W;
  localparam int unsigned BeatW = 64;
  localparam int unsigned Beats = RecW / BeatW;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned MaxFlight = 4;
  localparam int unsigned FlightW = $clog2(MaxFlight + 1);
  localparam int unsigned SizeMax = 20;
  localparam int unsigned DroppedBit = 41;
  localparam int unsigned RecLog2 = 5;

  localparam int unsigned WordAddrW = 6;

  localparam logic [WordAddrW-1:0] AddrBaseLo = 6'h00;
  localparam logic [WordAddrW-1:0] AddrBaseHi = 6'h01;
  localparam logic [WordAddrW-1:0] AddrSize = 6'h02;
  localparam logic [WordAddrW-1:0] AddrCtrl = 6'h03;
  localparam logic [WordAddrW-1:0] AddrWr = 6'h04;
  localparam logic [WordAddrW-1:0] AddrRd = 6'h05;
  localparam logic [WordAddrW-1:0] AddrThresh = 6'h06;
  localparam logic [WordAddrW-1:0] AddrFullDrop = 6'h07;
  localparam logic [WordAddrW-1:0] AddrOvfDrop = 6'h08;
  localparam logic [WordAddrW-1:0] AddrErrDrop = 6'h09;
  localparam logic [WordAddrW-1:0] AddrStatus = 6'h0A;

  // Registers
  logic [AddrW-1:RecLog2] base_q;
  logic [4:0] size_q;
  logic enable_q;
  logic [31:0] rd_q;
  logic [31:0] thresh_q;
  logic [31:0] full_drop_q;
  logic [31:0] ovf_drop_q;
  logic [31:0] err_drop_q;

  logic [31:0] wr_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // The ring offset uses the low 20 bits, the largest ring size
  logic [31:0] next_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FlightW-1:0] flight;
  logic stopped;

  // Input registers and arbitration
  logic a_full_q;
  logic b_full_q;
  rec_t a_q;
  rec_t b_q;
  logic turn_b_q;
  logic move_a;
  logic move_b;
  logic moving;
  rec_t move_rec;
  logic in_a;
  logic in_b;
  logic fifo_in_ready;
  logic fifo_push;
  logic [1:0] ovf_inc;

  assign rec_ready_o = rst_ni;
  assign pulse_rec_ready_o = rst_ni;
  assign in_a = rec_valid_i && rec_ready_o;
  assign in_b = CFG.ppm_en && pulse_rec_valid_i && pulse_rec_ready_o;

  assign move_a = a_full_q && (!b_full_q || !turn_b_q);
  assign move_b = b_full_q && !move_a;
  assign moving = move_a || move_b;
  assign move_rec = move_a ? a_q : b_q;
  assign fifo_push = moving && fifo_in_ready;

  // A record lost on the way in marks the next record that enters the FIFO
  logic in_mark_q;
  rec_t push_rec;

  always_comb begin
    push_rec = move_rec;
    push_rec[DroppedBit] = move_rec[DroppedBit] || in_mark_q;
  end

  // Drops: a record meeting its own full input register, and a move into a full FIFO
  assign ovf_inc = 2'(in_a && a_full_q && !move_a) + 2'(in_b && b_full_q && !move_b)
      + 2'(moving && !fifo_in_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_full_q  <= 1'b0;
      b_full_q  <= 1'b0;
      turn_b_q  <= 1'b0;
      in_mark_q <= 1'b0;
    end else begin
      in_mark_q <= (in_mark_q && !fifo_push) || ovf_inc != '0;
      a_full_q  <= in_a || (a_full_q && !move_a);
      b_full_q  <= in_b || (b_full_q && !move_b);
      if (moving) begin
        turn_b_q <= move_a;
      end
    end
  end

  // Payload registers hold no control state
  always_ff @(posedge clk_i) begin
    if (in_a && (!a_full_q || move_a)) begin
      a_q <= rec_i;
    end
    if (in_b && (!b_full_q || move_b)) begin
      b_q <= pulse_rec_i;
    end
  end

  // Record FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy outputs of the FIFO are not needed; the push side uses in_ready
  logic [3:0] fifo_count;
  logic fifo_full;
  logic fifo_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  rec_t head;
  logic pop;

  bg_fifo #(
      .T    (rec_t),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_rec),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (fifo_count),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // Pointer logic
  logic take;
  logic drop_full;
  logic drop_err;
  logic discard;
  logic resp_valid;
  logic resp_drop;
  logic resp_err;
  logic rearm;
  logic engine_free;

  bg_host_ring_ptr #(
      .MAX_FLIGHT(MaxFlight),
      .IDX_W     (32),
      .SIZE_W    (5)
  ) u_ptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .rearm_i      (rearm),
      .size_i       (size_q),
      .rd_i         (rd_q),
      .head_valid_i (head_valid),
      .engine_free_i(engine_free),
      .pop_o        (pop),
      .take_o       (take),
      .drop_full_o  (drop_full),
      .drop_err_o   (drop_err),
      .discard_o    (discard),
      .resp_valid_i (resp_valid),
      .resp_okay_i  (m_axi_bresp == 2'b00),
      .resp_drop_o  (resp_drop),
      .err_o        (resp_err),
      .wr_o         (wr_idx),
      .next_o       (next_idx),
      .flight_o     (flight),
      .stopped_o    (stopped)
  );

  assign m_axi_bready = rst_ni;
  assign resp_valid   = m_axi_bvalid && m_axi_bready;

  // Burst engine
  logic aw_pend_q;
  logic w_pend_q;
  logic [1:0] beat_q;
  logic [RecW-1:0] cur_q;
  logic mark_q;
  logic mark_now;
  logic [AddrW-1:RecLog2] slot_addr;
  logic [19:0] ring_offset;
  logic [19:0] size_mask;

  assign engine_free = !aw_pend_q && !w_pend_q;

  // A record lost at the head or in flight marks the next record taken. A stale response in the
  // cycle of a take belongs to an older record, so it marks the record taken then.
  assign mark_now = mark_q || resp_drop;
  assign size_mask = 20'((32'd1 << size_q) - 32'd1);
  assign ring_offset = next_idx[19:0] & size_mask;
  assign slot_addr = base_q + (AddrW - RecLog2)'(ring_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pend_q <= 1'b0;
      w_pend_q <= 1'b0;
      beat_q <= '0;
      m_axi_awaddr <= '0;
      mark_q <= 1'b0;
    end else begin
      mark_q <= !take && (mark_now || drop_full || drop_err || (discard && head[DroppedBit]));
      if (take) begin
        aw_pend_q <= 1'b1;
        w_pend_q <= 1'b1;
        beat_q <= '0;
        m_axi_awaddr <= {slot_addr, 5'b0};
      end else begin
        if (m_axi_awvalid && m_axi_awready) begin
          aw_pend_q <= 1'b0;
        end
        if (m_axi_wvalid && m_axi_wready) begin
          beat_q <= beat_q + 2'd1;
          if (m_axi_wlast) begin
            w_pend_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      cur_q <= head;
      cur_q[DroppedBit] <= head[DroppedBit] || mark_now;
    end else if (m_axi_wvalid && m_axi_wready) begin
      cur_q <= {BeatW'(0), cur_q[RecW-1:BeatW]};
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awlen = 8'(Beats - 1);
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = '0;
  assign m_axi_awvalid = aw_pend_q;
  assign m_axi_wvalid = w_pend_q;
  assign m_axi_wdata = cur_q[BeatW-1:0];
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = beat_q == 2'(Beats - 1);

  // Register access
  logic sel;
  logic wr;
  logic [WordAddrW-1:0] word;
  logic [RegDataW-1:0] wdata;
  logic hit;
  logic refuse;
  logic [RegDataW-1:0] rdata;
  logic wr_ok;
  logic [63:0] base_full;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_RING;
  assign wr = bus_req_i.write;
  assign word = bus_req_i.addr[WordAddrW+1:2];
  assign wdata = bus_req_i.wdata;
  assign base_full = 64'({base_q, 5'b0});

  always_comb begin
    hit = 1'b1;
    refuse = 1'b0;
    rdata = '0;
    unique case (word)
      AddrBaseLo: begin
        rdata  = base_full[31:0];
        refuse = wr && enable_q;
      end
      AddrBaseHi: begin
        rdata  = base_full[63:32];
        refuse = wr && enable_q;
      end
      AddrSize: begin
        rdata  = {27'b0, size_q};
        refuse = wr && (enable_q || wdata == '0 || wdata > 32'(SizeMax));
      end
      AddrCtrl: rdata = {31'b0, enable_q};
      AddrWr: rdata = wr_idx;
      AddrRd: rdata = rd_q;
      AddrThresh: rdata = thresh_q;
      AddrFullDrop: rdata = full_drop_q;
      AddrOvfDrop: rdata = ovf_drop_q;
      AddrErrDrop: rdata = err_drop_q;
      AddrStatus: rdata = {27'b0, 3'(flight), stopped, enable_q && !stopped};
      default: hit = 1'b0;
    endcase
  end

  assign wr_ok = sel && wr && hit && !refuse;
  assign rearm = wr_ok && word == AddrCtrl && wdata[0];

  function automatic logic [31:0] count_next(logic [31:0] value, logic clear, logic [1:0] inc);
    logic [32:0] sum;
    if (clear) begin
      return {30'b0, inc};
    end
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      base_q <= '0;
      size_q <= 5'd1;
      enable_q <= 1'b0;
      rd_q <= '0;
      thresh_q <= '0;
      full_drop_q <= '0;
      ovf_drop_q <= '0;
      err_drop_q <= '0;
      thresh_o <= 1'b0;
      err_o <= 1'b0;
      ovf_o <= 1'b0;
    end else begin
      rsp_valid_o <= sel;
      if (sel) begin
        rsp_o.err   <= !hit || refuse;
        rsp_o.rdata <= (hit && !wr) ? rdata : '0;
      end
      if (wr_ok) begin
        unique case (word)
          AddrBaseLo: base_q[31:RecLog2] <= wdata[31:RecLog2];
          AddrBaseHi: begin
            if (AddrW > 32) begin
              base_q[AddrW-1:32] <= wdata[AddrW-33:0];
            end
          end
          AddrSize: size_q <= wdata[4:0];
          AddrCtrl: enable_q <= wdata[0];
          AddrRd: rd_q <= wdata;
          AddrThresh: thresh_q <= wdata;
          default: ;
        endcase
      end
      full_drop_q <= count_next(full_drop_q, wr_ok && word == AddrFullDrop, 2'(drop_full));
      ovf_drop_q <= count_next(ovf_drop_q, wr_ok && word == AddrOvfDrop, ovf_inc);
      err_drop_q <= count_next(
          err_drop_q, wr_ok && word == AddrErrDrop, 2'(drop_err) + 2'(resp_drop)
      );
      thresh_o <= thresh_q != '0 && (wr_idx - rd_q) >= thresh_q;
      err_o <= resp_err;
      ovf_o <= drop_full || ovf_inc != '0;
    end
  end

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ))
  else $error("bg_host_ring: AW address changed or dropped while it waited");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("bg_host_ring: W beat changed or dropped while it waited");
  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> m_axi_awaddr[RecLog2-1:0] == '0)
  else $error("bg_host_ring: burst address not aligned to a record");
  a_bid_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid |-> m_axi_bid == '0)
  else $error("bg_host_ring: write response with an ID other than 0");
  a_no_take_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> engine_free)
  else $error("bg_host_ring: record taken while the engine was busy");
  a_no_rec_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_awvalid && !m_axi_wvalid)
  else $error("bg_host_ring: AW or W valid during reset");
  a_rec_valid_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rec_valid_i && !pulse_rec_valid_i)
  else $error("bg_host_ring: record offered during reset");
`endif

endmodule

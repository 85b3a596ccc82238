// bg_host_ring with its checker, a free AXI slave and software that follows the ring rules
module fv_ring_top
  import bg_host_pkg::*;
#(
    parameter int unsigned SIZE_MAX = 20
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   bus_valid_i,
    input  bg_host_req_t           bus_req_i,
    input  logic                   rec_valid_i,
    input  bg_pkg::bg_rec_t        rec_i,
    input  logic                   pulse_rec_valid_i,
    input  bg_pkg::bg_rec_t        pulse_rec_i,
    input  logic                   awready_i,
    input  logic                   wready_i,
    input  logic            [ 3:0] bid_i,
    input  logic            [ 1:0] bresp_i,
    input  logic                   bvalid_i,
    output logic                   awvalid_o,
    output logic                   wvalid_o,
    output logic                   wlast_o,
    output logic            [31:0] wr_o,
    output logic            [31:0] rd_o,
    output logic            [ 2:0] flight_o,
    output logic                   enable_o,
    output logic                   resp_allowed_o
);

  localparam bg_pkg::bg_cfg_t Cfg = bg_pkg::BG_CFG_DEFAULT;
  localparam int unsigned AddrW = int'(Cfg.axi_addr_w);
  localparam int unsigned FifoDepth = 8;

  logic rsp_valid;
  bg_host_rsp_t rsp;
  logic rec_ready;
  logic pulse_rec_ready;
  logic [3:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic bready;
  logic thresh;
  logic err;
  logic ovf;

  bg_host_ring #(
      .CFG(Cfg)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_valid_i      (bus_valid_i),
      .bus_req_i        (bus_req_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec_i),
      .pulse_rec_valid_i(pulse_rec_valid_i),
      .pulse_rec_ready_o(pulse_rec_ready),
      .pulse_rec_i      (pulse_rec_i),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_awvalid    (awvalid_o),
      .m_axi_awready    (awready_i),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast_o),
      .m_axi_wvalid     (wvalid_o),
      .m_axi_wready     (wready_i),
      .m_axi_bid        (bid_i),
      .m_axi_bresp      (bresp_i),
      .m_axi_bvalid     (bvalid_i),
      .m_axi_bready     (bready),
      .thresh_o         (thresh),
      .err_o            (err),
      .ovf_o            (ovf)
  );

  fv_ring_check #(
      .FIFO_DEPTH(FifoDepth),
      .ADDR_W    (AddrW),
      .PPM_EN    (Cfg.ppm_en)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_valid_i      (bus_valid_i),
      .bus_req_i        (bus_req_i),
      .rsp_valid_i      (rsp_valid),
      .rsp_i            (rsp),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_ready_i      (rec_ready),
      .pulse_rec_valid_i(pulse_rec_valid_i),
      .pulse_rec_i      (pulse_rec_i),
      .pulse_rec_ready_i(pulse_rec_ready),
      .awid_i           (awid),
      .awaddr_i         (awaddr),
      .awlen_i          (awlen),
      .awsize_i         (awsize),
      .awburst_i        (awburst),
      .awcache_i        (awcache),
      .awprot_i         (awprot),
      .awvalid_i        (awvalid_o),
      .awready_i        (awready_i),
      .wdata_i          (wdata),
      .wstrb_i          (wstrb),
      .wlast_i          (wlast_o),
      .wvalid_i         (wvalid_o),
      .wready_i         (wready_i),
      .bresp_i          (bresp_i),
      .bvalid_i         (bvalid_i),
      .bready_i         (bready),
      .thresh_i         (thresh),
      .err_i            (err),
      .ovf_i            (ovf),
      .wr_o             (wr_o),
      .rd_o             (rd_o),
      .flight_o         (flight_o),
      .enable_o         (enable_o),
      .resp_allowed_o   (resp_allowed_o)
  );

  // Environment: nothing arrives in reset; the slave answers with ID 0 and only a burst whose
  // address and last beat it has accepted; software writes a ring size of at most SIZE_MAX and
  // changes base and size only with the ring idle and read, and moves RING_RD forward up to
  // RING_WR
  logic ring_write;
  logic [5:0] word;
  logic idle;
  logic quiet;
  logic slave_ok;
  logic software_ok;

  assign ring_write = bus_valid_i && bus_req_i.tgt == TGT_RING && bus_req_i.write;
  assign word = bus_req_i.addr[7:2];
  assign idle = enable_o || (flight_o == '0 && wr_o == rd_o);
  assign quiet = !bus_valid_i && !rec_valid_i && !pulse_rec_valid_i && !bvalid_i;
  assign slave_ok = !bvalid_i || (resp_allowed_o && bid_i == '0);
  assign software_ok = !ring_write || ((word != 6'h02 || bus_req_i.wdata <= 32'(SIZE_MAX))
      && (word > 6'h02 || idle) && (word != 6'h05 || bus_req_i.wdata - rd_o <= wr_o - rd_o));

  // The model's state matches the design's, so that the induction closes
  logic state_match;
  assign state_match = u_ring.base_q == u_check.base_q && u_ring.size_q == u_check.size_q
      && u_ring.enable_q == u_check.enable_q && u_ring.rd_q == u_check.rd_q
      && u_ring.thresh_q == u_check.thresh_q && u_ring.full_drop_q == u_check.full_drop_q
      && u_ring.ovf_drop_q == u_check.ovf_drop_q && u_ring.err_drop_q == u_check.err_drop_q
      && u_ring.a_full_q == u_check.a_full_q && u_ring.b_full_q == u_check.b_full_q
      && u_ring.turn_b_q == u_check.b_first_q && u_ring.u_fifo.count_q == u_check.fill_q
      && u_ring.u_ptr.wr_q == u_check.wr_q && u_ring.u_ptr.next_q == u_check.next_q
      && u_ring.u_ptr.flight_q == u_check.flight_q && u_ring.u_ptr.stale_q == u_check.stale_q
      && u_ring.u_ptr.stopped_q == u_check.stopped_q && u_ring.aw_pend_q == u_check.aw_pend_q
      && u_ring.w_pend_q == (u_check.beats_left_q != '0)
      && u_ring.beat_q == u_check.beat_q;

  // The records held match too: input registers, FIFO words from the read pointer on, the marks
  // and the rest of the record in the burst engine
  logic records_match;
  always_comb begin
    records_match = (!u_check.a_full_q || u_ring.a_q == u_check.a_rec_q)
        && (!u_check.b_full_q || u_ring.b_q == u_check.b_rec_q)
        && u_ring.in_mark_q == u_check.in_mark_q && u_ring.mark_q == u_check.take_mark_q
        && u_ring.u_fifo.wptr_q == 3'(u_ring.u_fifo.rptr_q + 3'(u_check.fill_q))
        && (u_check.beats_left_q == '0
            || u_ring.cur_q == u_check.burst_q >> (64 * u_check.beat_index));
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (entry < int'(u_check.fill_q) && u_check.queue_q[entry]
          != u_ring.u_fifo.g_flops.mem[3'(u_ring.u_fifo.rptr_q + 3'(entry))])
        records_match = 1'b0;
    end
  end

`ifdef FORMAL
  logic start_q = 1'b1;
  always_ff @(posedge clk_i) start_q <= 1'b0;
  always_comb begin
    if (start_q) assume (!rst_ni);
    if (!rst_ni) assume (quiet);
    assume (slave_ok);
    assume (software_ok);
    if (rst_ni) a_state_match : assert (state_match);
    if (rst_ni) a_records_match : assert (records_match);
  end
`else
  a_env_reset :
  assert property (@(posedge clk_i) !rst_ni |-> quiet)
  else $error("FAIL ring: stimulus active during reset");
  a_env_slave :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slave_ok)
  else $error("FAIL ring: stimulus answered a burst not yet accepted");
  a_env_software :
  assert property (@(posedge clk_i) disable iff (!rst_ni) software_ok)
  else $error("FAIL ring: stimulus broke the software rules");
  a_state_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match)
  else $error("FAIL ring: design state differs from the reference");
  a_records_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_match)
  else $error("FAIL ring: records held differ from the reference");
`endif

endmodule

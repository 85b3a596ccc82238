// AXI4-Lite slave and access engine of bg_host. The slave holds one write and one read; the
// engine performs them one at a time on the internal register bus, the write first when both
// are ready, so a read accepted with a write to the same address returns the written value.
// Alignment, write strobes and unmapped blocks are refused here without a bus access.
module bg_host_axil
  import bg_host_pkg::*;
(
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The readies are gated by the synchronized reset so a transfer in the first cycle is taken
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [RegAddrW-1:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection bits carry no meaning for these registers
    input  logic         [         2:0] s_axil_awprot,
    input  logic         [         2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic         [RegDataW-1:0] s_axil_wdata,
    input  logic         [RegStrbW-1:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic         [         1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic         [RegAddrW-1:0] s_axil_araddr,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic         [RegDataW-1:0] s_axil_rdata,
    output logic         [         1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    output logic                        bus_valid_o,
    output bg_host_req_t                bus_req_o,
    input  logic                        regs_rsp_valid_i,
    input  bg_host_rsp_t                regs_rsp_i,
    input  logic                        irq_rsp_valid_i,
    input  bg_host_rsp_t                irq_rsp_i,
    input  logic                        ring_rsp_valid_i,
    input  bg_host_rsp_t                ring_rsp_i,
    input  logic                        slot_rsp_valid_i,
    input  bg_host_rsp_t                slot_rsp_i,
    input  logic                        acq_rsp_valid_i,
    input  bg_host_rsp_t                acq_rsp_i,
    input  logic                        null_rsp_valid_i,
    input  bg_host_rsp_t                null_rsp_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Held channels
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic [RegAddrW-1:0] aw_addr_q;
  logic [RegDataW-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic [RegAddrW-1:0] ar_addr_q;

  logic wr_issued_q;
  logic rd_issued_q;
  logic busy_q;
  logic local_rsp_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_done;
  logic r_done;

  assign s_axil_awready = rst_ni && !aw_held_q;
  assign s_axil_wready = rst_ni && !w_held_q;
  assign s_axil_arready = rst_ni && !ar_held_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_done = s_axil_bvalid && s_axil_bready;
  assign r_done = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      ar_addr_q <= '0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (b_done) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (b_done) begin
        w_held_q <= 1'b0;
      end
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (r_done) begin
        ar_held_q <= 1'b0;
      end
    end
  end

  // Block decode
  function automatic bg_host_tgt_e block_of(logic [7:0] page);
    unique casez (page)
      8'h00, 8'h01, 8'h06, 8'h07, 8'h08, 8'h0A: block_of = TGT_REGS;
      8'h04, 8'h05: block_of = TGT_ACQ;
      8'h02: block_of = TGT_IRQ;
      8'h03: block_of = TGT_RING;
      8'h09: block_of = TGT_NULL;
      8'b0001_????, 8'b0010_0???, 8'b010?_????, 8'h30: block_of = TGT_SLOT;
      default: block_of = TGT_NONE;
    endcase
  endfunction

  // Engine
  logic rsp_valid;
  bg_host_rsp_t rsp;
  logic free;
  logic wr_go;
  logic rd_go;
  logic issue;
  bg_host_req_t next_req;

  always_comb begin
    unique case (bus_req_o.tgt)
      TGT_REGS: begin
        rsp_valid = regs_rsp_valid_i;
        rsp = regs_rsp_i;
      end
      TGT_IRQ: begin
        rsp_valid = irq_rsp_valid_i;
        rsp = irq_rsp_i;
      end
      TGT_RING: begin
        rsp_valid = ring_rsp_valid_i;
        rsp = ring_rsp_i;
      end
      TGT_SLOT: begin
        rsp_valid = slot_rsp_valid_i;
        rsp = slot_rsp_i;
      end
      TGT_ACQ: begin
        rsp_valid = acq_rsp_valid_i;
        rsp = acq_rsp_i;
      end
      TGT_NULL: begin
        rsp_valid = null_rsp_valid_i;
        rsp = null_rsp_i;
      end
      default: begin
        rsp_valid = local_rsp_q;
        rsp = '{err: 1'b1, rdata: '0};
      end
    endcase
  end

  assign free  = !busy_q || rsp_valid;
  assign wr_go = aw_held_q && w_held_q && !wr_issued_q;
  assign rd_go = ar_held_q && !rd_issued_q && !wr_go;
  assign issue = free && (wr_go || rd_go);

  always_comb begin
    next_req = '0;
    if (wr_go) begin
      next_req.write = 1'b1;
      next_req.addr  = aw_addr_q;
      next_req.wdata = w_data_q;
      if (aw_addr_q[1:0] == 2'b00 && w_strb_q == 4'hF) begin
        next_req.tgt = block_of(aw_addr_q[15:8]);
      end else begin
        next_req.tgt = TGT_NONE;
      end
    end else begin
      next_req.write = 1'b0;
      next_req.addr  = ar_addr_q;
      next_req.wdata = '0;
      if (ar_addr_q[1:0] == 2'b00) begin
        next_req.tgt = block_of(ar_addr_q[15:8]);
      end else begin
        next_req.tgt = TGT_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      bus_valid_o <= 1'b0;
      bus_req_o   <= '0;
      local_rsp_q <= 1'b0;
      wr_issued_q <= 1'b0;
      rd_issued_q <= 1'b0;
    end else begin
      bus_valid_o <= issue;
      local_rsp_q <= issue && next_req.tgt == TGT_NONE;
      if (issue) begin
        bus_req_o <= next_req;
        busy_q    <= 1'b1;
      end else if (rsp_valid) begin
        busy_q <= 1'b0;
      end
      if (issue && wr_go) begin
        wr_issued_q <= 1'b1;
      end else if (b_done) begin
        wr_issued_q <= 1'b0;
      end
      if (issue && rd_go) begin
        rd_issued_q <= 1'b1;
      end else if (r_done) begin
        rd_issued_q <= 1'b0;
      end
    end
  end

  // Responses
  logic rsp_take;
  assign rsp_take = busy_q && rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
    end else begin
      if (rsp_take && bus_req_o.write) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= rsp.err ? RespSlvErr : RespOkay;
      end else if (b_done) begin
        s_axil_bvalid <= 1'b0;
      end
      if (rsp_take && !bus_req_o.write) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= rsp.err ? RespSlvErr : RespOkay;
        s_axil_rdata  <= rsp.err ? '0 : rsp.rdata;
      end else if (r_done) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Slave side
  a_bvalid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bg_host_axil: write response changed or dropped while it waited");
  a_rvalid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("bg_host_axil: read response changed or dropped while it waited");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("bg_host_axil: ready during reset");

  // Engine
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> free)
  else $error("bg_host_axil: access issued while another was in progress");
  a_no_stray_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regs_rsp_valid_i || irq_rsp_valid_i || ring_rsp_valid_i || slot_rsp_valid_i
        || acq_rsp_valid_i || null_rsp_valid_i) |-> busy_q)
  else $error("bg_host_axil: answer with no access in progress");
  a_rsp_from_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_rsp_valid_i |-> bus_req_o.tgt == TGT_REGS)
  else $error("bg_host_axil: plain registers answered an access to another block");
  a_rsp_from_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_rsp_valid_i |-> bus_req_o.tgt == TGT_SLOT)
  else $error("bg_host_axil: slot registers answered an access to another block");
  a_rsp_from_acq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acq_rsp_valid_i |-> bus_req_o.tgt == TGT_ACQ)
  else $error("bg_host_axil: acquisition registers answered an access to another block");
  a_rsp_from_null :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    null_rsp_valid_i |-> bus_req_o.tgt == TGT_NULL)
  else $error("bg_host_axil: nulling registers answered an access to another block");
  a_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_bvalid |-> aw_held_q && w_held_q && wr_issued_q)
  else $error("bg_host_axil: write response before the write was issued");
`endif

endmodule

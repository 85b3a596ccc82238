// Slot registers of bg_host: the shadow RAM with its commit requests, the E channel weights, the
// enabled slots, the read ports of the status and weight blocks and template access to bg_corr.
// Accesses here take a variable number of cycles, because the commit engine and then the handoff
// engine have priority on the shadow RAM and template accesses wait for the correlator. A slot
// claimed by a handoff refuses software shadow writes and commit requests until the handoff has
// requested its own commit.
module bg_host_slot
  import bg_host_pkg::*;
#(
    parameter bg_pkg::bg_cfg_t CFG       = bg_pkg::BG_CFG_DEFAULT,
    parameter type             grant_t   = bg_pkg::bg_grant_t,
    parameter type             commit_t  = bg_pkg::bg_commit_t,
    parameter type             cfgbc_t   = bg_pkg::bg_cfgbc_t,
    parameter type             tpl_req_t = bg_pkg::bg_tpl_req_t,
    parameter type             tpl_rsp_t = bg_pkg::bg_tpl_rsp_t
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   bus_valid_i,
    input  bg_host_req_t                                           bus_req_i,
    output logic                                                   rsp_valid_o,
    output bg_host_rsp_t                                           rsp_o,
    input  logic                                                   grant_valid_i,
    output logic                                                   grant_ready_o,
    input  grant_t                                                 grant_i,
    output logic                                                   commit_valid_o,
    input  logic                                                   commit_ready_i,
    output commit_t                                                commit_o,
    output logic                                                   cfgbc_valid_o,
    input  logic                                                   cfgbc_ready_i,
    output cfgbc_t                                                 cfgbc_o,
    input  logic         [                bg_pkg::BG_SAMPLE_W-1:0] sample_n_i,
    input  logic         [                         StartLeadW-1:0] start_lead_i,
    output logic                                                   tpl_req_valid_o,
    input  logic                                                   tpl_req_ready_i,
    output tpl_req_t                                               tpl_req_o,
    input  logic                                                   tpl_rsp_valid_i,
    input  tpl_rsp_t                                               tpl_rsp_i,
    output logic         [                   bg_pkg::BG_SLOTS-1:0] pending_o,
    output logic         [                   bg_pkg::BG_SLOTS-1:0] enabled_o,
    output logic         [                   bg_pkg::BG_SLOTS-1:0] commit_err_o,
    output logic                                                   stat_rd_en_o,
    output logic         [                  bg_pkg::BG_SLOT_W-1:0] stat_rd_slot_o,
    output logic         [                          StatWordW-1:0] stat_rd_word_o,
    input  logic         [                           RegDataW-1:0] stat_rd_data_i,
    output logic                                                   wgt_rd_en_o,
    input  logic         [                           RegDataW-1:0] wgt_rd_data_i,
    input  logic                                                   ho_claim_i,
    input  logic         [                  bg_pkg::BG_SLOT_W-1:0] ho_claim_slot_i,
    input  logic                                                   ho_ram_req_i,
    output logic                                                   ho_ram_gnt_o,
    input  logic                                                   ho_ram_we_i,
    input  logic         [bg_pkg::BG_SLOT_W+bg_pkg::BG_WORD_W-1:0] ho_ram_addr_i,
    input  logic         [                           RegDataW-1:0] ho_ram_wdata_i,
    output logic         [                           RegDataW-1:0] ram_rdata_o,
    input  logic                                                   ho_commit_i,
    output logic         [                   bg_pkg::BG_SLOTS-1:0] configured_o
);

  import bg_pkg::*;

  localparam int unsigned ShadowDepth = BG_SLOTS * BG_SHADOW_WORDS;
  localparam int unsigned ShadowAddrW = BG_SLOT_W + BG_WORD_W;
  localparam logic [BG_SLOTS-1:0] SlotMask = BG_SLOTS'((64'd1 << CFG.num_slots) - 64'd1);
  localparam logic [15:0] TapMin = 16'h8000;
  localparam logic [15:0] TapMinSat = 16'h8001;
  localparam int unsigned StatusWords = 6;
  // Word 15 bits that exist only with the canceller: [31:16] gain and [8] cancel allowed
  localparam logic [31:0] XrateKeep = CFG.cancel_en ? 32'hFFFF_FFFF : 32'h0000_FEFF;
  localparam int unsigned WgtWords = 7;

  typedef enum logic [1:0] {
    SrcShadow,
    SrcStatus,
    SrcWeight,
    SrcWeight2
  } src_e;

  typedef enum logic [2:0] {
    StIdle,
    StExec,
    StDataWait,
    StTplReq,
    StTplRsp
  } state_e;

  state_e state_q;
  logic op_write_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits [1:0] are zero for every access that reaches this block
  logic [RegAddrW-1:0] op_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RegDataW-1:0] op_wdata_q;
  src_e data_src_q;
  logic [RegDataW-1:0] weight2_rdata_q;

  logic [BG_SLOTS-1:0] pending_q;
  logic [BG_SLOTS-1:0] enabled_q;
  logic [BG_SLOTS-1:0] configured_q;

  // Commit engine
  logic commit_ram_req;
  logic [ShadowAddrW-1:0] commit_ram_addr;
  logic [RegDataW-1:0] ram_rdata;
  logic done;
  logic [BG_SLOT_W-1:0] done_slot;
  logic done_pending;
  logic done_accept;
  logic done_enable;
  logic [RegDataW-1:0] commit_ext;

  bg_host_commit #(
      .CFG     (CFG),
      .grant_t (grant_t),
      .commit_t(commit_t),
      .cfgbc_t (cfgbc_t)
  ) u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid_i),
      .grant_ready_o (grant_ready_o),
      .grant_i       (grant_i),
      .commit_valid_o(commit_valid_o),
      .commit_ready_i(commit_ready_i),
      .commit_o      (commit_o),
      .cfgbc_valid_o (cfgbc_valid_o),
      .cfgbc_ready_i (cfgbc_ready_i),
      .cfgbc_o       (cfgbc_o),
      .pending_i     (pending_q),
      .enabled_i     (enabled_q),
      .sample_n_i    (sample_n_i),
      .start_lead_i  (start_lead_i),
      .ram_req_o     (commit_ram_req),
      .ram_addr_o    (commit_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .done_o        (done),
      .done_slot_o   (done_slot),
      .done_pending_o(done_pending),
      .done_accept_o (done_accept),
      .done_enable_o (done_enable),
      .ext_i         (commit_ext),
      .refused_o     (commit_err_o)
  );

  // Operation decode
  logic is_shadow;
  logic is_commit_regs;
  logic is_status;
  logic is_weight;
  logic is_weight2;
  logic is_template;
  logic [BG_SLOT_W-1:0] op_slot;
  logic [BG_WORD_W-1:0] op_word;
  logic slot_ok;
  logic [StatWordW-1:0] status_word;
  logic claimed;
  logic commit_claimed;
  logic [BG_SLOTS-1:0] commit_mask;

  assign is_shadow = op_addr_q[15:11] == 5'b0001_0;
  assign is_commit_regs = op_addr_q[15:8] == 8'h18;
  assign is_status = op_addr_q[15:10] == 6'b0010_00;
  assign is_weight = op_addr_q[15:10] == 6'b0010_01;
  assign is_weight2 = op_addr_q[15:7] == 9'b0011_0000_0;
  assign is_template = op_addr_q[15:13] == 3'b010;
  assign status_word = op_addr_q[4:2];

  always_comb begin
    if (is_shadow) begin
      op_slot = op_addr_q[10:6];
    end else if (is_status || is_weight) begin
      op_slot = op_addr_q[9:5];
    end else if (is_weight2) begin
      op_slot = op_addr_q[6:2];
    end else begin
      op_slot = op_addr_q[12:8];
    end
  end
  assign op_word = op_addr_q[5:2];
  assign slot_ok = 7'(op_slot) < CFG.num_slots;
  assign claimed = ho_claim_i && ho_claim_slot_i == op_slot;
  assign commit_mask = op_wdata_q[BG_SLOTS-1:0] & SlotMask;
  assign commit_claimed = ho_claim_i && commit_mask[ho_claim_slot_i];

  // Execution
  logic ram_free;
  logic ram_req;
  logic ram_we;
  logic [ShadowAddrW-1:0] ram_addr;
  logic sw_ram;
  logic respond;
  logic rsp_err;
  logic [RegDataW-1:0] rsp_data;
  logic [BG_SLOTS-1:0] commit_set;
  logic to_data_wait;
  logic to_tpl;
  logic stat_rd;
  logic wgt_rd;
  logic weight2_we;
  src_e data_src;

  assign ram_free = !commit_ram_req && !ho_ram_req_i;
  assign ho_ram_gnt_o = !commit_ram_req;

  always_comb begin
    respond = 1'b0;
    rsp_err = 1'b0;
    rsp_data = '0;
    sw_ram = 1'b0;
    commit_set = '0;
    to_data_wait = 1'b0;
    to_tpl = 1'b0;
    stat_rd = 1'b0;
    wgt_rd = 1'b0;
    weight2_we = 1'b0;
    data_src = SrcShadow;
    unique case (state_q)
      StExec: begin
        if (is_shadow && slot_ok) begin
          if (op_write_q && (pending_q[op_slot] || claimed)) begin
            respond = 1'b1;
            rsp_err = 1'b1;
          end else if (ram_free) begin
            sw_ram = 1'b1;
            respond = op_write_q;
            to_data_wait = !op_write_q;
          end
        end else if (is_commit_regs && op_addr_q[7:2] == 6'd0) begin
          respond = 1'b1;
          rsp_data = 32'(pending_q);
          rsp_err = op_write_q && commit_claimed;
          commit_set = (op_write_q && !commit_claimed) ? commit_mask : '0;
        end else if (is_commit_regs && op_addr_q[7:2] == 6'd1) begin
          respond  = 1'b1;
          rsp_data = 32'(enabled_q);
        end else if (is_status && slot_ok && 32'(status_word) < StatusWords) begin
          if (op_write_q) begin
            respond = 1'b1;
          end else begin
            stat_rd = 1'b1;
            to_data_wait = 1'b1;
            data_src = SrcStatus;
          end
        end else if (is_weight && slot_ok && 32'(status_word) < WgtWords) begin
          if (op_write_q) begin
            respond = 1'b1;
          end else begin
            wgt_rd = 1'b1;
            to_data_wait = 1'b1;
            data_src = SrcWeight;
          end
        end else if (is_weight2 && slot_ok) begin
          // Refused like a shadow word; answered after the data cycle like a shadow read
          if (op_write_q && (pending_q[op_slot] || claimed)) begin
            respond = 1'b1;
            rsp_err = 1'b1;
          end else if (op_write_q) begin
            respond = 1'b1;
            weight2_we = CFG.e_en;
          end else begin
            to_data_wait = 1'b1;
            data_src = SrcWeight2;
          end
        end else if (is_template && slot_ok) begin
          if (op_write_q && enabled_q[op_slot]) begin
            respond = 1'b1;
            rsp_err = 1'b1;
          end else begin
            to_tpl = 1'b1;
          end
        end else begin
          respond = 1'b1;
          rsp_err = 1'b1;
        end
      end
      StDataWait: begin
        respond = 1'b1;
        unique case (data_src_q)
          SrcStatus: rsp_data = stat_rd_data_i;
          SrcWeight: rsp_data = wgt_rd_data_i;
          SrcWeight2: rsp_data = weight2_rdata_q;
          default: rsp_data = ram_rdata;
        endcase
      end
      StTplReq: begin
        respond = op_write_q && tpl_req_ready_i;
      end
      StTplRsp: begin
        respond  = tpl_rsp_valid_i;
        rsp_data = tpl_rsp_i.data;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_write_q <= 1'b0;
      op_addr_q <= '0;
      op_wdata_q <= '0;
      data_src_q <= SrcShadow;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= respond;
      if (respond) begin
        rsp_o.err   <= rsp_err;
        rsp_o.rdata <= (op_write_q || rsp_err) ? '0 : rsp_data;
      end
      unique case (state_q)
        StIdle: begin
          if (bus_valid_i && bus_req_i.tgt == TGT_SLOT) begin
            state_q <= StExec;
            op_write_q <= bus_req_i.write;
            op_addr_q <= bus_req_i.addr;
            op_wdata_q <= bus_req_i.wdata;
          end
        end
        StExec: begin
          if (respond) begin
            state_q <= StIdle;
          end else if (to_data_wait) begin
            state_q <= StDataWait;
            data_src_q <= data_src;
          end else if (to_tpl) begin
            state_q <= StTplReq;
          end
        end
        StDataWait: state_q <= StIdle;
        StTplReq: begin
          if (tpl_req_ready_i) begin
            state_q <= op_write_q ? StIdle : StTplRsp;
          end
        end
        StTplRsp: begin
          if (tpl_rsp_valid_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Pending and enabled slots
  logic [BG_SLOTS-1:0] done_onehot;
  assign done_onehot = done ? (BG_SLOTS'(1) << done_slot) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      enabled_q <= '0;
    end else begin
      pending_q <= (pending_q & ~(done_pending ? done_onehot : '0)) | commit_set
          | (ho_commit_i ? (BG_SLOTS'(1) << ho_claim_slot_i) : '0);
      if (done && done_accept) begin
        enabled_q[done_slot] <= done_enable;
      end
    end
  end

  assign pending_o = pending_q;
  assign enabled_o = enabled_q;

  // Slots whose shadow software has written since reset
  logic sw_write;
  assign sw_write = sw_ram && op_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_q <= '0;
    end else if (sw_write || weight2_we) begin
      configured_q[op_slot] <= 1'b1;
    end
  end

  // E channel weights, a shadow word per slot outside the shadow RAM; the commit engine carries
  // the granted slot's word on every beat
  if (CFG.e_en) begin : g_weight2
    logic [BG_SLOTS-1:0][31:0] weight2_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weight2_q <= '0;
      end else if (weight2_we) begin
        weight2_q[op_slot] <= op_wdata_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weight2_rdata_q <= '0;
      end else if (state_q == StExec) begin
        weight2_rdata_q <= weight2_q[op_slot];
      end
    end

    assign commit_ext = weight2_q[done_slot];
  end else begin : g_no_weight2
    assign weight2_rdata_q = '0;
    assign commit_ext = '0;
  end

  assign configured_o = configured_q;

  // Shadow RAM: commit engine first, then the handoff, then software
  logic [RegDataW-1:0] ram_wdata;

  assign ram_req = commit_ram_req || ho_ram_req_i || sw_ram;
  assign ram_we  = !commit_ram_req && (ho_ram_req_i ? ho_ram_we_i : sw_write);
  always_comb begin
    if (commit_ram_req) begin
      ram_addr = commit_ram_addr;
    end else if (ho_ram_req_i) begin
      ram_addr = ho_ram_addr_i;
    end else begin
      ram_addr = {op_slot, op_word};
    end
  end
  assign ram_wdata = ho_ram_req_i ? ho_ram_wdata_i
      : (op_word == BG_SW_XRATE ? op_wdata_q & XrateKeep : op_wdata_q);
  assign ram_rdata_o = ram_rdata;

  bg_ram_sp #(
      .DEPTH(ShadowDepth),
      .WIDTH(32)
  ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Status and template access
  function automatic logic [15:0] tap_sat(logic [15:0] value);
    return (value == TapMin) ? TapMinSat : value;
  endfunction

  assign stat_rd_en_o = stat_rd;
  assign wgt_rd_en_o = wgt_rd;
  assign stat_rd_slot_o = op_slot;
  assign stat_rd_word_o = status_word;

  assign tpl_req_valid_o = state_q == StTplReq;
  always_comb begin
    tpl_req_o = '0;
    tpl_req_o.write = op_write_q;
    tpl_req_o.slot = op_slot;
    tpl_req_o.tap = op_addr_q[7:2];
    tpl_req_o.data = op_write_q ? {tap_sat(op_wdata_q[31:16]), tap_sat(op_wdata_q[15:0])} : '0;
  end

`ifndef SYNTHESIS
  a_req_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_valid_i && bus_req_i.tgt == TGT_SLOT |-> state_q == StIdle)
  else $error("bg_host_slot: access while the previous one was in progress");
  a_tpl_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tpl_rsp_valid_i |-> state_q == StTplRsp)
  else $error("bg_host_slot: template answer without a request");
  a_tpl_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tpl_req_valid_o && !tpl_req_ready_i |=> tpl_req_valid_o && $stable(
      tpl_req_o
  ))
  else $error("bg_host_slot: template request changed or dropped while it waited");
  a_no_tpl_rsp_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tpl_rsp_valid_i)
  else $error("bg_host_slot: template answer during reset");
  a_no_write_to_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_we |-> !pending_q[ram_addr[ShadowAddrW-1:BG_WORD_W]])
  else $error("bg_host_slot: shadow write to a pending slot");
  a_claim_no_sw_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_we && !ho_ram_req_i |->
        !(ho_claim_i && ram_addr[ShadowAddrW-1:BG_WORD_W] == ho_claim_slot_i))
  else $error("bg_host_slot: software shadow write to a slot claimed by a handoff");
  a_pending_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & ~SlotMask) == '0)
  else $error("bg_host_slot: commit pending for a slot the build does not have");
  a_no_weight2_to_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) weight2_we |-> !pending_q[op_slot])
  else $error("bg_host_slot: E channel weight written to a pending slot");
`endif

endmodule

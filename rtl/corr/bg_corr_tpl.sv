// Template RAM of the correlator with its host port and window loader. The loader copies one
// window's coefficients (template times code sign) into a two-bank coefficient buffer, and in the
// canceller build the cancelled station's 64 raw taps into a two-bank even/odd tap buffer, so each
// template is read from the RAM once per window. The loader has priority over the host on the RAM.
module bg_corr_tpl #(
    parameter  bg_pkg::bg_cfg_t CFG       = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             tpl_req_t = bg_pkg::bg_tpl_req_t,
    parameter  type             tpl_rsp_t = bg_pkg::bg_tpl_rsp_t,
    localparam int unsigned     TapPair   = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       alive_i,
    // Host port
    input  tpl_req_t                                   tpl_req_i,
    input  logic                                       tpl_req_valid_i,
    output logic                                       tpl_req_ready_o,
    output tpl_rsp_t                                   tpl_rsp_o,
    output logic                                       tpl_rsp_valid_o,
    // Load requests from the job head
    input  logic                                       ld_valid_i,
    output logic                                       ld_ready_o,
    input  logic               [bg_pkg::BG_SLOT_W-1:0] ld_slot_i,
    input  logic               [   bg_pkg::BG_TAP_W:0] ld_ntaps_i,
    input  logic                                       ld_neg_i,
    input  logic                                       ld_cancel_i,
    input  logic               [bg_pkg::BG_SLOT_W-1:0] ld_cslot_i,
    output logic                                       ld_bank_o,
    output logic                                       ld_done_o,
    // Bank releases
    input  logic                                       rel_a_valid_i,
    input  logic                                       rel_a_bank_i,
    input  logic                                       rel_b_valid_i,
    input  logic                                       rel_b_bank_i,
    // Coefficient read for the datapath
    input  logic                                       cf_re_i,
    input  logic                                       cf_bank_i,
    input  logic               [ bg_pkg::BG_TAP_W-1:0] cf_tap_i,
    output bg_pkg::bg_cplx16_t                         cf_o,
    // Cancel tap read for the canceller
    input  logic                                       ctap_bank_i,
    input  logic               [ bg_pkg::BG_TAP_W-1:0] ctap_addr_i,
    output bg_pkg::bg_cplx16_t [          TapPair-1:0] ctap_o
);

  import bg_pkg::*;

  localparam int unsigned RamDepth = BG_SLOTS * BG_TAPS;
  localparam int unsigned RamAddrW = BG_SLOT_W + BG_TAP_W;
  localparam int unsigned WordW = 2 * BG_COEF_W;
  localparam int unsigned HalfAddrW = BG_TAP_W;
  localparam logic signed [BG_COEF_W-1:0] CoefMin = -16'sd32768;
  localparam logic signed [BG_COEF_W-1:0] CoefSatMin = -16'sd32767;

  typedef enum logic [1:0] {
    LD_IDLE,
    LD_OWN,
    LD_CANCEL
  } ld_state_e;

  function automatic logic signed [BG_COEF_W-1:0] saturate(logic signed [BG_COEF_W-1:0] value);
    return (value == CoefMin) ? CoefSatMin : value;
  endfunction

  // Loader state
  ld_state_e state_q;
  logic [BG_SLOT_W-1:0] slot_q;
  logic [BG_SLOT_W-1:0] cslot_q;
  logic [BG_TAP_W:0] ntaps_q;
  logic neg_q;
  logic cancel_q;
  logic [BG_TAP_W-1:0] tap_q;
  logic bank_q;
  logic next_bank_q;
  logic [1:0] bank_busy_q;

  logic ld_accept;
  logic ld_read;
  logic ld_last_read;
  logic own_last;

  assign ld_ready_o = alive_i && (state_q == LD_IDLE) && !bank_busy_q[next_bank_q];
  assign ld_accept = ld_valid_i && ld_ready_o;
  assign ld_bank_o = next_bank_q;
  assign ld_read = (state_q != LD_IDLE);
  assign own_last = ({1'b0, tap_q} == ntaps_q - 1'b1);
  assign ld_last_read = (state_q == LD_OWN) ? (own_last && !cancel_q)
                                             : (state_q == LD_CANCEL) && (tap_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LD_IDLE;
      slot_q <= '0;
      cslot_q <= '0;
      ntaps_q <= '0;
      neg_q <= 1'b0;
      cancel_q <= 1'b0;
      tap_q <= '0;
      bank_q <= 1'b0;
      next_bank_q <= 1'b0;
    end else begin
      unique case (state_q)
        LD_IDLE: begin
          if (ld_accept) begin
            state_q <= LD_OWN;
            slot_q <= ld_slot_i;
            cslot_q <= ld_cslot_i;
            ntaps_q <= ld_ntaps_i;
            neg_q <= ld_neg_i;
            cancel_q <= ld_cancel_i && CFG.cancel_en;
            tap_q <= '0;
            bank_q <= next_bank_q;
            next_bank_q <= !next_bank_q;
          end
        end
        LD_OWN: begin
          if (own_last) begin
            state_q <= cancel_q ? LD_CANCEL : LD_IDLE;
            tap_q   <= '0;
          end else begin
            tap_q <= tap_q + 1'b1;
          end
        end
        LD_CANCEL: begin
          tap_q <= tap_q + 1'b1;
          if (tap_q == '1) state_q <= LD_IDLE;
        end
        default: state_q <= LD_IDLE;
      endcase
    end
  end

  // Bank ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (ld_accept && (next_bank_q == bank[0])) begin
          bank_busy_q[bank] <= 1'b1;
        end else if ((rel_a_valid_i && (rel_a_bank_i == bank[0]))
                     || (rel_b_valid_i && (rel_b_bank_i == bank[0]))) begin
          bank_busy_q[bank] <= 1'b0;
        end
      end
    end
  end

  // Template RAM
  logic host_accept;
  logic ram_req;
  logic ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;
  logic [WordW-1:0] host_word;

  assign tpl_req_ready_o = alive_i && !ld_read;
  assign host_accept = tpl_req_valid_i && tpl_req_ready_o;
  assign host_word = tpl_req_i.data;

  always_comb begin
    ram_req = ld_read || host_accept;
    ram_we = !ld_read && tpl_req_i.write;
    ram_wdata = {saturate(host_word[WordW-1:BG_COEF_W]), saturate(host_word[BG_COEF_W-1:0])};
    if (ld_read) begin
      ram_addr = {(state_q == LD_CANCEL) ? cslot_q : slot_q, tap_q};
    end else begin
      ram_addr = {tpl_req_i.slot, tpl_req_i.tap};
    end
  end

  bg_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Host read response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tpl_rsp_valid_o <= 1'b0;
    end else begin
      tpl_rsp_valid_o <= host_accept && !tpl_req_i.write;
    end
  end

  assign tpl_rsp_o = tpl_rsp_t'(ram_rdata);

  // Buffer write, one cycle behind the RAM read
  logic wr_valid_q;
  logic wr_cancel_q;
  logic wr_last_q;
  logic wr_neg_q;
  logic wr_bank_q;
  logic [BG_TAP_W-1:0] wr_tap_q;
  bg_cplx16_t tap_word;
  bg_cplx16_t coef_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_cancel_q <= 1'b0;
      wr_last_q <= 1'b0;
      wr_neg_q <= 1'b0;
      wr_bank_q <= 1'b0;
      wr_tap_q <= '0;
    end else begin
      wr_valid_q <= ld_read;
      wr_cancel_q <= (state_q == LD_CANCEL);
      wr_last_q <= ld_read && ld_last_read;
      wr_neg_q <= neg_q;
      wr_bank_q <= bank_q;
      wr_tap_q <= tap_q;
    end
  end

  // Stored words are {im, re} as on the host port
  assign tap_word.re = ram_rdata[BG_COEF_W-1:0];
  assign tap_word.im = ram_rdata[WordW-1:BG_COEF_W];
  assign coef_word.re = wr_neg_q ? -tap_word.re : tap_word.re;
  assign coef_word.im = wr_neg_q ? -tap_word.im : tap_word.im;
  assign ld_done_o = wr_last_q;

  // Coefficient buffer
  logic [WordW-1:0] cf_rdata;

  bg_ram_tp #(
      .DEPTH(2 * BG_TAPS),
      .WIDTH(WordW)
  ) u_coef_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_q && !wr_cancel_q),
      .waddr_i({wr_bank_q, wr_tap_q}),
      .wdata_i(coef_word),
      .re_i   (cf_re_i),
      .raddr_i({cf_bank_i, cf_tap_i}),
      .rdata_o(cf_rdata)
  );

  assign cf_o = cf_rdata;

  // Cancel tap buffer, split into even and odd taps so that two neighbours come out together
  if (CFG.cancel_en) begin : g_cancel
    logic [WordW-1:0] even_rdata;
    logic [WordW-1:0] odd_rdata;
    logic [HalfAddrW:0] even_index;
    logic odd_q;
    logic beyond_q;

    assign even_index = {1'b0, ctap_addr_i} + 1'b1;

    bg_ram_tp #(
        .DEPTH(BG_TAPS),
        .WIDTH(WordW)
    ) u_even (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_valid_q && wr_cancel_q && !wr_tap_q[0]),
        .waddr_i({wr_bank_q, wr_tap_q[BG_TAP_W-1:1]}),
        .wdata_i(tap_word),
        .re_i   (1'b1),
        .raddr_i({ctap_bank_i, even_index[HalfAddrW-1:1]}),
        .rdata_o(even_rdata)
    );

    bg_ram_tp #(
        .DEPTH(BG_TAPS),
        .WIDTH(WordW)
    ) u_odd (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_valid_q && wr_cancel_q && wr_tap_q[0]),
        .waddr_i({wr_bank_q, wr_tap_q[BG_TAP_W-1:1]}),
        .wdata_i(tap_word),
        .re_i   (1'b1),
        .raddr_i({ctap_bank_i, ctap_addr_i[BG_TAP_W-1:1]}),
        .rdata_o(odd_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        odd_q <= 1'b0;
        beyond_q <= 1'b0;
      end else begin
        odd_q <= ctap_addr_i[0];
        beyond_q <= even_index[HalfAddrW];
      end
    end

    assign ctap_o[0] = odd_q ? odd_rdata : even_rdata;
    assign ctap_o[1] = odd_q ? (beyond_q ? '0 : even_rdata) : odd_rdata;
  end else begin : g_no_cancel
    logic unused_ctap;
    assign unused_ctap = ^{ctap_bank_i, ctap_addr_i, ld_cslot_i};
    assign ctap_o = '0;
  end

`ifndef SYNTHESIS
  // Assertions
  a_ld_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_valid_i && !ld_ready_o |=> $stable(
      ld_slot_i
  ) && $stable(
      ld_ntaps_i
  ))
  else $error("bg_corr_tpl: load request changed while waiting");
  a_ld_taps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_accept |-> (ld_ntaps_i >= 1) && (ld_ntaps_i <= (BG_TAP_W + 1)'(BG_TAPS)))
  else $error("bg_corr_tpl: load tap count out of range");
  a_host_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tpl_req_valid_i && !tpl_req_ready_o |=> tpl_req_valid_i && $stable(
      tpl_req_i
  ))
  else $error("bg_corr_tpl: host request dropped or changed while waiting");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tpl_req_ready_o && !ld_ready_o)
  else $error("bg_corr_tpl: ready during reset");
  a_release_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rel_a_valid_i && rel_b_valid_i) |-> (rel_a_bank_i != rel_b_bank_i))
  else $error("bg_corr_tpl: one bank released twice in one cycle");
  a_release_a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_a_valid_i |-> bank_busy_q[rel_a_bank_i])
  else $error("bg_corr_tpl: release of a free bank");
  a_release_b_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_b_valid_i |-> bank_busy_q[rel_b_bank_i])
  else $error("bg_corr_tpl: release of a free bank");
`endif

endmodule

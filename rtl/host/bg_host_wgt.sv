// Weight status of bg_host: the weights each slot's last group used, from the beats that bg_track
// sends after each group. The weights live in a two-port RAM written once per beat, and a
// per-slot valid bit keeps a slot's words at zero until its first beat. Nothing is built without
// the E channel, and the words read zero.
module bg_host_wgt #(
    parameter bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter type             null_u_t = bg_pkg::bg_null_u_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 nullu_valid_i,
    input  null_u_t                              nullu_i,
    input  logic                                 rd_en_i,
    input  logic    [     bg_pkg::BG_SLOT_W-1:0] rd_slot_i,
    input  logic    [bg_host_pkg::StatWordW-1:0] rd_word_i,
    output logic    [ bg_host_pkg::RegDataW-1:0] rd_data_o
);

  import bg_pkg::*;

  localparam int unsigned WgtW = $bits(bg_uwgt_t) * BG_CHANS + 2;
  localparam int unsigned WordNull = 6;

  typedef struct packed {
    logic                    adaptive;
    logic                    fallback;
    bg_uwgt_t [BG_CHANS-1:0] u;
  } wgt_t;

  if (CFG.e_en) begin : g_wgt
    logic we;
    wgt_t wdata;
    wgt_t rdata;

    assign we = nullu_valid_i && 7'(nullu_i.slot) < CFG.num_slots;
    assign wdata = '{adaptive: nullu_i.adaptive, fallback: nullu_i.fallback, u: nullu_i.u};

    // Macros rather than 3,520 flops
    bg_ram_tp #(
        .DEPTH(BG_SLOTS),
        .WIDTH(WgtW),
        .IMPL ("macro")
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(nullu_i.slot),
        .wdata_i(wdata),
        .re_i   (rd_en_i),
        .raddr_i(rd_slot_i),
        .rdata_o(rdata)
    );

    // Valid bits and the read's word
    logic [BG_SLOTS-1:0] seen_q;
    logic rd_seen_q;
    logic [bg_host_pkg::StatWordW-1:0] rd_word_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q <= '0;
        rd_seen_q <= 1'b0;
        rd_word_q <= '0;
      end else begin
        if (we) begin
          seen_q[nullu_i.slot] <= 1'b1;
        end
        if (rd_en_i) begin
          rd_seen_q <= seen_q[rd_slot_i];
          rd_word_q <= rd_word_i;
        end
      end
    end

    // Word 2l is the real part of channel l, 2l+1 its imaginary part, word 6 the flags
    // The channel is selected by comparison, because word 7 would index past the third channel
    bg_uwgt_t chan;
    always_comb begin
      chan = '0;
      for (int c = 0; c < BG_CHANS; c++) begin
        if (rd_word_q[2:1] == 2'(c)) chan = rdata.u[c];
      end
    end

    always_comb begin
      rd_data_o = '0;
      if (rd_seen_q) begin
        if (32'(rd_word_q) == WordNull) begin
          rd_data_o = {30'b0, rdata.fallback, rdata.adaptive};
        end else if (rd_word_q[0]) begin
          rd_data_o = {{(32 - BG_UWGT_W) {chan.im[BG_UWGT_W-1]}}, chan.im};
        end else begin
          rd_data_o = {{(32 - BG_UWGT_W) {chan.re[BG_UWGT_W-1]}}, chan.re};
        end
      end
    end

`ifndef SYNTHESIS
    a_word_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> 32'(rd_word_i) <= WordNull)
    else $error("bg_host_wgt: read of a word past the flags");
`endif
  end else begin : g_no_wgt
    assign rd_data_o = '0;

    /* verilator lint_off UNUSEDSIGNAL */  // nothing is stored or read without the E channel
    logic unused;
    assign unused = ^{clk_i, rst_ni, nullu_valid_i, nullu_i, rd_en_i, rd_slot_i, rd_word_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule

// Section state of the notch bank in a two-port register file. The file is not cleared by
// reset, so a valid bit per entry marks the entries written since reset, and an entry that was
// never written reads as zero state with the notch off.
module bg_notch_store
  import bg_notch_pkg::*;
#(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                rd_en_i,
    input  logic   [ADDR_W-1:0] rd_addr_i,
    output state_t              rd_state_o,
    input  logic                wr_en_i,
    input  logic   [ADDR_W-1:0] wr_addr_i,
    input  state_t              wr_state_i
);

  localparam int unsigned StateBits = $bits(state_t);

  logic [    DEPTH-1:0] written_q;
  logic                 rd_written_q;
  logic [StateBits-1:0] rdata;

  bg_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(StateBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en_i),
      .waddr_i(wr_addr_i),
      .wdata_i(wr_state_i),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rdata)
  );

  // Written entries since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      rd_written_q <= 1'b0;
    end else begin
      if (wr_en_i) begin
        written_q[wr_addr_i] <= 1'b1;
      end
      if (rd_en_i) begin
        rd_written_q <= written_q[rd_addr_i];
      end
    end
  end

  assign rd_state_o = rd_written_q ? state_t'(rdata) : '0;

`ifndef SYNTHESIS
  // The datapath never reads the entry it writes in the same cycle
  a_no_read_write_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i && wr_en_i |-> rd_addr_i != wr_addr_i)
  else $error("notch state read and write meet on one entry");
`endif

endmodule

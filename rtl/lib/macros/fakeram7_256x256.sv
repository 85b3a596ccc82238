// Simulation model of the ASAP7 fakeram7_256x256 macro: one port, no write mask
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  // The Liberty view defines rd_out only after a read, so any other cycle leaves it unknown.
  // Only this process reads mem, and a read and a write never share an edge, so mem takes a
  // blocking write. That spares the simulator a delayed array update per tile and cycle.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
    /* verilator lint_off BLKSEQ */
    if (ce_in && we_in) begin
      // verilog_lint: waive always-ff-non-blocking
      mem[addr_in] = wd_in;
    end
    /* verilator lint_on BLKSEQ */
  end

endmodule

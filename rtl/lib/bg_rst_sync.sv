// Reset synchronizer: asserts asynchronously and releases after STAGES rising edges of clk_i
module bg_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("bg_rst_sync: STAGES must be at least 2");
  end

  // Released only after STAGES edges with the input high
  a_release_after_stages :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, STAGES))
  else $error("bg_rst_sync: released before STAGES edges with the input high");
  a_assert_at_once :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("bg_rst_sync: output high while the input is low");
`endif

endmodule

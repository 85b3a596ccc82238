// Round-robin arbiter: grants the first request after the last granted one, one per cycle.
// The grant is combinational from the requests; the pointer moves when take_i is high.
module bg_sched_arb #(
    parameter int unsigned N = 64,
    parameter int unsigned IDX_W = $clog2(N)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             take_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o,
    output logic [    N-1:0] onehot_o
);

  logic [N-1:0] above_q;
  logic [N-1:0] req_above;
  logic [N-1:0] pick_from;
  logic [N-1:0] onehot;

  // Lowest set bit of the requests above the pointer, else of all requests
  assign req_above = req_i & above_q;
  assign pick_from = (|req_above) ? req_above : req_i;
  assign onehot = pick_from & (~pick_from + 1'b1);

  always_comb begin
    index_o = '0;
    for (int unsigned b = 0; b < IDX_W; b++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (((i >> b) & 1) == 1) begin
          index_o[b] = index_o[b] | onehot[i];
        end
      end
    end
  end

  assign valid_o  = |req_i;
  assign onehot_o = onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (take_i && valid_o) begin
      above_q <= ~((onehot << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot(onehot_o))
  else $error("bg_sched_arb: grant not one-hot");
  a_granted_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> |(onehot_o & req_i))
  else $error("bg_sched_arb: grant without a request");
`endif

endmodule

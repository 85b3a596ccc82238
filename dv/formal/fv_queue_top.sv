// bg_fifo with the job-queue checker; every input is free in the proof
module fv_queue_top #(
    parameter int unsigned DEPTH          = 4,
    parameter int unsigned FLOP_MAX_DEPTH = 16,
    parameter int unsigned WIDTH          = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_data_i,
    input  logic             out_ready_i,
    input  logic             tag_a_i,
    input  logic             tag_b_i,
    output logic             in_ready_o,
    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o,
    output logic             pair_done_o
);

  localparam int unsigned CntW = $clog2(DEPTH + 1);

  logic [CntW-1:0] count;
  logic full;
  logic empty;

  bg_fifo #(
      .T             (logic [WIDTH-1:0]),
      .DEPTH         (DEPTH),
      .FLOP_MAX_DEPTH(FLOP_MAX_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count),
      .full_o     (full),
      .empty_o    (empty)
  );

  fv_queue_check #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_i (out_data_o),
      .count_i    (count),
      .full_i     (full),
      .empty_i    (empty),
      .tag_a_i    (tag_a_i),
      .tag_b_i    (tag_b_i),
      .pair_done_o(pair_done_o)
  );

`ifdef FORMAL
  // The proof starts in reset; later resets may come at any time
  logic start_q = 1'b1;
  always_ff @(posedge clk_i) start_q <= 1'b0;
  always_comb begin
    if (start_q) assume (!rst_ni);
  end
`endif

endmodule

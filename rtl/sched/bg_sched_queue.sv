// Output queue of the scheduler with its admission count. The free count is the depth less
// the words held and the words that events already in the pipeline will write, and the two
// room flags tell the arbiter whether a new event may be granted. Pushes are never refused
// while the arbiter keeps to the room flags, so the FIFO's own full flag is not used.
module bg_sched_queue #(
    parameter type         T       = logic             [7:0],
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned RESERVE = 0,
    parameter int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // An event that will write one word has entered the pipeline
    input  logic           issue_i,
    // Words written by the pipeline
    input  logic           in_valid_i,
    input  T               in_data_i,
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output T               out_data_o,
    // Admission
    output logic [CNT_W:0] free_o,
    output logic           room_o,
    output logic           reserve_room_o
);

  // A request seen here is granted in the next cycle, and the grants of this and the last
  // cycle reach the flight count only after it, so three words are kept spare
  localparam int unsigned Spare = 3;

  logic [CNT_W-1:0] count;
  logic [CNT_W-1:0] flight_q;
  logic in_ready;

  // Words in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + CNT_W'(issue_i) - CNT_W'(in_valid_i);
    end
  end

  // Free count and room
  assign free_o = (CNT_W + 1)'(DEPTH) - (CNT_W + 1)'(count) - (CNT_W + 1)'(flight_q);
  assign room_o = free_o >= (CNT_W + 1)'(Spare);
  assign reserve_room_o = free_o >= (CNT_W + 1)'(RESERVE + Spare);

  bg_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count),
      /* verilator lint_off PINCONNECTEMPTY */
      // Room is computed from the count and the words in flight, not from full
      .full_o     (),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= RESERVE + Spare)
    else $error("bg_sched_queue: DEPTH must hold the reserve and the spare words");
  end

  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (CNT_W + 1)'(count) + (CNT_W + 1)'(flight_q) <= (CNT_W + 1)'(DEPTH))
  else $error("bg_sched_queue: free count wrapped");
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready)
  else $error("bg_sched_queue: push without room");
`endif

endmodule

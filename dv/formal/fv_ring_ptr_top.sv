// bg_host_ring_ptr with its checker, a software read index and the environment's rules
module fv_ring_ptr_top #(
    parameter int unsigned IDX_W    = 32,
    parameter int unsigned SIZE_MAX = 20
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic             rearm_i,
    input  logic [      4:0] size_i,
    input  logic [IDX_W-1:0] rd_step_i,
    input  logic             head_valid_i,
    input  logic             engine_free_i,
    input  logic             resp_valid_i,
    input  logic             resp_okay_i,
    output logic             pop_o,
    output logic             take_o,
    output logic [IDX_W-1:0] wr_o,
    output logic [IDX_W-1:0] rd_o,
    output logic [      2:0] flight_o,
    output logic             stopped_o,
    output logic             drop_full_o,
    output logic             drop_err_o,
    output logic             discard_o,
    output logic             resp_drop_o
);

  localparam int unsigned MaxFlight = 4;
  localparam int unsigned SizeW = 5;

  logic err;
  logic due;
  logic [2:0] stale;
  logic [IDX_W-1:0] next;
  logic [IDX_W-1:0] rd_q;

  // Software reads records up to RING_WR and moves RING_RD forward only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= '0;
    end else begin
      rd_q <= rd_q + rd_step_i;
    end
  end
  assign rd_o = rd_q;

  bg_host_ring_ptr #(
      .MAX_FLIGHT(MaxFlight),
      .IDX_W     (IDX_W),
      .SIZE_W    (SizeW)
  ) u_ptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .rearm_i      (rearm_i),
      .size_i       (size_i),
      .rd_i         (rd_q),
      .head_valid_i (head_valid_i),
      .engine_free_i(engine_free_i),
      .pop_o        (pop_o),
      .take_o       (take_o),
      .drop_full_o  (drop_full_o),
      .drop_err_o   (drop_err_o),
      .discard_o    (discard_o),
      .resp_valid_i (resp_valid_i),
      .resp_okay_i  (resp_okay_i),
      .resp_drop_o  (resp_drop_o),
      .err_o        (err),
      .wr_o         (wr_o),
      .next_o       (next),
      .flight_o     (flight_o),
      .stopped_o    (stopped_o)
  );

  fv_ring_ptr_check #(
      .MAX_FLIGHT(MaxFlight),
      .IDX_W     (IDX_W),
      .SIZE_W    (SizeW)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .rearm_i      (rearm_i),
      .size_i       (size_i),
      .rd_i         (rd_q),
      .head_valid_i (head_valid_i),
      .engine_free_i(engine_free_i),
      .resp_valid_i (resp_valid_i),
      .resp_okay_i  (resp_okay_i),
      .pop_i        (pop_o),
      .take_i       (take_o),
      .drop_full_i  (drop_full_o),
      .drop_err_i   (drop_err_o),
      .discard_i    (discard_o),
      .resp_drop_i  (resp_drop_o),
      .err_i        (err),
      .wr_i         (wr_o),
      .next_i       (next),
      .flight_i     (flight_o),
      .stopped_i    (stopped_o),
      .due_o        (due),
      .stale_o      (stale)
  );

  // Environment: a legal ring size that software changes only with the writer idle and
  // nothing unread, a read index that never passes RING_WR, and responses only for bursts
  // in flight (the checker's own count)
  logic [IDX_W-1:0] unread;
  logic size_ok;
  logic size_held;
  logic rd_ok;
  logic resp_ok;
  logic [SizeW-1:0] size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= '0;
    end else begin
      size_q <= size_i;
    end
  end

  assign unread = wr_o - rd_q;
  assign size_ok = size_i >= SizeW'(1) && size_i <= SizeW'(SIZE_MAX);
  assign size_held = size_i == size_q || (!enable_i && flight_o == '0 && unread == '0);
  assign rd_ok = rd_step_i <= unread;
  assign resp_ok = !resp_valid_i || due;

  // The pointer logic keeps the stale bursts as a count; it must match the reference list
  logic stale_match;
  assign stale_match = u_ptr.stale_q == stale;

`ifdef FORMAL
  logic start_q = 1'b1;
  always_ff @(posedge clk_i) start_q <= 1'b0;
  always_comb begin
    if (start_q) assume (!rst_ni);
    assume (size_ok);
    assume (rd_ok);
    assume (resp_ok);
    if (rst_ni && !start_q) assume (size_held);
    if (rst_ni) a_stale_match : assert (stale_match);
  end
`else
  a_env_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) size_ok && size_held)
  else $error("FAIL ring_ptr: stimulus changed the ring size illegally");
  a_env_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ok)
  else $error("FAIL ring_ptr: stimulus moved RING_RD past RING_WR");
  a_stale_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_match)
  else $error("FAIL ring_ptr: stale count %0d, expected %0d", u_ptr.stale_q, stale);
  a_env_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_ok)
  else $error("FAIL ring_ptr: stimulus gave a response with no burst in flight");
`endif

endmodule

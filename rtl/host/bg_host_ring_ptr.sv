// Pointer logic of the ring writer. It decides for the record at the FIFO head whether it is
// written, dropped or discarded, keeps the write index RING_WR and the index of the next burst,
// and retires responses in order. After an error response every burst still in flight is stale:
// its response is counted as a drop whatever it says, and the index restarts from RING_WR.
module bg_host_ring_ptr #(
    parameter int unsigned MAX_FLIGHT = 4,
    parameter int unsigned IDX_W      = 32,
    parameter int unsigned SIZE_W     = 5,
    parameter int unsigned FLIGHT_W   = $clog2(MAX_FLIGHT + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic                rearm_i,
    input  logic [  SIZE_W-1:0] size_i,
    input  logic [   IDX_W-1:0] rd_i,
    input  logic                head_valid_i,
    input  logic                engine_free_i,
    output logic                pop_o,
    output logic                take_o,
    output logic                drop_full_o,
    output logic                drop_err_o,
    output logic                discard_o,
    input  logic                resp_valid_i,
    input  logic                resp_okay_i,
    output logic                resp_drop_o,
    output logic                err_o,
    output logic [   IDX_W-1:0] wr_o,
    output logic [   IDX_W-1:0] next_o,
    output logic [FLIGHT_W-1:0] flight_o,
    output logic                stopped_o
);

  logic [IDX_W-1:0] wr_q;
  logic [IDX_W-1:0] next_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [FLIGHT_W-1:0] stale_q;
  logic stopped_q;

  logic [IDX_W-1:0] fill;
  logic [IDX_W-1:0] limit_mask;
  logic full;
  logic resp_stale;
  logic resp_live_ok;
  logic resp_live_err;

  // Full when next - rd reaches 2^size: any fill bit at or above bit size is set
  assign fill = next_q - rd_i;
  assign limit_mask = ~((IDX_W'(1) << size_i) - IDX_W'(1));
  assign full = (fill & limit_mask) != '0;

  // Head decision
  assign drop_err_o = head_valid_i && stopped_q;
  assign discard_o = head_valid_i && !stopped_q && !enable_i;
  assign drop_full_o = head_valid_i && !stopped_q && enable_i && full;
  assign take_o = head_valid_i && !stopped_q && enable_i && !full
      && flight_q < FLIGHT_W'(MAX_FLIGHT) && engine_free_i;
  assign pop_o = drop_err_o || discard_o || drop_full_o || take_o;

  // Responses, oldest first
  assign resp_stale = resp_valid_i && stale_q != '0;
  assign resp_live_ok = resp_valid_i && stale_q == '0 && resp_okay_i;
  assign resp_live_err = resp_valid_i && stale_q == '0 && !resp_okay_i;
  assign resp_drop_o = resp_stale || resp_live_err;
  assign err_o = resp_live_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      next_q <= '0;
      flight_q <= '0;
      stale_q <= '0;
      stopped_q <= 1'b0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(take_o) - FLIGHT_W'(resp_valid_i);
      if (resp_live_ok) begin
        wr_q <= wr_q + IDX_W'(1);
      end
      if (resp_live_err) begin
        // Every burst behind the failed one, including one taken now, becomes stale
        stale_q <= flight_q - FLIGHT_W'(1) + FLIGHT_W'(take_o);
        next_q <= wr_q;
        stopped_q <= 1'b1;
      end else begin
        if (resp_stale) begin
          stale_q <= stale_q - FLIGHT_W'(1);
        end
        if (take_o) begin
          next_q <= next_q + IDX_W'(1);
        end
        if (rearm_i && stopped_q) begin
          stopped_q <= 1'b0;
        end
      end
    end
  end

  assign wr_o = wr_q;
  assign next_o = next_q;
  assign flight_o = flight_q;
  assign stopped_o = stopped_q;

`ifndef SYNTHESIS
  a_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q <= FLIGHT_W'(MAX_FLIGHT))
  else $error("bg_host_ring_ptr: more bursts in flight than allowed");
  a_stale_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q <= flight_q)
  else $error("bg_host_ring_ptr: more stale bursts than bursts in flight");
  a_resp_needs_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i |-> flight_q != '0)
  else $error("bg_host_ring_ptr: write response with no burst in flight");
  a_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {drop_err_o, discard_o, drop_full_o, take_o}
  ))
  else $error("bg_host_ring_ptr: two decisions on one record");
  a_next_tracks_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_q == wr_q + IDX_W'(flight_q - stale_q))
  else $error("bg_host_ring_ptr: next index out of step with the live bursts");
  a_stopped_has_no_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> stale_q == flight_q)
  else $error("bg_host_ring_ptr: live burst while stopped");
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_o |-> (next_q - rd_i) < (IDX_W'(1) << size_i))
  else $error("bg_host_ring_ptr: record would overwrite one not yet read");
`endif

endmodule

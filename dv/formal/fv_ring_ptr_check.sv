// Reference model and properties of the ring writer's pointer logic
//
// The model keeps its own write index, next index and stop flag, and a list of the bursts in
// flight with the ring index each was taken at and whether it is still live. The pointer
// logic must make the head decision of the host section's rule list, advance RING_WR by one
// for each live OKAY in order, and never take a record whose slot still holds an unread one.
module fv_ring_ptr_check #(
    parameter int unsigned MAX_FLIGHT = 4,
    parameter int unsigned IDX_W      = 32,
    parameter int unsigned SIZE_W     = 5,
    parameter int unsigned FLIGHT_W   = $clog2(MAX_FLIGHT + 1),
    parameter int unsigned CNT_W      = $clog2(MAX_FLIGHT + 2)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic                rearm_i,
    input  logic [  SIZE_W-1:0] size_i,
    input  logic [   IDX_W-1:0] rd_i,
    input  logic                head_valid_i,
    input  logic                engine_free_i,
    input  logic                resp_valid_i,
    input  logic                resp_okay_i,
    input  logic                pop_i,
    input  logic                take_i,
    input  logic                drop_full_i,
    input  logic                drop_err_i,
    input  logic                discard_i,
    input  logic                resp_drop_i,
    input  logic                err_i,
    input  logic [   IDX_W-1:0] wr_i,
    input  logic [   IDX_W-1:0] next_i,
    input  logic [FLIGHT_W-1:0] flight_i,
    input  logic                stopped_i,
    output logic                due_o,
    output logic [   CNT_W-1:0] stale_o
);

  // One list entry more than the limit, so that a fifth burst is seen rather than lost
  localparam int unsigned Slots = MAX_FLIGHT + 1;
  localparam int unsigned CntW = CNT_W;
  localparam int unsigned WideW = IDX_W + 1;

  logic [IDX_W-1:0] wr_q;
  logic [IDX_W-1:0] next_q;
  logic stopped_q;
  logic [CntW-1:0] cnt_q;
  logic [IDX_W-1:0] idx_q[Slots];
  logic [Slots-1:0] live_q;

  // Expected head decision, in the order of the rule list
  logic [WideW-1:0] ring_size;
  logic [IDX_W-1:0] fill;
  logic [IDX_W-1:0] dut_fill;
  logic [IDX_W-1:0] dut_unread;
  logic exp_full;
  logic exp_drop_err;
  logic exp_discard;
  logic exp_drop_full;
  logic exp_take;

  assign ring_size = WideW'(1) << size_i;
  // distances are taken modulo 2^IDX_W, then compared with the ring size one bit wider
  assign fill = next_q - rd_i;
  assign dut_fill = next_i - rd_i;
  assign dut_unread = wr_i - rd_i;
  assign exp_full = WideW'(fill) >= ring_size;
  assign exp_drop_err = head_valid_i && stopped_q;
  assign exp_discard = head_valid_i && !stopped_q && !enable_i;
  assign exp_drop_full = head_valid_i && !stopped_q && enable_i && exp_full;
  assign exp_take = head_valid_i && !stopped_q && enable_i && !exp_full
      && cnt_q < CntW'(MAX_FLIGHT) && engine_free_i;

  // Expected response handling, oldest burst first
  logic exp_ok;
  logic exp_err;
  logic exp_resp_drop;

  assign exp_ok = resp_valid_i && live_q[0] && resp_okay_i;
  assign exp_err = resp_valid_i && live_q[0] && !resp_okay_i;
  assign exp_resp_drop = resp_valid_i && !(live_q[0] && resp_okay_i);

  // Burst list: retire the oldest, then append one taken now at the index the logic used
  logic [ CntW-1:0] cnt_left;
  logic [IDX_W-1:0] idx_left  [Slots];
  logic [Slots-1:0] live_left;

  always_comb begin
    cnt_left  = cnt_q;
    live_left = live_q;
    for (int slot = 0; slot < Slots; slot++) idx_left[slot] = idx_q[slot];
    if (resp_valid_i && cnt_q != '0) begin
      cnt_left = cnt_q - 1'b1;
      for (int slot = 0; slot < Slots - 1; slot++) begin
        idx_left[slot]  = idx_q[slot+1];
        live_left[slot] = live_q[slot+1];
      end
      live_left[Slots-1] = 1'b0;
    end
    // an error response turns every burst behind it stale, one taken in the same cycle too
    if (exp_err) live_left = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      next_q <= '0;
      stopped_q <= 1'b0;
      cnt_q <= '0;
      live_q <= '0;
      for (int slot = 0; slot < Slots; slot++) idx_q[slot] <= '0;
    end else begin
      cnt_q  <= cnt_left;
      live_q <= live_left;
      for (int slot = 0; slot < Slots; slot++) idx_q[slot] <= idx_left[slot];
      if (take_i && cnt_left < CntW'(Slots)) begin
        idx_q[cnt_left] <= next_i;
        live_q[cnt_left] <= !exp_err;
        cnt_q <= cnt_left + 1'b1;
      end

      if (exp_ok) wr_q <= wr_q + 1'b1;
      if (exp_err) begin
        next_q <= wr_q;
        stopped_q <= 1'b1;
      end else begin
        if (take_i) next_q <= next_q + 1'b1;
        if (rearm_i) stopped_q <= 1'b0;
      end
    end
  end

  assign due_o = cnt_q != '0;

  // Shape of the burst list: stale bursts first, then the live ones at RING_WR, RING_WR + 1 ...
  logic [CntW-1:0] live_count;
  logic [CntW-1:0] stale_count;
  logic list_ok;

  always_comb begin
    live_count = '0;
    for (int slot = 0; slot < Slots; slot++) live_count += CntW'(live_q[slot]);
    stale_count = cnt_q - live_count;
    list_ok = live_count <= cnt_q && next_q == wr_q + IDX_W'(live_count)
        && (!stopped_q || live_count == '0);
    for (int slot = 0; slot < Slots; slot++) begin
      if (CntW'(slot) >= cnt_q && live_q[slot]) list_ok = 1'b0;
      if (slot + 1 < Slots && live_q[slot] && CntW'(slot + 1) < cnt_q && !live_q[slot+1])
        list_ok = 1'b0;
      if (live_q[slot] && idx_q[slot] != wr_q + IDX_W'(CntW'(slot) - stale_count)) list_ok = 1'b0;
    end
  end

  assign stale_o = stale_count;

  // Properties
  logic p_decide;
  logic p_resp;
  logic p_wr;
  logic p_next;
  logic p_flight;
  logic p_stopped;
  logic p_in_order;
  logic p_no_overwrite;
  logic p_in_ring;
  logic p_progress;
  logic p_list;

  assign p_decide = {take_i, drop_full_i, drop_err_i, discard_i}
      == {exp_take, exp_drop_full, exp_drop_err, exp_discard}
      && pop_i == (take_i || drop_full_i || drop_err_i || discard_i);
  assign p_resp = resp_drop_i == exp_resp_drop && err_i == exp_err;
  assign p_wr = wr_i == wr_q;
  assign p_next = next_i == next_q;
  assign p_flight = cnt_q <= CntW'(MAX_FLIGHT) && CntW'(flight_i) == cnt_q;
  assign p_stopped = stopped_i == stopped_q;
  assign p_in_order = !exp_ok || idx_q[0] == wr_i;
  assign p_no_overwrite = !take_i || WideW'(dut_fill) < ring_size;
  assign p_in_ring = WideW'(dut_unread) <= ring_size && WideW'(dut_fill) <= ring_size;
  assign p_progress = !head_valid_i || pop_i
      || (enable_i && !stopped_i && !exp_full && (!engine_free_i || cnt_q == CntW'(MAX_FLIGHT)));
  assign p_list = list_ok;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_decide : assert (p_decide);
      a_resp : assert (p_resp);
      a_wr : assert (p_wr);
      a_next : assert (p_next);
      a_flight : assert (p_flight);
      a_stopped : assert (p_stopped);
      a_in_order : assert (p_in_order);
      a_no_overwrite : assert (p_no_overwrite);
      a_in_ring : assert (p_in_ring);
      a_progress : assert (p_progress);
      a_list : assert (p_list);
    end
  end
`else
  // Head decision and progress
  a_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_decide)
  else
    $error(
        "FAIL ring_ptr: head decision %b, expected %b",
        {
          take_i, drop_full_i, drop_err_i, discard_i
        },
        {
          exp_take, exp_drop_full, exp_drop_err, exp_discard
        }
    );
  a_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_i, drop_full_i, drop_err_i, discard_i}
  ))
  else $error("FAIL ring_ptr: several head decisions at once");
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i && !pop_i |-> enable_i && !stopped_i && !exp_full
          && (!engine_free_i || cnt_q == CntW'(MAX_FLIGHT)))
  else $error("FAIL ring_ptr: head waits without a full burst list or a busy engine");

  // Responses and drop counting
  a_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_resp)
  else
    $error(
        "FAIL ring_ptr: response drop %b err %b, expected %b %b",
        resp_drop_i,
        err_i,
        exp_resp_drop,
        exp_err
    );

  // Pointers: RING_WR moves by one on a live OKAY only, next is RING_WR plus the live bursts
  a_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_wr)
  else $error("FAIL ring_ptr: RING_WR %0d, expected %0d", wr_i, wr_q);
  a_wr_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exp_ok |=> wr_i == $past(wr_i) + 1'b1)
  else $error("FAIL ring_ptr: RING_WR did not step on a live OKAY");
  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !exp_ok |=> $stable(wr_i))
  else $error("FAIL ring_ptr: RING_WR moved without a live OKAY");
  a_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_next)
  else $error("FAIL ring_ptr: next %0d, expected %0d", next_i, next_q);
  a_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_in_order)
  else $error("FAIL ring_ptr: OKAY for index %0d while RING_WR is %0d", idx_q[0], wr_i);

  // At most four bursts in flight, stale ones included
  a_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_flight)
  else $error("FAIL ring_ptr: %0d in flight, expected %0d", flight_i, cnt_q);
  a_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_stopped)
  else $error("FAIL ring_ptr: stopped %b, expected %b", stopped_i, stopped_q);

  // No overwrite of unread records
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_no_overwrite)
  else $error("FAIL ring_ptr: record taken at %0d with RING_RD %0d", next_i, rd_i);
  a_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_in_ring)
  else
    $error(
        "FAIL ring_ptr: RING_WR %0d or next %0d ahead of RING_RD %0d by more than the ring",
        wr_i,
        next_i,
        rd_i
    );

  // Burst list shape, which the model keeps by construction
  a_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_list)
  else $error("FAIL ring_ptr: reference burst list out of shape");
`endif

endmodule

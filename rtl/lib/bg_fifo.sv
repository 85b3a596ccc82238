// Synchronous FIFO with valid/ready on both sides. Up to FLOP_MAX_DEPTH entries it keeps its
// words in flops. Deeper FIFOs keep them in bg_ram_tp and stage the head in a three-entry
// prefetch buffer, which a push bypasses while the RAM holds nothing. Either way a word pushed
// into an empty FIFO is on the output one cycle later, and a stream moves one word per cycle.
module bg_fifo #(
    parameter type         T              = logic             [7:0],
    parameter int unsigned DEPTH          = 4,
    parameter int unsigned FLOP_MAX_DEPTH = 16,
    parameter int unsigned CNT_W          = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_data_o,
    output logic [CNT_W-1:0] count_o,
    output logic             full_o,
    output logic             empty_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit UseRam = DEPTH > FLOP_MAX_DEPTH;

  logic push;
  logic pop;
  logic [CNT_W-1:0] count_q;
  logic [PtrW-1:0] wptr_q;
  logic [PtrW-1:0] rptr_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Occupancy
  assign in_ready_o = !full_o;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;
  assign full_o = count_q == CNT_W'(DEPTH);
  assign empty_o = count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops
    T mem[DEPTH];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else begin
        if (push) begin
          wptr_q <= next_ptr(wptr_q);
        end
        if (pop) begin
          rptr_q <= next_ptr(rptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem[wptr_q] <= in_data_i;
      end
    end

    // Read select over the stored entries only, so an unused pointer value reads nothing
    always_comb begin
      out_data_o = mem[0];
      for (int entry = 1; entry < DEPTH; entry++) begin
        if (rptr_q == PtrW'(entry)) out_data_o = mem[entry];
      end
    end

    assign out_valid_o = !empty_o;

  end else begin : g_ram
    localparam int unsigned Width = $bits(T);
    localparam int unsigned BufDepth = 3;

    logic [CNT_W-1:0] ram_count_q;
    logic inflight_q;
    logic [1:0] buf_count_q;
    logic [1:0] buf_wptr_q;
    logic [1:0] buf_rptr_q;
    logic [1:0] bypass_ptr;
    T buffer_q[BufDepth];
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic [Width-1:0] ram_rdata;

    function automatic logic [1:0] next_buf_ptr(logic [1:0] ptr);
      return (ptr == 2'(BufDepth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    // A push bypasses the RAM when it holds nothing and the buffer has room behind the word
    // still on its way out of the RAM
    assign bypass = push && ram_count_q == '0 && 3'(inflight_q) + 3'(buf_count_q) < 3'(BufDepth);
    assign ram_write = push && !bypass;
    assign ram_read = ram_count_q != '0 && 3'(inflight_q) + 3'(buf_count_q) < 3'(BufDepth);
    assign bypass_ptr = inflight_q ? next_buf_ptr(buf_wptr_q) : buf_wptr_q;

    bg_ram_tp #(
        .DEPTH(DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_write),
        .waddr_i(wptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(rptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q      <= '0;
        rptr_q      <= '0;
        ram_count_q <= '0;
        inflight_q  <= 1'b0;
        buf_count_q <= '0;
        buf_wptr_q  <= '0;
        buf_rptr_q  <= '0;
      end else begin
        if (ram_write) begin
          wptr_q <= next_ptr(wptr_q);
        end
        if (ram_read) begin
          rptr_q <= next_ptr(rptr_q);
        end
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
        inflight_q  <= ram_read;
        buf_count_q <= buf_count_q + 2'(inflight_q) + 2'(bypass) - 2'(pop);
        if (bypass) begin
          buf_wptr_q <= next_buf_ptr(bypass_ptr);
        end else if (inflight_q) begin
          buf_wptr_q <= next_buf_ptr(buf_wptr_q);
        end
        if (pop) begin
          buf_rptr_q <= next_buf_ptr(buf_rptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (inflight_q) begin
        buffer_q[buf_wptr_q] <= T'(ram_rdata);
      end
      if (bypass) begin
        buffer_q[bypass_ptr] <= in_data_i;
      end
    end

    always_comb begin
      out_data_o = buffer_q[0];
      for (int entry = 1; entry < BufDepth; entry++) begin
        if (buf_rptr_q == 2'(entry)) out_data_o = buffer_q[entry];
      end
    end

    assign out_valid_o = buf_count_q != '0;

`ifndef SYNTHESIS
    a_count_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_q == ram_count_q + CNT_W'(inflight_q) + CNT_W'(buf_count_q))
    else $error("bg_fifo: count differs from the words in the RAM, in flight and in the buffer");
    a_buffer_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     3'(buf_count_q) + 3'(inflight_q) + 3'(bypass) <= 3'(BufDepth) + 3'(pop))
    else $error("bg_fifo: output buffer overfilled");
`endif
  end

`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert (DEPTH >= 1)
    else $error("bg_fifo: DEPTH must be at least 1");
    a_count_width :
    assert (CNT_W == $clog2(DEPTH + 1))
    else $error("bg_fifo: CNT_W must keep its default");
  end

  // Every stored word is visible at the output, no push when full, no pop when empty
  a_valid_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == !empty_o)
  else $error("bg_fifo: output valid disagrees with empty");
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CNT_W'(DEPTH))
  else $error("bg_fifo: push when full");
  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("bg_fifo: pop when empty");

  // Stable payload while stalled, on both sides
  logic out_stall;
  logic in_stall;
  assign out_stall = out_valid_o && !out_ready_i;
  assign in_stall  = in_valid_i && !in_ready_o;

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> out_valid_o)
  else $error("bg_fifo: output withdrawn while stalled");
  a_out_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_data_o))
  else $error("bg_fifo: out_data_o changed while stalled");
  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> in_valid_i)
  else $error("bg_fifo: input withdrawn while stalled");
  a_in_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> $stable(in_data_i))
  else $error("bg_fifo: in_data_i changed while stalled");

  // No valid during reset
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !out_valid_o && !in_valid_i)
  else $error("bg_fifo: valid during reset");
`endif

endmodule

// Scoreboard and properties of bg_fifo in its job-queue role
//
// Two tagged words, A and then a later B, are followed from push to pop by their place in the
// queue. Each must be on the output with its own payload when it reaches the head, B only
// after A, and both leave exactly once. Because the FIFO never looks at its payload, an
// arbitrary choice of the two words and of all other payloads covers every word pair.
module fv_queue_check #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic             in_ready_i,
    input  logic [WIDTH-1:0] in_data_i,
    input  logic             out_valid_i,
    input  logic             out_ready_i,
    input  logic [WIDTH-1:0] out_data_i,
    input  logic [CNT_W-1:0] count_i,
    input  logic             full_i,
    input  logic             empty_i,
    input  logic             tag_a_i,
    input  logic             tag_b_i,
    output logic             pair_done_o
);

  localparam int unsigned HeldW = CNT_W + 1;
  localparam logic [HeldW-1:0] Full = HeldW'(DEPTH);

  typedef enum logic [1:0] {
    TagIdle,
    TagInside,
    TagLeft
  } tag_state_e;

  logic push;
  logic pop;
  logic [HeldW-1:0] held_q;
  tag_state_e a_state_q;
  tag_state_e b_state_q;
  logic [WIDTH-1:0] a_data_q;
  logic [WIDTH-1:0] b_data_q;
  logic [HeldW-1:0] a_ahead_q;
  logic [HeldW-1:0] b_ahead_q;
  logic stall_q;
  logic [WIDTH-1:0] stall_data_q;

  logic take_a;
  logic take_b;
  logic a_at_head;
  logic b_at_head;
  logic rearm;

  assign push = in_valid_i && in_ready_i;
  assign pop = out_valid_i && out_ready_i;

  // B is tagged only on a push after the one that carried A
  assign take_a = a_state_q == TagIdle && push && tag_a_i;
  assign take_b = b_state_q == TagIdle && a_state_q != TagIdle && push && tag_b_i;
  assign a_at_head = a_state_q == TagInside && a_ahead_q == '0;
  assign b_at_head = b_state_q == TagInside && b_ahead_q == '0;
  assign rearm = a_state_q == TagLeft && b_state_q == TagLeft;
  assign pair_done_o = rearm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      a_state_q <= TagIdle;
      b_state_q <= TagIdle;
      a_data_q <= '0;
      b_data_q <= '0;
      a_ahead_q <= '0;
      b_ahead_q <= '0;
      stall_q <= 1'b0;
      stall_data_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(push) - HeldW'(pop);
      stall_q <= out_valid_i && !out_ready_i;
      stall_data_q <= out_data_i;

      if (rearm) begin
        a_state_q <= TagIdle;
        b_state_q <= TagIdle;
      end else begin
        // words ahead of a tagged word: those held, less one leaving in the same cycle
        if (take_a) begin
          a_state_q <= TagInside;
          a_data_q  <= in_data_i;
          a_ahead_q <= held_q - HeldW'(pop);
        end else if (a_state_q == TagInside && pop) begin
          if (a_ahead_q == '0) a_state_q <= TagLeft;
          else a_ahead_q <= a_ahead_q - 1'b1;
        end
        if (take_b) begin
          b_state_q <= TagInside;
          b_data_q  <= in_data_i;
          b_ahead_q <= held_q - HeldW'(pop);
        end else if (b_state_q == TagInside && pop) begin
          if (b_ahead_q == '0) b_state_q <= TagLeft;
          else b_ahead_q <= b_ahead_q - 1'b1;
        end
      end
    end
  end

  // Properties
  logic p_count;
  logic p_flags;
  logic p_valid;
  logic p_a_head;
  logic p_b_head;
  logic p_a_place;
  logic p_b_place;
  logic p_order;
  logic p_b_after_a;
  logic p_stall;

  assign p_count = held_q <= Full && count_i == CNT_W'(held_q);
  assign p_flags = full_i == (held_q == Full) && empty_i == (held_q == '0)
      && in_ready_i == (held_q != Full);
  assign p_valid = out_valid_i == (held_q != '0);
  assign p_a_head = !a_at_head || (out_valid_i && out_data_i == a_data_q);
  assign p_b_head = !b_at_head || (out_valid_i && out_data_i == b_data_q);
  assign p_a_place = a_state_q != TagInside || a_ahead_q < held_q;
  assign p_b_place = b_state_q != TagInside || b_ahead_q < held_q;
  assign p_order = !(a_state_q == TagInside && b_state_q == TagInside) || a_ahead_q < b_ahead_q;
  assign p_b_after_a = b_state_q != TagLeft || a_state_q == TagLeft;
  assign p_stall = !stall_q || (out_valid_i && out_data_i == stall_data_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_count : assert (p_count);
      a_flags : assert (p_flags);
      a_valid : assert (p_valid);
      a_a_head : assert (p_a_head);
      a_b_head : assert (p_b_head);
      a_a_place : assert (p_a_place);
      a_b_place : assert (p_b_place);
      a_order : assert (p_order);
      a_b_after_a : assert (p_b_after_a);
      a_stall : assert (p_stall);
    end
  end
`else
  // Words held: count, flags, and an input that refuses only when full
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("FAIL queue: count_o %0d, words held %0d", count_i, held_q);
  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_flags)
  else $error("FAIL queue: full, empty or in_ready disagree with %0d words held", held_q);

  // Progress: a held word is on the output, so the head leaves in the cycle of out_ready
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid)
  else $error("FAIL queue: out_valid_o %b with %0d words held", out_valid_i, held_q);
  a_head_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_at_head && out_ready_i |=> a_state_q == TagLeft || !rst_ni)
  else $error("FAIL queue: tagged word at the head did not leave on out_ready");

  // Tagged words: own payload at the head, order kept, each leaves once
  a_a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_a_head)
  else $error("FAIL queue: word A at the head reads %h, pushed %h", out_data_i, a_data_q);
  a_b_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_head)
  else $error("FAIL queue: word B at the head reads %h, pushed %h", out_data_i, b_data_q);
  a_a_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_a_place)
  else $error("FAIL queue: word A lost");
  a_b_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_place)
  else $error("FAIL queue: word B lost");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_order)
  else $error("FAIL queue: word B ahead of word A");
  a_b_after_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_after_a)
  else $error("FAIL queue: word B left before word A");

  // Stable payload while stalled
  a_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && !out_ready_i |=> out_valid_i && $stable(
      out_data_i
  ))
  else $error("FAIL queue: output changed while stalled");
  a_stall_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_stall)
  else $error("FAIL queue: output changed while stalled");
`endif

endmodule

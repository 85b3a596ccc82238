// Scoreboard and properties of the scheduler's admission and job queue
//
// The checker keeps its own count of the words held in the queue and of the tokens and windows
// issued into the pipeline but not yet written, as the scheduler section defines the free
// count. Two tagged jobs, A and a later B, are followed from the event register to the queue
// output by the number of jobs ahead of them. Since the tags and payloads are arbitrary, this
// covers every pair of jobs.
module fv_sched_check
  import bg_sched_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned RESERVE = 1,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned PAY_W   = 2,
    parameter int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                event_valid_i,
    input  logic   [SLOT_W-1:0] event_slot_i,
    input  event_e              event_kind_i,
    input  logic   [ PAY_W-1:0] payload_i,
    input  logic                push_i,
    input  logic                push_token_i,
    input  logic   [SLOT_W-1:0] push_slot_i,
    input  logic   [ PAY_W-1:0] push_pay_i,
    input  logic   [   CNT_W:0] free_i,
    input  logic                window_room_i,
    input  logic                token_room_i,
    input  logic                job_valid_i,
    input  logic                job_ready_i,
    input  logic                job_token_i,
    input  logic   [       4:0] job_slot_i,
    input  logic   [ PAY_W-1:0] job_pay_i,
    input  logic                tag_a_i,
    input  logic                tag_b_i,
    output logic                pair_done_o
);

  localparam int unsigned Spare = 3;
  // A job leaves at most this many cycles after its event register cycle while the consumer
  // is ready: seven pipeline stages, one cycle in the queue, and one per job ahead of it
  localparam int unsigned Bound = DEPTH + 7;
  localparam int unsigned HeldW = CNT_W + 2;
  localparam int unsigned AgeW = $clog2(Bound + 2);
  localparam logic [HeldW-1:0] Depth = HeldW'(DEPTH);

  typedef enum logic [1:0] {
    TagIdle,
    TagPipe,
    TagInside,
    TagLeft
  } tag_state_e;

  typedef struct packed {
    logic              token;
    logic [SLOT_W-1:0] slot;
    logic [PAY_W-1:0]  payload;
  } job_id_t;

  logic issue;
  logic pop;
  logic [HeldW-1:0] held_q;
  logic [HeldW-1:0] flight_q;
  logic [HeldW-1:0] used;
  logic [HeldW-1:0] expected_free;
  job_id_t issue_id;
  job_id_t push_id;
  job_id_t job_id;

  tag_state_e a_state_q;
  tag_state_e b_state_q;
  job_id_t a_id_q;
  job_id_t b_id_q;
  logic [HeldW-1:0] a_ahead_q;
  logic [HeldW-1:0] b_ahead_q;
  logic [HeldW-1:0] a_wait_q;
  logic [HeldW-1:0] b_wait_q;
  logic [AgeW-1:0] a_age_q;
  logic [AgeW-1:0] b_age_q;
  logic a_ready_q;

  logic take_a;
  logic take_b;
  logic a_flying;
  logic b_flying;
  logic a_push;
  logic b_push;
  logic a_at_head;
  logic b_at_head;
  logic rearm;
  logic a_in_pipe;
  logic b_in_pipe;
  logic a_in_queue;
  logic b_in_queue;

  // Tokens and windows go into the queue; the other events write nothing there
  assign issue = event_valid_i && (event_kind_i inside {EV_TOKEN, EV_WINDOW});
  assign pop = job_valid_i && job_ready_i;
  assign used = held_q + flight_q;
  assign expected_free = Depth - used;

  assign issue_id = '{event_kind_i == EV_TOKEN, event_slot_i, payload_i};
  assign push_id = '{push_token_i, push_slot_i, push_pay_i};
  assign job_id = '{job_token_i, job_slot_i[SLOT_W-1:0], job_pay_i};

  // Tags
  assign take_a = a_state_q == TagIdle && issue && tag_a_i;
  assign take_b = b_state_q == TagIdle && a_state_q != TagIdle && issue && tag_b_i;
  assign a_in_pipe = a_state_q == TagPipe;
  assign b_in_pipe = b_state_q == TagPipe;
  assign a_in_queue = a_state_q == TagInside;
  assign b_in_queue = b_state_q == TagInside;
  assign a_flying = a_state_q inside {TagPipe, TagInside};
  assign b_flying = b_state_q inside {TagPipe, TagInside};
  assign a_push = a_state_q == TagPipe && push_i && a_wait_q == '0;
  assign b_push = b_state_q == TagPipe && push_i && b_wait_q == '0;
  assign a_at_head = a_state_q == TagInside && a_ahead_q == '0;
  assign b_at_head = b_state_q == TagInside && b_ahead_q == '0;
  assign rearm = a_state_q == TagLeft && b_state_q == TagLeft;
  assign pair_done_o = rearm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      flight_q <= '0;
      a_state_q <= TagIdle;
      b_state_q <= TagIdle;
      a_id_q <= '0;
      b_id_q <= '0;
      a_ahead_q <= '0;
      b_ahead_q <= '0;
      a_wait_q <= '0;
      b_wait_q <= '0;
      a_age_q <= '0;
      b_age_q <= '0;
      a_ready_q <= 1'b0;
    end else begin
      held_q   <= held_q + HeldW'(push_i) - HeldW'(pop);
      flight_q <= flight_q + HeldW'(issue) - HeldW'(push_i);

      if (rearm) begin
        a_state_q <= TagIdle;
        b_state_q <= TagIdle;
      end else begin
        // jobs ahead: all held and in flight, less one leaving; waits: those in the pipeline
        if (take_a) begin
          a_state_q <= TagPipe;
          a_id_q <= issue_id;
          a_ahead_q <= used - HeldW'(pop);
          a_wait_q <= flight_q - HeldW'(push_i);
          a_age_q <= AgeW'(1);
          a_ready_q <= job_ready_i;
        end else if (a_flying) begin
          if (a_push) a_state_q <= TagInside;
          else if (a_state_q == TagPipe && push_i) a_wait_q <= a_wait_q - 1'b1;
          if (pop) begin
            if (a_ahead_q == '0) a_state_q <= TagLeft;
            else a_ahead_q <= a_ahead_q - 1'b1;
          end
          if (a_age_q != '1) a_age_q <= a_age_q + 1'b1;
          a_ready_q <= a_ready_q && job_ready_i;
        end
        if (take_b) begin
          b_state_q <= TagPipe;
          b_id_q <= issue_id;
          b_ahead_q <= used - HeldW'(pop);
          b_wait_q <= flight_q - HeldW'(push_i);
          b_age_q <= AgeW'(1);
        end else if (b_flying) begin
          if (b_push) b_state_q <= TagInside;
          else if (b_state_q == TagPipe && push_i) b_wait_q <= b_wait_q - 1'b1;
          if (pop) begin
            if (b_ahead_q == '0) b_state_q <= TagLeft;
            else b_ahead_q <= b_ahead_q - 1'b1;
          end
          if (b_age_q != '1) b_age_q <= b_age_q + 1'b1;
        end
      end
    end
  end

  // Properties
  logic p_reset;
  logic p_free;
  logic p_free_range;
  logic p_rooms;
  logic p_valid;
  logic p_a_push;
  logic p_b_push;
  logic p_a_head;
  logic p_b_head;
  logic p_a_place;
  logic p_b_place;
  logic p_order;
  logic p_b_after_a;
  logic p_bound;

  assign p_reset = !event_valid_i && !job_valid_i && free_i == (CNT_W + 1)'(DEPTH);
  assign p_free = HeldW'(free_i) == expected_free;
  assign p_free_range = used <= Depth;
  assign p_rooms = window_room_i == (used + HeldW'(RESERVE + Spare) <= Depth) &&
      token_room_i == (used + HeldW'(Spare) <= Depth);
  assign p_valid = job_valid_i == (held_q != '0);
  assign p_a_push = !a_push || push_id == a_id_q;
  assign p_b_push = !b_push || push_id == b_id_q;
  assign p_a_head = !a_at_head || (job_valid_i && job_id == a_id_q);
  assign p_b_head = !b_at_head || (job_valid_i && job_id == b_id_q);
  assign p_a_place = (a_state_q != TagPipe || (a_wait_q < flight_q && a_ahead_q == held_q + a_wait_q))
      && (a_state_q != TagInside || a_ahead_q < held_q);
  assign p_b_place = (b_state_q != TagPipe || (b_wait_q < flight_q && b_ahead_q == held_q + b_wait_q))
      && (b_state_q != TagInside || b_ahead_q < held_q);
  assign p_order = !(a_flying && b_flying) || a_ahead_q < b_ahead_q;
  assign p_b_after_a = (b_state_q != TagLeft || a_state_q == TagLeft) &&
      (a_state_q != TagIdle || b_state_q == TagIdle);
  assign p_bound = !(a_flying && a_ready_q) || a_age_q <= AgeW'(Bound);

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      a_reset : assert (p_reset);
    end else begin
      a_free : assert (p_free);
      a_free_range : assert (p_free_range);
      a_rooms : assert (p_rooms);
      a_valid : assert (p_valid);
      a_a_push : assert (p_a_push);
      a_b_push : assert (p_b_push);
      a_a_head : assert (p_a_head);
      a_b_head : assert (p_b_head);
      a_a_place : assert (p_a_place);
      a_b_place : assert (p_b_place);
      a_order : assert (p_order);
      a_b_after_a : assert (p_b_after_a);
      a_bound : assert (p_bound);
    end
  end
`else
  // Reset: no event issued, no job offered, and the queue and its flight count empty
  a_reset :
  assert property (@(posedge clk_i) !rst_ni |-> p_reset)
  else $error("FAIL sched: event, job or words in flight during reset (free %0d)", free_i);

  // Room: the free count is the depth less the jobs held and in flight, never below zero
  a_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_free)
  else $error("FAIL sched: free count %0d, expected %0d", free_i, expected_free);
  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_free_range)
  else
    $error("FAIL sched: %0d jobs held and %0d in flight for %0d entries", held_q, flight_q, DEPTH);
  a_rooms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_rooms)
  else
    $error(
        "FAIL sched: room flags %b %b with %0d free", window_room_i, token_room_i, expected_free
    );
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid)
  else $error("FAIL sched: job_valid %b with %0d jobs held", job_valid_i, held_q);

  // Tagged jobs: written and offered as issued, order kept, each leaves once
  a_a_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_a_push)
  else $error("FAIL sched: job A written as %p, issued as %p", push_id, a_id_q);
  a_b_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_push)
  else $error("FAIL sched: job B written as %p, issued as %p", push_id, b_id_q);
  a_a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_a_head)
  else $error("FAIL sched: job A at the head reads %p, issued as %p", job_id, a_id_q);
  a_b_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_head)
  else $error("FAIL sched: job B at the head reads %p, issued as %p", job_id, b_id_q);
  a_a_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_a_place)
  else $error("FAIL sched: job A lost");
  a_b_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_place)
  else $error("FAIL sched: job B lost");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_order)
  else $error("FAIL sched: job B ahead of job A");
  a_b_after_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_after_a)
  else $error("FAIL sched: job B left before job A");

  // Latency: with the consumer ready, job A leaves within the bound
  a_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_bound)
  else $error("FAIL sched: job A still in flight %0d cycles after its issue", a_age_q);
  a_head_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_at_head && job_ready_i |=> a_state_q == TagLeft || !rst_ni)
  else $error("FAIL sched: job A at the head did not leave with the consumer ready");
`endif

endmodule

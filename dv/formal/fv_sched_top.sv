// Scheduler admission: channels, arbiter and job queue of the design, a pipeline of the
// specified latency in place of the event datapath, and the checker
module fv_sched_top
  import bg_sched_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned RESERVE = 1,
    parameter int unsigned IDX_W   = 32,
    parameter int unsigned PAY_W   = 2,
    // Slot count of the channels; the arbiter needs a power of two
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned SLOT_W  = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Window issue side, all free
    input  logic                sched_en_i,
    input  logic   [ SLOTS-1:0] commit_pending_i,
    input  logic                tick_i,
    input  logic                n_seen_i,
    input  logic   [ IDX_W-1:0] n_last_i,
    input  logic                m_seen_i,
    input  logic   [ IDX_W-1:0] m_last_i,
    input  logic                interval_room_i,
    input  logic                wb_choice_i,
    input  logic   [ IDX_W-1:0] wb_main_due_i,
    input  logic   [ IDX_W-1:0] wb_interval_due_i,
    input  logic   [ PAY_W-1:0] payload_i,
    // Commit handshake: a grant to a candidate, then the answer
    input  logic                grant_i,
    input  logic   [SLOT_W-1:0] grant_slot_i,
    input  logic                answer_i,
    // Consumer
    input  logic                job_ready_i,
    // Tags for the checker
    input  logic                tag_a_i,
    input  logic                tag_b_i,
    output logic                event_valid_o,
    output event_e              event_kind_o,
    output logic                push_o,
    output logic                job_valid_o,
    output logic                window_room_o,
    output logic                token_room_o,
    output logic                pair_done_o
);

  // Stages from the event register to the writeback: eight cycles after the grant
  localparam int unsigned PipeStages = 7;
  localparam int unsigned CntW = $clog2(DEPTH + 1);

  // Commit handshake with one grant outstanding, as the host keeps it
  logic granted;
  logic to_apply;
  logic [SLOT_W-1:0] commit_slot;
  logic outstanding_q;
  logic [SLOT_W-1:0] outstanding_slot_q;

  // Channels and arbiter
  logic event_valid;
  logic [SLOT_W-1:0] event_slot;
  event_e event_kind;
  logic event_lost;
  logic wb_valid;
  logic [SLOT_W-1:0] wb_slot;
  logic wb_state_we;
  main_state_e wb_state;
  logic wb_main_due_we;
  logic wb_armed_we;
  logic wb_armed;
  logic wb_interval_due_we;
  logic window_room;
  logic token_room;
  logic queue_full;
  logic [SLOT_W-1:0] queue_full_slot;
  logic [SLOTS-1:0] grant_cand;
  logic [SLOTS-1:0] grant_cand_enabled;
  logic [SLOTS-1:0][IDX_W-1:0] main_due;
  logic [SLOTS-1:0][IDX_W-1:0] interval_due;

  bg_sched_slots #(
      .SLOTS    (SLOTS),
      .SLOT_W   (SLOT_W),
      .IDX_W    (IDX_W),
      .NUM_SLOTS(SLOTS)
  ) u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sched_en_i          (sched_en_i),
      .commit_pending_i    (commit_pending_i),
      .tick_i              (tick_i),
      .n_seen_i            (n_seen_i),
      .n_last_i            (n_last_i),
      .m_seen_i            (m_seen_i),
      .m_last_i            (m_last_i),
      .window_room_i       (window_room),
      .token_room_i        (token_room),
      .interval_room_i     (interval_room_i),
      .event_valid_o       (event_valid),
      .event_slot_o        (event_slot),
      .event_kind_o        (event_kind),
      .event_lost_o        (event_lost),
      .main_due_o          (main_due),
      .interval_due_o      (interval_due),
      .wb_valid_i          (wb_valid),
      .wb_slot_i           (wb_slot),
      .wb_state_we_i       (wb_state_we),
      .wb_state_i          (wb_state),
      .wb_main_due_we_i    (wb_main_due_we),
      .wb_main_due_i       (wb_main_due_i),
      .wb_armed_we_i       (wb_armed_we),
      .wb_armed_i          (wb_armed),
      .wb_interval_due_we_i(wb_interval_due_we),
      .wb_interval_due_i   (wb_interval_due_i),
      .grant_cand_o        (grant_cand),
      .grant_cand_enabled_o(grant_cand_enabled),
      .granted_i           (granted),
      .to_apply_i          (to_apply),
      .commit_slot_i       (commit_slot),
      .queue_full_o        (queue_full),
      .queue_full_slot_o   (queue_full_slot)
  );

  assign granted = grant_i && !outstanding_q && grant_cand[grant_slot_i];
  assign to_apply = answer_i && outstanding_q;
  assign commit_slot = outstanding_q ? outstanding_slot_q : grant_slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      outstanding_slot_q <= '0;
    end else if (granted) begin
      outstanding_q <= 1'b1;
      outstanding_slot_q <= grant_slot_i;
    end else if (to_apply) begin
      outstanding_q <= 1'b0;
    end
  end

  // Pipeline of the specified latency. Its writeback follows the specification's event table,
  // with the choice between the two outcomes of an event and the due indices left free.
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    event_e            kind;
    logic [PAY_W-1:0]  payload;
  } stage_t;

  stage_t [PipeStages:1] stage_q;
  stage_t wb;
  logic event_entry;
  logic push;
  entry_t entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[1] <= '{event_valid, event_slot, event_kind, payload_i};
      for (int unsigned k = 2; k <= PipeStages; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end
  end

  assign wb = stage_q[PipeStages];
  assign wb_valid = wb.valid;
  assign wb_slot = wb.slot;

  always_comb begin
    wb_state_we = 1'b1;
    wb_state = ST_DISABLED;
    wb_main_due_we = 1'b1;
    wb_armed_we = 1'b0;
    wb_armed = 1'b0;
    wb_interval_due_we = 1'b0;
    unique case (wb.kind)
      // arm the first window
      EV_TOKEN:  wb_state = ST_WINDOW;
      // arm the next window, or the advance after the last one
      EV_WINDOW: wb_state = wb_choice_i ? ST_ADVANCE : ST_WINDOW;
      // arm the next interval, or disarm after the last one
      EV_INTERVAL: begin
        wb_state_we = 1'b0;
        wb_main_due_we = 1'b0;
        wb_armed_we = 1'b1;
        wb_armed = !wb_choice_i;
        wb_interval_due_we = !wb_choice_i;
      end
      // wait for a grant with the channels quiet, or arm the next group
      default: begin
        wb_armed_we = 1'b1;
        wb_armed = !wb_choice_i;
        wb_interval_due_we = !wb_choice_i;
        wb_main_due_we = !wb_choice_i;
        if (wb_choice_i) wb_state = (wb.kind == EV_ADVANCE) ? ST_GRANT : ST_DISABLED;
        else wb_state = ST_TOKEN;
      end
    endcase
  end

  assign event_entry = event_valid && (event_kind inside {EV_TOKEN, EV_WINDOW});

  always_comb begin
    entry = '0;
    entry.token = wb.kind == EV_TOKEN;
    entry.slot = 5'(wb.slot);
    entry.seq = 16'(wb.payload);
  end

  // Job queue of the design with its admission count
  logic [CntW:0] free;
  entry_t job;

  assign push = wb.valid && (wb.kind inside {EV_TOKEN, EV_WINDOW});

  bg_sched_queue #(
      .T      (entry_t),
      .DEPTH  (DEPTH),
      .RESERVE(RESERVE)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (event_entry),
      .in_valid_i    (push),
      .in_data_i     (entry),
      .out_valid_o   (job_valid_o),
      .out_ready_i   (job_ready_i),
      .out_data_o    (job),
      .free_o        (free),
      .room_o        (token_room),
      .reserve_room_o(window_room)
  );

  fv_sched_check #(
      .DEPTH  (DEPTH),
      .RESERVE(RESERVE),
      .SLOT_W (SLOT_W),
      .PAY_W  (PAY_W)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(event_valid),
      .event_slot_i (event_slot),
      .event_kind_i (event_kind),
      .payload_i    (payload_i),
      .push_i       (push),
      .push_token_i (entry.token),
      .push_slot_i  (wb.slot),
      .push_pay_i   (wb.payload),
      .free_i       (free),
      .window_room_i(window_room),
      .token_room_i (token_room),
      .job_valid_i  (job_valid_o),
      .job_ready_i  (job_ready_i),
      .job_token_i  (job.token),
      .job_slot_i   (job.slot),
      .job_pay_i    (job.seq[PAY_W-1:0]),
      .tag_a_i      (tag_a_i),
      .tag_b_i      (tag_b_i),
      .pair_done_o  (pair_done_o)
  );

  assign event_valid_o = event_valid;
  assign event_kind_o = event_kind;
  assign push_o = push;
  assign window_room_o = window_room;
  assign token_room_o = token_room;

  // Invariants for the induction, read from inside the design and the checker
  localparam int unsigned HeldW = CntW + 2;
  localparam logic [HeldW-1:0] Depth = HeldW'(DEPTH);

  logic h_flight;
  logic h_count;
  logic h_pointers;
  logic h_busy;
  logic h_a_pipe;
  logic h_b_pipe;
  logic h_a_inside;
  logic h_b_inside;
  logic h_bound;

  function automatic logic is_entry(stage_t stage);
    return stage.valid && (stage.kind inside {EV_TOKEN, EV_WINDOW});
  endfunction

  function automatic logic same_job(stage_t stage, logic token, logic [SLOT_W-1:0] slot,
                                    logic [PAY_W-1:0] payload);
    return is_entry(stage) && (stage.kind == EV_TOKEN) == token && stage.slot == slot &&
        stage.payload == payload;
  endfunction

  function automatic logic [HeldW-1:0] entries_after(int unsigned first);
    logic [HeldW-1:0] sum = '0;
    for (int unsigned k = 1; k <= PipeStages; k++) begin
      if (k > first && is_entry(stage_q[k])) sum = sum + 1'b1;
    end
    return sum;
  endfunction

  function automatic entry_t word_at(logic [HeldW-1:0] ahead);
    return u_queue.u_fifo.g_flops.mem[(int'(u_queue.u_fifo.rptr_q)+int'(ahead))%DEPTH];
  endfunction

  entry_t a_word;
  entry_t b_word;

  assign a_word = word_at(u_check.a_ahead_q);
  assign b_word = word_at(u_check.b_ahead_q);

  always_comb begin
    logic [3:0] in_flight;
    h_flight = u_queue.flight_q == CntW'(entries_after(0)) && u_check.flight_q == entries_after(0);
    h_count = HeldW'(u_queue.u_fifo.count_q) == u_check.held_q && u_check.held_q <= Depth;
    h_pointers = (int'(u_queue.u_fifo.rptr_q) + int'(u_queue.u_fifo.count_q)) % DEPTH ==
        int'(u_queue.u_fifo.wptr_q) && int'(u_queue.u_fifo.rptr_q) < DEPTH &&
        int'(u_queue.u_fifo.wptr_q) < DEPTH;
    h_busy = 1'b1;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      in_flight = 4'(event_valid && event_slot == SLOT_W'(s));
      for (int unsigned k = 1; k <= PipeStages; k++) begin
        in_flight = in_flight + 4'(stage_q[k].valid && stage_q[k].slot == SLOT_W'(s));
      end
      h_busy = h_busy && in_flight <= 4'd1 && u_slots.busy_q[s] == (in_flight != '0);
    end
    h_a_pipe = !u_check.a_in_pipe ||
        (u_check.a_age_q >= 1 && u_check.a_age_q <= PipeStages &&
         same_job(stage_q[u_check.a_age_q], u_check.a_id_q.token, u_check.a_id_q.slot,
                  u_check.a_id_q.payload) && u_check.a_wait_q == entries_after(u_check.a_age_q));
    h_b_pipe = !u_check.b_in_pipe ||
        (u_check.b_age_q >= 1 && u_check.b_age_q <= PipeStages &&
         same_job(stage_q[u_check.b_age_q], u_check.b_id_q.token, u_check.b_id_q.slot,
                  u_check.b_id_q.payload) && u_check.b_wait_q == entries_after(u_check.b_age_q));
    h_a_inside = !u_check.a_in_queue ||
        (u_check.a_age_q > PipeStages &&
         a_word.token == u_check.a_id_q.token && a_word.slot == 5'(u_check.a_id_q.slot) &&
         a_word.seq == 16'(u_check.a_id_q.payload));
    h_b_inside = !u_check.b_in_queue ||
        (u_check.b_age_q > PipeStages &&
         b_word.token == u_check.b_id_q.token && b_word.slot == 5'(u_check.b_id_q.slot) &&
         b_word.seq == 16'(u_check.b_id_q.payload));
    h_bound = !(u_check.a_in_queue && u_check.a_ready_q) ||
        HeldW'(u_check.a_age_q) + u_check.a_ahead_q <= HeldW'(DEPTH + PipeStages);
  end

`ifndef FORMAL
  a_h_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_flight)
  else $error("FAIL sched: flight counts disagree with the pipeline");
  a_h_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_count)
  else $error("FAIL sched: queue count disagrees with the jobs held");
  a_h_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_pointers)
  else $error("FAIL sched: queue pointers disagree with its count");
  a_h_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_busy)
  else $error("FAIL sched: busy slots disagree with the events in the pipeline");
  a_h_a_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_a_pipe)
  else $error("FAIL sched: job A not in its pipeline stage");
  a_h_b_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_b_pipe)
  else $error("FAIL sched: job B not in its pipeline stage");
  a_h_a_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_a_inside)
  else $error("FAIL sched: job A not in its queue entry");
  a_h_b_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_b_inside)
  else $error("FAIL sched: job B not in its queue entry");
  a_h_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_bound)
  else $error("FAIL sched: job A has more jobs ahead than its bound allows");
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_h_flight : assert (h_flight);
      a_h_count : assert (h_count);
      a_h_pointers : assert (h_pointers);
      a_h_busy : assert (h_busy);
      a_h_a_pipe : assert (h_a_pipe);
      a_h_b_pipe : assert (h_b_pipe);
      a_h_a_inside : assert (h_a_inside);
      a_h_b_inside : assert (h_b_inside);
      a_h_bound : assert (h_bound);
    end
  end

  // The proof starts in reset; later resets may come at any time
  logic start_q = 1'b1;
  always_ff @(posedge clk_i) start_q <= 1'b0;
  always_comb begin
    if (start_q) assume (!rst_ni);
  end
`endif

endmodule

// Random traffic through the scheduler's admission and job queue with the proof's properties
// in simulation: four slots due at random, random writebacks and commits, a consumer in
// phases, and resets
module tb_sched_queue_core
  import bg_sched_pkg::*;
#(
    parameter string       NAME    = "sched_queue",
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned RESERVE = 1,
    parameter int unsigned CYCLES  = 200000,
    parameter longint      SEED    = 64'h5eed_5c4e_d0de_0001
);

  localparam int unsigned IdxW = 32;
  localparam int unsigned PayW = 2;
  localparam int unsigned Slots = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic sched_en;
  logic [Slots-1:0] commit_pending;
  logic tick;
  logic n_seen;
  logic [IdxW-1:0] n_last;
  logic m_seen;
  logic [IdxW-1:0] m_last;
  logic interval_room;
  logic wb_choice;
  logic [IdxW-1:0] wb_main_due;
  logic [IdxW-1:0] wb_interval_due;
  logic [PayW-1:0] payload;
  logic grant;
  logic [1:0] grant_slot;
  logic answer;
  logic job_ready;
  logic tag_a;
  logic tag_b;
  logic event_valid;
  event_e event_kind;
  logic push;
  logic job_valid;
  logic window_room;
  logic token_room;
  logic pair_done;

  always #5 clk = !clk;

  fv_sched_top #(
      .DEPTH  (DEPTH),
      .RESERVE(RESERVE),
      .IDX_W  (IdxW),
      .PAY_W  (PayW)
  ) u_top (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sched_en_i       (sched_en),
      .commit_pending_i (commit_pending),
      .tick_i           (tick),
      .n_seen_i         (n_seen),
      .n_last_i         (n_last),
      .m_seen_i         (m_seen),
      .m_last_i         (m_last),
      .interval_room_i  (interval_room),
      .wb_choice_i      (wb_choice),
      .wb_main_due_i    (wb_main_due),
      .wb_interval_due_i(wb_interval_due),
      .payload_i        (payload),
      .grant_i          (grant),
      .grant_slot_i     (grant_slot),
      .answer_i         (answer),
      .job_ready_i      (job_ready),
      .tag_a_i          (tag_a),
      .tag_b_i          (tag_b),
      .event_valid_o    (event_valid),
      .event_kind_o     (event_kind),
      .push_o           (push),
      .job_valid_o      (job_valid),
      .window_room_o    (window_room),
      .token_room_o     (token_room),
      .pair_done_o      (pair_done)
  );

  // xorshift64, the same stream in every simulator
  longint unsigned rng = SEED;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic bit chance(int unsigned percent);
    return rand64() % 100 < longint'(percent);
  endfunction

  // A plain queue of the jobs as issued, as a second scoreboard on every job
  typedef struct packed {
    logic            token;
    logic [4:0]      slot;
    logic [PayW-1:0] payload;
  } job_id_t;

  job_id_t expected[$];
  job_id_t issued;
  job_id_t seen;
  int errors = 0;
  int jobs = 0;
  int tokens = 0;
  int windows = 0;
  int pairs = 0;
  int resets = 0;
  int window_waits = 0;
  int bursts = 0;
  int unsigned recent = 0;

  assign issued = '{event_kind == EV_TOKEN, 5'(u_top.event_slot), payload};
  assign seen   = '{u_top.job.token, u_top.job.slot, u_top.job.seq[PayW-1:0]};

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $display("FAIL %s: job %p from an empty queue", NAME, seen);
        end else begin
          if (seen !== expected[0]) begin
            errors++;
            if (errors < 10) $display("FAIL %s: job %p, expected %p", NAME, seen, expected[0]);
          end
          void'(expected.pop_front());
          jobs++;
        end
      end
      if (event_valid && event_kind inside {EV_TOKEN, EV_WINDOW}) begin
        expected.push_back(issued);
        if (event_kind == EV_TOKEN) tokens++;
        else windows++;
      end
      // three tokens or windows issued in three cycles met one room reading
      recent = {recent[1:0], event_valid && event_kind inside {EV_TOKEN, EV_WINDOW}};
      if (recent[2:0] == 3'b111) bursts++;
      if (token_room && !window_room) window_waits++;
      if (pair_done) pairs++;
    end
  end

  initial begin
    automatic int unsigned due_rate = 80;
    automatic int unsigned ready_rate = 50;
    automatic int unsigned choice_rate = 30;
    sched_en = 1'b0;
    commit_pending = '0;
    tick = 1'b0;
    n_seen = 1'b0;
    n_last = '0;
    m_seen = 1'b0;
    m_last = '0;
    interval_room = 1'b0;
    wb_choice = 1'b0;
    wb_main_due = '0;
    wb_interval_due = '0;
    payload = '0;
    grant = 1'b0;
    grant_slot = '0;
    answer = 1'b0;
    job_ready = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of filling, draining and streaming
      if (cycle % 1000 == 0) begin
        due_rate = 50 + int'(rand64() % 51);
        ready_rate = int'(rand64() % 101);
        choice_rate = 10 + int'(rand64() % 41);
      end
      sched_en = chance(95);
      commit_pending = 4'(rand64());
      tick = chance(60);
      n_seen = chance(98);
      m_seen = chance(98);
      // a due index equal to the last index is due; one ahead is not
      n_last = chance(due_rate) ? '0 : IdxW'(rand64());
      m_last = chance(due_rate) ? '0 : IdxW'(rand64());
      interval_room = chance(70);
      wb_choice = chance(choice_rate);
      wb_main_due = '0;
      wb_interval_due = '0;
      payload = PayW'(rand64());
      grant = chance(30);
      grant_slot = 2'(rand64());
      answer = chance(30);
      job_ready = chance(ready_rate);
      tag_a = chance(20);
      tag_b = chance(20);
      @(negedge clk);
      if (cycle % 40000 == 20000) begin
        rst_n = 1'b0;
        expected.delete();
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (pairs < 1000 || tokens < 5000 || windows < 5000 || bursts < 1000 || window_waits < 1000)
    begin
      $display("FAIL %s: too little traffic: %0d pairs, %0d tokens, %0d windows", NAME, pairs,
               tokens, windows);
      $display("FAIL %s: %0d bursts of three, %0d cycles with window room only low", NAME, bursts,
               window_waits);
      $fatal(1);
    end else if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", NAME, errors);
      $fatal(1);
    end else begin
      $display("%s: %0d jobs (%0d tokens, %0d windows), %0d tagged pairs, %0d resets", NAME, jobs,
               tokens, windows, pairs, resets);
      $display("%s: %0d bursts of three, %0d cycles with window room only low", NAME, bursts,
               window_waits);
      $display("PASS %s", NAME);
      $finish;
    end
  end

  // Watchdog
  int unsigned wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > CYCLES + 1000) begin
      $display("FAIL %s: watchdog", NAME);
      $fatal(1);
    end
  end

endmodule

// Scheduler testbench: tick and 250 kHz sources, host, tracking-loop and correlator models,
// and a scoreboard against the transaction model of the specification

module tb_sched_core #(
    parameter string           NAME        = "sched",
    parameter int unsigned     SCEN        = 0,
    parameter int unsigned     DIV         = 32,
    parameter int unsigned     FE          = bg_pkg::BG_FE_DELAY_Q4,
    parameter longint unsigned N0          = 64'd0,
    parameter int unsigned     SLOTS_USED  = 8,
    parameter int unsigned     RUN_SAMPLES = 40000,
    parameter int unsigned     SEED        = 1,
    parameter bit              KEEP_SWEEP  = 1'b0
);
  import bg_pkg::*;

  // Scenarios
  localparam int unsigned ScenPlace = 0;
  localparam int unsigned ScenCommit = 1;
  localparam int unsigned ScenUpdate = 2;
  localparam int unsigned ScenStress = 3;
  localparam int unsigned ScenOverflow = 4;
  localparam int unsigned ScenWrap = 5;
  localparam int unsigned ScenReset = 6;
  localparam int unsigned ScenLead = 7;
  localparam int unsigned ScenDeadline = 8;
  localparam int unsigned ScenFreeze = 9;
  localparam int unsigned ScenKeep = 10;
  localparam int unsigned ScenFull = 11;
  localparam int unsigned ScenRoom = 12;
  localparam int unsigned ScenHistory = 13;
  localparam bit Overflowing = (SCEN == ScenOverflow) || (SCEN == ScenFull) || (SCEN == ScenRoom);

  localparam int unsigned QueueDepth = 128;
  localparam int unsigned BbLag = 10;
  localparam int unsigned LateBound = (SCEN == ScenLead) ? 24 : 160;
  localparam longint unsigned WatchdogCycles = 64'(RUN_SAMPLES + 30000) * 64'(DIV) + 400000;
  localparam int unsigned PastSlot = 5;
  // Tick history depth of the specification, and the first slot of the history test's starts
  // around the first tick after reset
  localparam int unsigned HistDepth = 128;
  localparam int unsigned HistIndexW = $clog2(HistDepth);
  localparam int unsigned FirstTickSlot = 8;
  localparam int unsigned CollisionSlot = 10;
  localparam int unsigned CollisionRounds = 8;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic sched_en;
  logic [BG_SLOTS-1:0] commit_pending;
  logic tick_valid, tick_ready;
  bg_tick_t tick;
  logic bb_valid, bb_ready;
  bg_bb_t bb;
  logic upd_valid, upd_ready;
  bg_upd_t upd;
  logic grant_valid, grant_ready;
  bg_grant_t grant;
  logic commit_valid, commit_ready;
  bg_commit_t commit;
  logic cfgbc_valid, cfgbc_ready;
  bg_cfgbc_t cfgbc;
  logic job_valid, job_ready;
  bg_job_t job;
  logic xint_valid, xint_ready;
  bg_xint_t xint;
  bg_err_t  err;

  bg_sched #(
      .CFG        (bg_pkg::BG_CFG_BUILD),
      .FE_DELAY_Q4(FE)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sched_en_i      (sched_en),
      .commit_pending_i(commit_pending),
      .tick_valid_i    (tick_valid),
      .tick_ready_o    (tick_ready),
      .tick_i          (tick),
      .bb_valid_i      (bb_valid),
      .bb_ready_o      (bb_ready),
      .bb_i            (bb),
      .upd_valid_i     (upd_valid),
      .upd_ready_o     (upd_ready),
      .upd_i           (upd),
      .grant_valid_o   (grant_valid),
      .grant_ready_i   (grant_ready),
      .grant_o         (grant),
      .commit_valid_i  (commit_valid),
      .commit_ready_o  (commit_ready),
      .commit_i        (commit),
      .cfgbc_valid_i   (cfgbc_valid),
      .cfgbc_ready_o   (cfgbc_ready),
      .cfgbc_i         (cfgbc),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .xint_valid_o    (xint_valid),
      .xint_ready_i    (xint_ready),
      .xint_o          (xint),
      .err_o           (err)
  );

  // Model
  import "DPI-C" function void sm_reset(input int fe);
  import "DPI-C" function void sm_commit(
    input int slot,
    input int grant_enabled,
    input int accepted,
    input int ctrl,
    input int start_lo,
    input int start_hi,
    input int start_frac,
    input int gri,
    input int gri_frac,
    input int pulses,
    input int code,
    input int track
  );
  import "DPI-C" function int sm_update(
    input int slot,
    input int take_at,
    input int seq,
    input longint step,
    input longint rate,
    input int cycle
  );
  import "DPI-C" function int sm_enabled(input int slot);
  import "DPI-C" function int sm_next_job(
    input int slot,
    output int token,
    output int seq,
    output int parity,
    output int start,
    output int late,
    output int pulse,
    output int last,
    output int data,
    output int code_neg,
    output int m0,
    output int sub,
    output int ntaps,
    output int npulses,
    output longint g_n,
    output int g_frac,
    output int due
  );
  import "DPI-C" function int sm_next_interval(
    input  int slot,
    output int seq,
    output int pulse,
    output int last_pulse,
    output int first,
    output int last,
    output int due
  );
  import "DPI-C" function int sm_peek_job(
    input  int slot,
    output int token,
    output int due
  );
  import "DPI-C" function int sm_advance_due(
    input  int slot,
    input  int seq,
    output int due
  );
  import "DPI-C" function int sm_peek_interval(
    input  int slot,
    output int due
  );

  // Random numbers (xorshift32, the same on every simulator)
  logic [31:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned count);
    logic [63:0] product;
    product = 64'(rnd()) * 64'(count);
    return int'(product[63:32]);
  endfunction

  // Timestamp of a sample, any injective function will do
  function automatic bg_time_t ts_of(longint unsigned n);
    bg_time_t t;
    t.sec  = 48'(n >> 12);
    t.ns   = {n[11:0], 20'h5a5a5} ^ 32'(n * 7);
    t.frac = 16'(n[15:0] ^ 16'h3c3c);
    return t;
  endfunction

  logic past_slot_on;
  logic race_armed;
  logic [31:0] race_due;
  int unsigned race_offset;
  int unsigned race_seq;
  longint unsigned race_at;
  int unsigned races;
  logic relaxed;
  longint unsigned freeze_at;
  int unsigned frozen_pushes;
  int unsigned kept_updates;
  int unsigned kept_late;
  int unsigned kept_refused;

  // Failure reporting
  int unsigned errors;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s at cycle %0d: %s", NAME, cycle, what);
  endfunction

  // Stream arrival records, indexed by the low 16 bits of n and m
  longint unsigned tick_seen_n[65536];
  longint unsigned tick_seen_cycle[65536];
  longint unsigned bb_seen_m[65536];
  longint unsigned bb_seen_cycle[65536];
  longint unsigned n_next;
  longint unsigned n_last;
  longint unsigned n_first;
  logic n_any;
  longint unsigned m_last;
  logic m_any;
  logic gen_on;
  int unsigned phase;

  // Arrival cycle of a due index, or -1 when it has not arrived
  function automatic longint arrival(logic is_m, logic [31:0] due);
    longint unsigned last;
    logic any;
    longint unsigned full;
    logic [31:0] diff;
    last = is_m ? m_last : n_last;
    any  = is_m ? m_any : n_any;
    if (!any) return -1;
    diff = last[31:0] - due;
    if (diff[31]) return -1;
    full = last - 64'(diff);
    if (last - full > 60000) return 0;
    if (is_m) begin
      if (bb_seen_m[full[15:0]] != full) return 0;
      return longint'(bb_seen_cycle[full[15:0]]);
    end
    if (tick_seen_n[full[15:0]] != full) return 0;
    return longint'(tick_seen_cycle[full[15:0]]);
  endfunction

  // Tick and 250 kHz sources
  always @(posedge clk) begin
    tick_valid <= 1'b0;
    bb_valid   <= 1'b0;
    if (gen_on && tick_ready) begin
      if (phase == 0) begin
        tick_valid <= 1'b1;
        tick.n <= n_next;
        tick.ts <= ts_of(n_next);
        tick.inc <= 48'h0003_2000_0000;
        tick_seen_n[n_next[15:0]] = n_next;
        tick_seen_cycle[n_next[15:0]] = cycle + 1;
        // Deadline race: the advance takes the store four cycles after the tick that makes it
        // due, and an update is classified one cycle after its handshake, so an update handed
        // over up to three cycles after that tick is in time
        if (race_armed && n_next[31:0] == race_due) race_at = cycle + 1 + 64'(race_offset);
        if (!n_any) n_first = n_next;
        n_last = n_next;
        n_any  = 1'b1;
      end
      if (phase == 3 && n_last[1:0] == 2'd3 && n_last >= 64'(4 * BbLag)) begin
        bb_valid <= 1'b1;
        bb.m <= (n_last >> 2) - 64'(BbLag);
        bb.loop0 <= '0;
        bb.loop1 <= '0;
        bb_seen_m[16'((n_last>>2)-64'(BbLag))] = (n_last >> 2) - 64'(BbLag);
        bb_seen_cycle[16'((n_last>>2)-64'(BbLag))] = cycle + 1;
        m_last = (n_last >> 2) - 64'(BbLag);
        m_any = 1'b1;
      end
      if (phase == 0) n_next = n_next + 1;
      phase = (phase + 1 == DIV) ? 0 : phase + 1;
    end
  end

  // Host: shadow words, pending bits, grant, broadcast and answer
  logic [31:0] shadow[BG_SLOTS][16];
  logic refuse_next[BG_SLOTS];
  longint unsigned pending_since[BG_SLOTS];
  int unsigned grants_enabled;
  int unsigned grants_disabled;
  int unsigned commits_done;
  logic host_busy;
  logic shuffle_words;

  int unsigned epoch;
  logic host_on[BG_SLOTS];
  int unsigned late_tokens;
  int unsigned discarded;
  longint unsigned common_start;
  int unsigned start_tokens;
  int unsigned refusals;
  longint unsigned host_free;

  // One grant, broadcast and answer; gives up when a reset comes in between. Inputs of the
  // DUT are driven with blocking assignments after the falling edge.
  task automatic host_transaction();
    int unsigned slot;
    int unsigned my_epoch;
    logic was_enabled;
    logic accept;
    logic answer_first;
    longint unsigned asked;
    int unsigned order[16];
    int unsigned gap;
    my_epoch = epoch;
    slot = grant.slot;
    host_on[slot] = 1'b1;
    was_enabled = grant.enabled;
    if (!commit_pending[slot]) fail($sformatf("grant for slot %0d without a pending commit", slot));
    // A disabled slot is granted at once, or as soon as the previous commit is through
    asked = (pending_since[slot] > host_free) ? pending_since[slot] : host_free;
    if (!was_enabled && cycle - asked > 40) begin
      fail($sformatf(
           "disabled slot %0d granted %0d cycles after its request",
           slot,
           cycle - pending_since[slot]
           ));
    end
    if (was_enabled) grants_enabled++;
    else grants_disabled++;
    check_commit_point(slot, was_enabled);
    if (SCEN == ScenKeep && was_enabled && updates_on && !KEEP_SWEEP) stage_kept_update(slot, 0);
    gap = below(SCEN == ScenCommit ? 40 : 4);
    repeat (gap) @(negedge clk);
    if (epoch != my_epoch) return;
    grant_ready = 1'b1;
    @(negedge clk);
    grant_ready = 1'b0;
    accept = !refuse_next[slot];
    // Starts exactly at the minimum lead, and one sample more, as seen at the grant
    if (SCEN == ScenLead && slot < 2 && !past_slot_on) begin
      {shadow[slot][2], shadow[slot][1]} = n_last + 64'(2000 + slot);
    end
    // The host refuses an enabling start outside START_LEAD to 2^30 samples ahead, except
    // the starts in the past of the lead and history tests
    if (shadow[slot][0][0] && (!was_enabled || shadow[slot][0][1]) && !past_slot_on &&
        SCEN != ScenHistory) begin
      longint lead;
      lead = longint'({shadow[slot][2], shadow[slot][1]} - n_last);
      if (lead < 2000 || lead > (64'd1 << 30)) accept = 1'b0;
    end
    if (!accept) refusals++;
    answer_first = (SCEN == ScenCommit) && (below(2) == 0);
    if (answer_first) begin
      send_answer(slot, accept, my_epoch);
      if (epoch != my_epoch) return;
    end
    if (accept) begin
      for (int w = 0; w < 16; w++) order[w] = w;
      if (shuffle_words) begin
        for (int w = 15; w > 0; w--) begin
          int unsigned k;
          int unsigned t;
          k = below(w + 1);
          t = order[w];
          order[w] = order[k];
          order[k] = t;
        end
      end
      for (int w = 0; w < 16; w++) begin
        if (SCEN == ScenCommit) begin
          gap = below(3);
          repeat (gap) @(negedge clk);
        end
        if (epoch != my_epoch) return;
        cfgbc_valid = 1'b1;
        cfgbc.slot  = 5'(slot);
        cfgbc.word  = 4'(order[w]);
        cfgbc.data  = shadow[slot][order[w]];
        cfgbc.last  = w == 15;
        @(negedge clk);
        cfgbc_valid = 1'b0;
      end
    end
    if (!answer_first) begin
      gap = below(SCEN == ScenCommit ? 30 : 3);
      repeat (gap) @(negedge clk);
      if (epoch != my_epoch) return;
      send_answer(slot, accept, my_epoch);
      if (epoch != my_epoch) return;
    end
    // The same update handed over 0 to 11 cycles after the answer, around the APPLY event
    if (SCEN == ScenKeep && was_enabled && updates_on && KEEP_SWEEP) begin
      stage_kept_update(slot, kept_updates % 12);
    end
    sm_commit(slot, was_enabled, accept, shadow[slot][0], shadow[slot][1], shadow[slot][2],
              shadow[slot][3], shadow[slot][4], shadow[slot][5], shadow[slot][6], shadow[slot][7],
              shadow[slot][8]);
    refuse_next[slot] = 1'b0;
    host_on[slot] = 1'b0;
    commits_done++;
    host_free = cycle;
  endtask

  task automatic send_answer(int unsigned slot, logic accept, int unsigned my_epoch);
    commit_valid = 1'b1;
    commit.slot = 5'(slot);
    commit.accepted = accept;
    while (!commit_ready && epoch == my_epoch) @(negedge clk);
    if (epoch != my_epoch) return;
    @(negedge clk);
    commit_valid = 1'b0;
    commit_pending[slot] = 1'b0;
  endtask

  task automatic host_serve();
    forever begin
      @(negedge clk);
      if (rst_n && grant_valid && !grant_ready) host_transaction();
    end
  endtask

  // Settings of a slot: random, legal, with enough room for the group chain
  task automatic make_settings(int unsigned slot, logic enable, logic restart,
                               longint unsigned lead, int unsigned npulses_min);
    int unsigned npulses;
    int unsigned spacing;
    int unsigned gri;
    longint unsigned start;
    if (SCEN == ScenRoom) begin
      npulses = 1;
      spacing = 320;
      gri = 2000;
    end else if (SCEN == ScenFull) begin
      npulses = 16;
      spacing = 320;
      gri = (npulses - 1) * spacing + 2000;
    end else if (SCEN == ScenFreeze) begin
      // Spacings at both ends, so that a pause can end on one slot's window while another slot
      // holds several intervals
      npulses = 16;
      spacing = (slot % 2 == 0) ? 320 : 616;
      gri = (npulses - 1) * spacing + 2000 + below(600);
    end else if (SCEN == ScenStress || SCEN == ScenOverflow) begin
      npulses = (slot % 2 == 0) ? 16 : 8;
      spacing = 320;
      gri = (npulses - 1) * spacing + 2000 + below(64);
    end else begin
      npulses = npulses_min + below(17 - npulses_min);
      spacing = 320 + 4 * below(SCEN == ScenPlace ? 300 : 75);
      gri = (npulses - 1) * spacing + 2000 + below(SCEN == ScenPlace ? 3000 : 600);
    end
    start = (common_start != 0) ? common_start : n_last + lead;
    shadow[slot][0] = {11'd0, 5'(npulses), 8'(slot), 6'd0, restart, enable};
    shadow[slot][1] = start[31:0];
    shadow[slot][2] = start[63:32];
    shadow[slot][3] = rnd();
    shadow[slot][4] = {8'd0, 24'(gri)};
    shadow[slot][5] = rnd();
    shadow[slot][6] = {rnd() & 32'hffff_0000} | 32'(spacing);
    shadow[slot][7] = rnd();
    shadow[slot][8] = {17'd0, 7'(below(65)), 8'(below(256))};
    for (int w = 9; w < 16; w++) shadow[slot][w] = rnd();
    // One tracking point and tap count everywhere, so every pulse is a burst of 32 windows
    if (SCEN == ScenFull || SCEN == ScenRoom) shadow[slot][8] = {17'd0, 7'd64, 8'd20};
  endtask

  task automatic request_commit(int unsigned slot);
    while (commit_pending[slot]) @(negedge clk);
    @(negedge clk);
    commit_pending[slot] = 1'b1;
    pending_since[slot]  = cycle;
  endtask

  // Tick history: a token finds its tick's timestamp when the tick came after the first tick
  // since reset and is less than HistDepth ticks old at the lookup. The lookup is six cycles
  // before the push and our n_last runs at most one cycle ahead of the block's, so at most one
  // tick lies between them at DIV 32: an age of HistDepth at the push may go either way.
  int unsigned hist_hit_near;
  int unsigned hist_miss_near;
  int unsigned hist_hit_early;
  int unsigned hist_miss_first;
  int unsigned hist_collisions;
  logic collision_on[BG_SLOTS];
  logic [31:0] collision_n[BG_SLOTS];

  // A token that reads the history in the cycle in which the tick 128 samples after its own
  // overwrites that entry is 127 ticks old and must get the old word
  always @(posedge clk) begin
    if (rst_n && dut.u_pipe.hist_read && dut.tick &&
        dut.tick_i.n[HistIndexW-1:0] == dut.u_pipe.hist_index) begin
      collision_on[dut.u_pipe.ctx_q[1].slot] = 1'b1;
      collision_n[dut.u_pipe.ctx_q[1].slot]  = dut.tick_i.n[31:0];
    end
    if (rst_n && dut.entry_valid && dut.entry.token && collision_on[dut.entry.slot]) begin
      collision_on[dut.entry.slot] = 1'b0;
      if (collision_n[dut.entry.slot] == dut.entry.g.n[31:0] + 32'(HistDepth)) begin
        hist_collisions++;
        if (dut.entry.lost) begin
          fail($sformatf(
               "slot %0d: token read with its entry's next write marked lost", dut.entry.slot));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && n_any && dut.entry_valid && dut.entry.token) begin
      logic [31:0] age;
      logic [31:0] since;
      logic before_first;
      age = n_last[31:0] - dut.entry.g.n[31:0];
      since = n_last[31:0] - n_first[31:0];
      before_first = age > since;
      if (!before_first && age < 32'(HistDepth) && dut.entry.lost) begin
        fail($sformatf("slot %0d: token %0d ticks old marked lost", dut.entry.slot, age));
      end
      if ((before_first || age > 32'(HistDepth)) && !dut.entry.lost) begin
        fail($sformatf(
             "slot %0d: token %0d ticks old, %0d ticks after reset, not marked lost",
             dut.entry.slot,
             age,
             since
             ));
      end
      if (!dut.entry.lost && age >= 32'(HistDepth - 8)) hist_hit_near++;
      if (dut.entry.lost && age > 32'(HistDepth) && age <= 32'(HistDepth + 8)) hist_miss_near++;
      if (!dut.entry.lost && since < 32'(HistDepth)) hist_hit_early++;
      if (dut.entry.lost && before_first && age < 32'(HistDepth)) hist_miss_first++;
    end
  end

  // The commit point of an enabled slot lies between its groups
  longint unsigned last_interval_seq[BG_SLOTS];
  logic last_interval_was_last[BG_SLOTS];
  logic interval_any[BG_SLOTS];

  function automatic void check_commit_point(int unsigned slot, logic was_enabled);
    if (was_enabled && interval_any[slot] && !last_interval_was_last[slot]) begin
      fail($sformatf("slot %0d granted inside a group", slot));
    end
  endfunction

  // Tracking-loop model: one update per group, in time, late or missing
  typedef struct {
    longint unsigned at;
    int unsigned slot;
    int unsigned take_at;
    int unsigned seq;
  } upd_plan_t;

  upd_plan_t upd_plans[$];
  logic late_plan[BG_SLOTS];
  int unsigned late_plan_seq[BG_SLOTS];
  int unsigned expect_late;
  int unsigned seen_late;
  int unsigned updates_sent;
  logic updates_on;

  // Updates of the next group handed over while a commit without restart is open (in time), or
  // of the group just advanced (late); either waits in the store for the next advance
  task automatic stage_kept_update(int unsigned slot, int unsigned delay);
    upd_plan_t plan;
    logic late;
    late = kept_updates % 4 >= 2;
    plan.at = cycle + 64'(delay);
    plan.slot = slot;
    plan.take_at = (int'(last_interval_seq[slot]) + 1) & 32'hffff;
    plan.seq = late ? int'(last_interval_seq[slot]) & 32'hffff : plan.take_at;
    upd_plans.push_front(plan);
    kept_updates++;
    if (late) kept_late++;
    if (refuse_next[slot]) kept_refused++;
    if (delay == 0) begin
      // Handed over and classified before the host goes on
      repeat (3) @(negedge clk);
      if (upd_plans.size() != 0 && upd_plans[0].slot == slot && upd_plans[0].at == plan.at) begin
        fail("kept update not handed over");
      end
    end
  endtask

  task automatic keep_commit(int unsigned slot);
    while (commit_pending[slot] || host_on[slot]) @(negedge clk);
    make_settings(slot, 1'b1, 1'b0, 64'(2000), 1);
    refuse_next[slot] = below(4) == 0;
    request_commit(slot);
  endtask


  function automatic void plan_updates(int unsigned slot, int unsigned seq, logic last_pulse,
                                       int unsigned pulse);
    int unsigned pick;
    upd_plan_t plan;
    int due;
    if (!updates_on) return;
    if (SCEN == ScenDeadline) begin
      if (last_pulse && sm_advance_due(slot, seq, due) != 0) begin
        race_armed = 1'b1;
        race_due = due;
        race_offset = 2 + races % 4;
        race_seq = seq;
        race_at = '1;
        races++;
      end
      return;
    end
    // A late update of the previous group goes out after this group's first interval
    if (pulse == 0 && late_plan[slot]) begin
      late_plan[slot] = 1'b0;
      plan.at = cycle + 64'(below(500)) * DIV;
      plan.slot = slot;
      plan.take_at = seq;
      plan.seq = late_plan_seq[slot];
      upd_plans.push_back(plan);
    end
    if (!last_pulse) return;
    pick = below(100);
    if (SCEN == ScenUpdate && pick < 35) begin
      late_plan[slot] = 1'b1;
      late_plan_seq[slot] = seq;
    end else if (pick < 93) begin
      plan.at = cycle + 64'(below(1000)) * DIV;
      plan.slot = slot;
      plan.take_at = seq;
      plan.seq = seq;
      upd_plans.push_back(plan);
      // A second update of the same group on the next cycle is summed with the first
      if (SCEN == ScenUpdate && below(4) == 0) upd_plans.push_back(plan);
    end
  endfunction

  task automatic upd_driver();
    forever begin
      @(negedge clk);
      upd_valid = 1'b0;
      if (!rst_n || !upd_ready) continue;
      if (race_armed && race_at == cycle) begin
        int cls;
        longint step;
        step = longint'($signed(rnd())) * 64'd40;
        race_armed = 1'b0;
        cls = sm_update(0, (race_offset <= 3) ? race_seq : race_seq + 1, race_seq, step, 0, 1);
        if (cls == 1) expect_late++;
        if ((cls == 1) != (race_offset > 3)) fail("deadline race classified wrongly by the model");
        upd_valid = 1'b1;
        upd.slot = 5'd0;
        upd.seq = 16'(race_seq);
        upd.phase_step = 48'(step);
        upd.rate = '0;
        upd.cycle_shift = 8'd1;
        updates_sent++;
        continue;
      end
      for (int i = 0; i < upd_plans.size(); i++) begin
        if (upd_plans[i].at <= cycle) begin
          upd_plan_t plan;
          int cls;
          longint step;
          longint rate;
          int cyc;
          plan = upd_plans[i];
          upd_plans.delete(i);
          step = longint'($signed(rnd())) * 64'd40;
          rate = longint'($signed(rnd())) >>> 10;
          cyc  = int'(below(5)) - 2;
          cls  = sm_update(plan.slot, plan.take_at, plan.seq, step, rate, cyc);
          if (cls == 1) expect_late++;
          if (cls == 2) discarded++;
          upd_valid = 1'b1;
          upd.slot = 5'(plan.slot);
          upd.seq = 16'(plan.seq);
          upd.phase_step = 48'(step);
          upd.rate = 48'(rate);
          upd.cycle_shift = 8'(cyc);
          updates_sent++;
          break;
        end
      end
    end
  endtask

  // Interval consumer: random stalls in the commit test, a long one in the overflow test
  always @(negedge clk) begin
    if (SCEN == ScenCommit) xint_ready = below(3) != 0;
    else if (SCEN == ScenOverflow) xint_ready = !corr_hold;
  end

  // Correlator model
  int unsigned corr_busy;
  logic corr_hold;
  int unsigned corr_quota;
  int unsigned queue_peak;
  int unsigned queue_held;

  assign queue_held = dut.u_queue.u_fifo.count_o;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
      corr_busy <= 0;
    end else if (SCEN == ScenStress || Overflowing || SCEN == ScenCommit) begin
      if (job_valid && job_ready) begin
        job_ready <= 1'b0;
        if (corr_quota != 0) corr_quota <= corr_quota - 1;
        corr_busy <= ((job.kind == BG_JOB_WINDOW) ? 159 : 3) + ((below(4) == 0) ? 300 : 0);
      end else if (corr_busy != 0) begin
        corr_busy <= corr_busy - 1;
      end else begin
        job_ready <= !corr_hold && corr_quota != 0;
      end
    end else begin
      job_ready <= 1'b1;
    end
    if (queue_held > queue_peak) queue_peak = queue_held;
    if (SCEN == ScenRoom && rst_n && dut.entry_valid && queue_held >= QueueDepth) begin
      fail($sformatf("job pushed into a full queue (%0d entries)", queue_held));
    end
  end

  // Queue-full pulses: the window of the pulse's slot waits, so the next window that slot pushes
  // carries lost. A window granted in the cycle the room runs out has taken its entry and raises
  // no pulse. The slot field belongs to queue_full only when no other pulse shares the cycle.
  logic expect_lost_next[BG_SLOTS];
  int unsigned full_attributed;
  int unsigned blocked_granted;

  always @(posedge clk) begin
    if (SCEN == ScenFull && rst_n) begin
      if (dut.entry_valid && !dut.entry.token && expect_lost_next[dut.entry.slot]) begin
        if (!dut.entry.lost) begin
          fail($sformatf(
               "queue_full pulse for slot %0d, but its next window was pushed without lost",
               dut.entry.slot
               ));
        end
        expect_lost_next[dut.entry.slot] = 1'b0;
      end
      if (err.queue_full && !err.lost_window && !err.late_update) begin
        expect_lost_next[err.slot] = 1'b1;
        full_attributed++;
      end
      if (|(dut.u_slots.blocked & dut.u_slots.arb_onehot[BG_SLOTS-1:0])) blocked_granted++;
    end
  end

  // Windows taken more than WindowLate beats after their due beat are lost. Up to two beats can
  // pass between the grant and the push as this bench counts them, so a window pushed more than
  // WindowLate + 2 beats late must be lost and one pushed at most WindowLate beats late must not
  localparam int unsigned WindowLate = 4;
  bit late_allowed[bit [36:0]];
  int unsigned late_pushes;

  always @(posedge clk) begin
    if (rst_n && dut.entry_valid && !dut.entry.token && m_any) begin
      logic [31:0] beats;
      beats = m_last[31:0] - (dut.entry.aux[63:32] + 32'd78);
      late_allowed[{dut.entry.slot, dut.entry.aux[63:32]}] = !beats[31] && beats > WindowLate;
      if (!beats[31] && beats > WindowLate + 2) begin
        late_pushes++;
        if (!dut.entry.lost) begin
          fail($sformatf("slot %0d: window pushed %0d beats after its due beat without lost",
                         dut.entry.slot, beats));
        end
      end
    end
  end

  // Catch-up after a pause. A window pushed while a slot still has an interval more than
  // CatchUp + 4 samples overdue must be lost. That interval is seen when it is sent, so the windows
  // pushed in the first CatchSpan samples after the pause are kept until then, and those are the
  // windows that may be lost for the catch-up (the bench does not see advances and commits).
  localparam int unsigned CatchUp = 128;
  localparam int unsigned CatchSpan = 100;
  typedef struct {
    longint unsigned cycle;
    longint unsigned n;
    int unsigned slot;
    logic lost;
    logic late;  // or lost for its group
  } resumed_push_t;
  resumed_push_t resumed_pushes[$];
  int unsigned last_interval_pulse[BG_SLOTS];
  logic pushed_untimed[BG_SLOTS];
  logic sched_en_was;
  logic resumed;
  longint unsigned resume_cycle;
  bit catch_allowed[bit [36:0]];
  int unsigned catch_must;

  always @(posedge clk) begin
    if (rst_n && !sched_en) resumed = 1'b0;
    if (rst_n && sched_en && !sched_en_was) begin
      resumed = 1'b1;
      resume_cycle = cycle;
      resumed_pushes.delete();
    end
    sched_en_was = sched_en;
    if (rst_n && dut.entry_valid && dut.entry.token) pushed_untimed[dut.entry.slot] = dut.entry.lost;
    if (rst_n && dut.entry_valid && !dut.entry.token) begin
      logic [31:0] beats;
      logic in_span;
      beats = m_last[31:0] - (dut.entry.aux[63:32] + 32'd78);
      in_span = resumed && cycle < resume_cycle + 64'(CatchSpan * DIV);
      catch_allowed[{dut.entry.slot, dut.entry.aux[63:32]}] = in_span;
      if (in_span) begin
        resumed_pushes.push_back('{cycle, n_last, dut.entry.slot, dut.entry.lost,
                                   pushed_untimed[dut.entry.slot] ||
                                   (m_any && !beats[31] && beats > WindowLate)});
      end
    end
  end

  // Called at an interval's handshake with how far it was overdue
  function automatic void check_catch_up(int unsigned slot, longint overdue);
    if (!resumed || overdue <= longint'(CatchUp + 4)) return;
    foreach (resumed_pushes[k]) begin
      // Pushed before the interval was granted, while it was already that far overdue. The
      // interval leaves at least nine cycles after its grant, and at most eight more when the
      // interval FIFO holds others, and the window eight cycles after its own grant.
      if (resumed_pushes[k].cycle + 16 < cycle &&
          overdue - longint'(n_last - resumed_pushes[k].n) > longint'(CatchUp + 4)) begin
        if (!resumed_pushes[k].late) catch_must++;
        if (!resumed_pushes[k].lost) begin
          fail($sformatf(
               "slot %0d: window pushed at cycle %0d while slot %0d had an interval %0d samples overdue, not lost",
               resumed_pushes[k].slot, resumed_pushes[k].cycle, slot,
               overdue - longint'(n_last - resumed_pushes[k].n)));
        end
        resumed_pushes[k].lost = 1'b1;
      end
    end
  endfunction

  // Push lateness of windows and tokens, seen at the queue input
  longint unsigned push_late_max;

  always @(posedge clk) begin
    // Events granted before the freeze leave the pipeline within 12 cycles
    if (rst_n && (dut.entry_valid || dut.interval_valid) && !sched_en && cycle > freeze_at + 12)
    begin
      frozen_pushes++;
    end
    if (rst_n && dut.entry_valid && !relaxed && !(past_slot_on && dut.entry.slot == PastSlot)) begin
      longint came;
      if (dut.entry.token) came = arrival(1'b0, dut.entry.g.n[31:0]);
      else came = arrival(1'b1, dut.entry.aux[63:32] + 32'd78);
      if (came > 0 && cycle - 64'(came) > push_late_max) push_late_max = cycle - 64'(came);
    end
  end

  // Scoreboard
  int unsigned jobs_checked;
  int unsigned windows_checked;
  int unsigned tokens_checked;
  int unsigned intervals_checked;
  int unsigned lost_windows;
  int unsigned lost_tokens;
  int unsigned lost_pulses;
  int unsigned queue_full_pulses;
  longint unsigned last_main_cycle[BG_SLOTS];
  // Windows of a group whose token found no timestamp must all be lost
  logic untimed[BG_SLOTS];
  int unsigned untimed_windows;
  int unsigned late_windows;
  int unsigned catch_windows;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) check_job();
    if (rst_n && xint_valid && xint_ready) check_interval();
    if (rst_n && err.lost_window) lost_pulses++;
    if (rst_n && err.late_update) seen_late++;
    if (rst_n && err.queue_full) queue_full_pulses++;
    if (rst_n && err.adc_frame) fail("adc_frame pulse from the scheduler");
  end

  function automatic void check_job();
    int token, seq, parity, start, late, pulse, last, data, code_neg, m0, sub, ntaps, npulses;
    int g_frac, due;
    longint g_n;
    longint came;
    int slot;
    slot = job.slot;
    if (sm_next_job(
            slot,
            token,
            seq,
            parity,
            start,
            late,
            pulse,
            last,
            data,
            code_neg,
            m0,
            sub,
            ntaps,
            npulses,
            g_n,
            g_frac,
            due
        ) == 0) begin
      fail($sformatf("unexpected job from slot %0d", slot));
      return;
    end
    jobs_checked++;
    if ((job.kind == BG_JOB_TOKEN) != (token != 0)) begin
      fail($sformatf("slot %0d: job kind %0d, expected token %0d", slot, job.kind, token));
      return;
    end
    if (job.seq != 16'(seq) || job.parity != 1'(parity) || job.npulses != 5'(npulses) ||
        job.g.n != 64'(g_n) || job.g.frac != 32'(g_frac) || job.blank || job.cancel != '0) begin
      fail($sformatf(
           "slot %0d seq %0d: group differs (seq %0d par %0d g %h.%h, expected %0d %0d %h.%h)",
           slot,
           seq,
           job.seq,
           job.parity,
           job.g.n,
           job.g.frac,
           seq,
           parity,
           g_n,
           g_frac
           ));
    end
    if (job.late != 1'(late)) begin
      fail($sformatf("slot %0d seq %0d: late %0d expected %0d", slot, seq, job.late, late));
    end
    came = arrival(!token, due);
    if (came < 0)
      fail($sformatf("slot %0d seq %0d: job %0d issued before it was due", slot, seq, pulse));
    else if (came > 0 && job_ready_free() && cycle - came > LateBound && !relaxed &&
             !(past_slot_on && slot == PastSlot)) begin
      fail($sformatf(
           "slot %0d seq %0d: job issued %0d cycles after it was due", slot, seq, cycle - came));
    end
    if (past_slot_on && slot == PastSlot && last_main_cycle[slot] != 0 &&
        cycle - last_main_cycle[slot] < 64'(DIV - 12)) begin
      fail($sformatf("slot %0d catching up faster than one event per sample", slot));
    end
    last_main_cycle[slot] = cycle;
    if (token) begin
      tokens_checked++;
      if (job.start) start_tokens++;
      // An update of the group before a restart arrives after it and must be discarded
      if (job.start && seq != 0 && SCEN == ScenUpdate && updates_on) begin
        upd_plan_t plan;
        plan.at = cycle + 64'(below(200)) * DIV;
        plan.slot = slot;
        plan.take_at = seq;
        plan.seq = (seq - 1) & 16'hffff;
        upd_plans.push_back(plan);
      end
      if (job.late) late_tokens++;
      if (job.start != 1'(start) || job.pulse != 0 || job.last || job.data || job.code_neg ||
          job.m0 != 0 || job.sub != 0 || job.ntaps != 0) begin
        fail($sformatf("slot %0d seq %0d: token fields differ", slot, seq));
      end
      // The first token of a start 3,000 samples in the past is far older than the tick history
      if (past_slot_on && slot == PastSlot && job.start && !job.lost) begin
        fail($sformatf("slot %0d seq %0d: token of a start in the past not lost", slot, seq));
      end
      untimed[slot] = job.lost;
      if (job.lost) begin
        lost_tokens++;
        if (job.ts != '0) fail("lost token with a timestamp");
        if (!(Overflowing || relaxed || (past_slot_on && slot == PastSlot))) begin
          fail($sformatf("slot %0d seq %0d: token lost", slot, seq));
        end
      end else if (job.ts != ts_of(64'(g_n))) begin
        fail($sformatf("slot %0d seq %0d: token timestamp differs", slot, seq));
      end
    end else begin
      windows_checked++;
      if (job.start || job.pulse != 4'(pulse) || job.last != 1'(last) || job.data != 1'(data) ||
          job.code_neg != 1'(code_neg) || job.m0 != 32'(m0) || job.sub != 32'(sub) ||
          job.ntaps != 7'(ntaps) || job.ts != '0) begin
        fail($sformatf(
             "slot %0d seq %0d pulse %0d: window p%0d m0 %h sub %h t%0d c%0d d%0d l%0d, %s",
             slot,
             seq,
             pulse,
             job.pulse,
             job.m0,
             job.sub,
             job.ntaps,
             job.code_neg,
             job.data,
             job.last,
             $sformatf(
                 "expected m0 %h sub %h t%0d c%0d d%0d l%0d", m0, sub, ntaps, code_neg, data, last
             )
             ));
      end
      if (untimed[slot]) begin
        untimed_windows++;
        if (!job.lost) begin
          fail($sformatf("slot %0d seq %0d pulse %0d: window of an untimed group not lost", slot,
                         seq, pulse));
        end
      end
      if (job.lost) begin
        logic late;
        logic catching;
        lost_windows++;
        late = late_allowed.exists({job.slot, job.m0}) && late_allowed[{job.slot, job.m0}];
        catching = catch_allowed.exists({job.slot, job.m0}) && catch_allowed[{job.slot, job.m0}];
        if (!untimed[slot] && late) late_windows++;
        else if (!untimed[slot] && catching) catch_windows++;
        if (!Overflowing && !untimed[slot] && !late && !catching)
          fail($sformatf("slot %0d seq %0d pulse %0d: window lost", slot, seq, pulse));
      end
    end
  endfunction

  function automatic logic job_ready_free();
    return !(SCEN == ScenStress || Overflowing || SCEN == ScenCommit);
  endfunction

  function automatic void check_interval();
    int seq, pulse, last_pulse, first, last, due;
    longint came;
    int slot;
    slot = xint.slot;
    if (sm_next_interval(slot, seq, pulse, last_pulse, first, last, due) == 0) begin
      fail($sformatf("unexpected interval from slot %0d", slot));
      return;
    end
    intervals_checked++;
    if (xint.first != 32'(first) || xint.last != 32'(last)) begin
      fail($sformatf(
           "slot %0d seq %0d pulse %0d: interval %h..%h, expected %h..%h",
           slot,
           seq,
           pulse,
           xint.first,
           xint.last,
           first,
           last
           ));
    end
    came = arrival(1'b0, due);
    if (came < 0) fail($sformatf("slot %0d seq %0d: interval %0d sent early", slot, seq, pulse));
    begin
      logic [31:0] overdue;
      overdue = n_last[31:0] - 32'(due);
      if (!overdue[31]) check_catch_up(slot, longint'(overdue));
    end
    // A window waiting for the queue holds back the advance that arms the next group's intervals
    if (!(SCEN == ScenOverflow || SCEN == ScenRoom || relaxed ||
          (past_slot_on && slot == PastSlot))) begin
      logic [31:0] ahead;
      ahead = 32'(first) - n_last[31:0];
      if (ahead[31] || ahead < 32'(4 * 79)) begin
        fail($sformatf(
             "slot %0d seq %0d: interval %0d only %0d samples ahead",
             slot,
             seq,
             pulse,
             $signed(
                 ahead
             )
             ));
      end
    end
    interval_any[slot] = 1'b1;
    last_interval_pulse[slot] = pulse;
    last_interval_was_last[slot] = last_pulse != 0;
    last_interval_seq[slot] = seq;
    plan_updates(slot, seq, last_pulse != 0, pulse);
  endfunction

  // Nothing that fell due may be missing after the queue has drained
  function automatic void check_drained();
    int token, due;
    for (int s = 0; s < BG_SLOTS; s++) begin
      if (sm_peek_job(s, token, due) != 0) begin
        if (arrival(!token, due) > 0 && cycle - arrival(!token, due) > 64'(4 * DIV + 200)) begin
          fail($sformatf("slot %0d: a job due at %h never came", s, due));
        end
      end
      if (sm_peek_interval(s, due) != 0) begin
        if (arrival(1'b0, due) > 0 && cycle - arrival(1'b0, due) > 64'(DIV + 200)) begin
          fail($sformatf("slot %0d: an interval due at %h never came", s, due));
        end
      end
    end
  endfunction

  // Watchdog
  initial begin
    #1;
    while (cycle < WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog at cycle %0d", NAME, cycle);
    $fatal(1, "watchdog");
  end

  task automatic wait_samples(int unsigned count);
    repeat (count * DIV) @(posedge clk);
  endtask

  task automatic reset_all(longint unsigned base, logic first);
    epoch++;
    if (first) begin
      rst_n <= 1'b0;
    end else begin
      @(negedge clk);
      rst_n = 1'b0;
    end
    gen_on = 1'b0;
    commit_pending = '0;
    grant_ready = 1'b0;
    commit_valid = 1'b0;
    cfgbc_valid = 1'b0;
    upd_plans.delete();
    for (int s = 0; s < BG_SLOTS; s++) begin
      late_plan[s] = 1'b0;
      host_on[s] = 1'b0;
      interval_any[s] = 1'b0;
      last_main_cycle[s] = 0;
      refuse_next[s] = 1'b0;
    end
    sm_reset(FE);
    n_next = base;
    n_any  = 1'b0;
    m_any  = 1'b0;
    phase  = 0;
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;
    gen_on = 1'b1;
  endtask

  task automatic enable_slot(int unsigned slot, longint unsigned lead, int unsigned npulses_min);
    while (commit_pending[slot] || host_on[slot]) @(negedge clk);
    make_settings(slot, 1'b1, 1'b0, lead, npulses_min);
    request_commit(slot);
  endtask

  // Commit scenario: settings changes, restarts, disables, enables and refusals
  task automatic random_commit(int unsigned slot);
    int unsigned pick;
    while (commit_pending[slot] || host_on[slot]) @(negedge clk);
    pick = below(100);
    if (!sm_enabled(slot)) begin
      make_settings(slot, 1'b1, 1'b0, 64'(1500 + below(3000)), 1);
      refuse_next[slot] = pick < 15;
    end else if (pick < 30) begin
      make_settings(slot, 1'b1, 1'b0, 64'(1500 + below(3000)), 1);
    end else if (pick < 50) begin
      make_settings(slot, 1'b1, 1'b1, 64'(13000 + below(3000)), 1);
    end else if (pick < 70) begin
      make_settings(slot, 1'b0, 1'b0, 64'(2000), 1);
    end else begin
      make_settings(slot, 1'b1, 1'b0, 64'(2000), 1);
      refuse_next[slot] = 1'b1;
    end
    request_commit(slot);
  endtask

  int unsigned run_samples;

  // Stimulus timing only: a window due in the last beat and an interval so far overdue that the
  // next pulse's interval of its slot is held more than CatchUp samples overdue as well
  function automatic logic freeze_target();
    logic window_now;
    logic interval_far;
    window_now   = 1'b0;
    interval_far = 1'b0;
    for (int s = 0; s < BG_SLOTS; s++) begin
      logic [31:0] diff;
      diff = dut.u_slots.m_last_i - dut.u_slots.main_due_q[s];
      if (dut.u_slots.state_q[s] == bg_sched_pkg::ST_WINDOW && diff <= 32'd1 && !pushed_untimed[s])
        window_now = 1'b1;
      diff = dut.u_slots.n_last_i - dut.u_slots.interval_due_q[s];
      if (dut.u_slots.armed_q[s] && !diff[31] && !last_interval_was_last[s] &&
          last_interval_pulse[s] + 2 < 32'(shadow[s][0][20:16]) &&
          diff > 32'(CatchUp + 12) + 32'(shadow[s][6][15:0])) begin
        interval_far = 1'b1;
      end
    end
    return window_now && interval_far;
  endfunction

  initial begin
    rng_state = 32'(SEED) ^ 32'h1234_5678 ^ 32'(SCEN * 977);
    errors = 0;
    hist_hit_near = 0;
    hist_miss_near = 0;
    hist_hit_early = 0;
    hist_miss_first = 0;
    hist_collisions = 0;
    for (int s = 0; s < BG_SLOTS; s++) collision_on[s] = 1'b0;
    n_first = 0;
    epoch = 0;
    host_free = 0;
    refusals = 0;
    start_tokens = 0;
    late_tokens = 0;
    discarded = 0;
    grants_enabled = 0;
    grants_disabled = 0;
    commits_done = 0;
    expect_late = 0;
    seen_late = 0;
    updates_sent = 0;
    jobs_checked = 0;
    windows_checked = 0;
    tokens_checked = 0;
    intervals_checked = 0;
    lost_windows = 0;
    lost_tokens = 0;
    lost_pulses = 0;
    queue_full_pulses = 0;
    untimed_windows = 0;
    late_windows = 0;
    late_pushes = 0;
    catch_windows = 0;
    catch_must = 0;
    for (int s = 0; s < BG_SLOTS; s++) pushed_untimed[s] = 1'b0;
    resumed = 1'b0;
    sched_en_was = 1'b1;
    for (int s = 0; s < BG_SLOTS; s++) untimed[s] = 1'b0;
    n_last = 0;
    m_last = 0;
    for (int s = 0; s < BG_SLOTS; s++) pending_since[s] = 0;
    cycle = 0;
    queue_peak = 0;
    push_late_max = 0;
    relaxed = 1'b0;
    freeze_at = '1;
    frozen_pushes = 0;
    race_armed = 1'b0;
    races = 0;
    kept_updates = 0;
    kept_late = 0;
    kept_refused = 0;
    full_attributed = 0;
    blocked_granted = 0;
    for (int s = 0; s < BG_SLOTS; s++) expect_lost_next[s] = 1'b0;
    common_start = 0;
    // Reset goes low after time 0, so its falling edge resets every flop before the first clock
    rst_n = 1'b1;
    gen_on = 1'b0;
    sched_en = 1'b1;
    commit_pending = '0;
    grant_ready = 1'b0;
    commit_valid = 1'b0;
    cfgbc_valid = 1'b0;
    upd_valid = 1'b0;
    xint_ready = 1'b1;
    corr_hold = 1'b0;
    corr_quota = '1;
    past_slot_on = 1'b0;
    shuffle_words = SCEN == ScenCommit;
    updates_on = !(Overflowing || SCEN == ScenLead);
    tick = '0;
    bb = '0;
    upd = '0;
    cfgbc = '0;
    commit = '0;
    for (int i = 0; i < 65536; i++) begin
      tick_seen_n[i] = '1;
      bb_seen_m[i]   = '1;
    end
    reset_all(N0, 1'b1);
    fork
      host_serve();
      upd_driver();
    join_none

    // Ready stays low in the first cycle after reset
    wait_samples(64);
    run_samples = RUN_SAMPLES;

    unique case (SCEN)
      ScenLead: begin
        // Starts at exactly the host's minimum lead, with the largest tracking point
        make_settings(0, 1'b1, 1'b0, 64'(2000), 16);
        shadow[0][8] = {17'd0, 7'd64, 8'd255};
        request_commit(0);
        make_settings(1, 1'b1, 1'b0, 64'(2001), 1);
        request_commit(1);
        wait_samples(20000);
        // A start in the past, which the host would refuse, still comes out paced
        past_slot_on = 1'b1;
        make_settings(PastSlot, 1'b1, 1'b0, 64'(0), 16);
        shadow[PastSlot][1] = n_last[31:0] - 32'd3000;
        request_commit(PastSlot);
        wait_samples(run_samples - 20000);
      end
      ScenReset: begin
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200 + below(2000)), 1);
        wait_samples(run_samples / 2 + below(3000));
        // Reset in mid-traffic, with a commit in flight, then run again from a new sample index
        random_commit(below(SLOTS_USED));
        repeat (8) @(negedge clk);
        reset_all(N0 + 64'h1_0000_0000, 1'b0);
        if (tick_ready) fail("tick ready in the first cycle after reset");
        wait_samples(64);
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200 + below(2000)), 1);
        wait_samples(run_samples / 2);
      end
      ScenFreeze: begin
        // Scheduling stopped for 600 samples while slots run, then resumed
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200 + below(2000)), 1);
        wait_samples(run_samples / 2);
        relaxed = 1'b1;
        @(negedge clk);
        freeze_at = cycle;
        sched_en  = 1'b0;
        wait_samples(600);
        @(negedge clk);
        sched_en = 1'b1;
        wait_samples(run_samples / 4);
        // A second pause, resumed when a slot's window has just fallen due while another slot has
        // held intervals far overdue, so that an on-time window goes out while that slot catches
        // up. It can hold back whole groups, whose updates the model would take in time, so the
        // updates stop first.
        updates_on = 1'b0;
        while (upd_plans.size() != 0) @(negedge clk);
        for (int unsigned attempt = 0; attempt < 30 && catch_must == 0; attempt++) begin
          logic hit;
          wait_samples(100 + below(600));
          @(negedge clk);
          freeze_at = cycle;
          sched_en  = 1'b0;
          hit = 1'b0;
          for (int unsigned k = 0; k < 700 && !hit; k++) begin
            wait_samples(1);
            hit = freeze_target();
          end
          $display("%s: pause %0d of %0d samples, %s", NAME, attempt, (cycle - freeze_at) / DIV,
                   hit ? "resumed on its target" : "target not found");
          @(negedge clk);
          sched_en = 1'b1;
          wait_samples(200);
        end
        wait_samples(run_samples / 8);
      end
      ScenHistory: begin
        longint unsigned start;
        relaxed = 1'b1;
        // Starts in the past, one just before the first tick after reset and one just after it
        for (int unsigned k = 0; k < 2; k++) begin
          start = n_first - 64'd5 + 64'(10 * k);
          make_settings(FirstTickSlot + k, 1'b1, 1'b0, 64'(0), 1);
          shadow[FirstTickSlot+k][1] = start[31:0];
          shadow[FirstTickSlot+k][2] = start[63:32];
          request_commit(FirstTickSlot + k);
        end
        wait_samples(200);
        // Eight tokens due on consecutive samples while scheduling is stopped, resumed so that
        // their ages at the lookup straddle the history depth
        start = n_last + 3000;
        for (int unsigned k = 0; k < 8; k++) begin
          make_settings(k, 1'b1, 1'b0, 64'(0), 1);
          shadow[k][1] = 32'(start + 64'(k));
          shadow[k][2] = 32'((start + 64'(k)) >> 32);
          request_commit(k);
        end
        while (n_last < start - 64'd40) @(negedge clk);
        freeze_at = cycle;
        sched_en  = 1'b0;
        while (n_last < start + 64'(HistDepth + 3)) @(negedge clk);
        sched_en = 1'b1;
        wait_samples(200);
        // One token per round, 127 ticks old, resumed from one to eight cycles before the tick
        // that overwrites its entry, so that one lookup meets that write
        for (int unsigned round = 0; round < CollisionRounds; round++) begin
          int unsigned slot;
          slot  = CollisionSlot + round;
          start = n_last + 3000;
          make_settings(slot, 1'b1, 1'b0, 64'(0), 1);
          shadow[slot][0][20:16] = 5'd1;
          shadow[slot][1] = start[31:0];
          shadow[slot][2] = start[63:32];
          request_commit(slot);
          while (n_last < start - 64'd40) @(negedge clk);
          freeze_at = cycle;
          sched_en  = 1'b0;
          while (!(n_last == start + 64'(HistDepth - 1) && phase == DIV - 1 - round)) begin
            @(negedge clk);
          end
          sched_en = 1'b1;
          wait_samples(200);
        end
        wait_samples(run_samples);
      end
      ScenRoom: begin
        // One pulse per group on one start: the correlator takes 31 jobs and stops, so the
        // windows of group 2 end on the window reserve exactly and the 32 tokens of group 3 meet
        // 31 free entries
        common_start = n_last + 2200;
        corr_quota   = 31;
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200), 1);
        wait_samples(2200 + 2000 * 2 + 600);
        corr_quota = '1;
        wait_samples(run_samples - 2200 - 2000 * 2 - 600);
      end
      ScenFull: begin
        // The correlator holds from the first token, so the queue fills in the burst of pulse 1
        // and the later windows of the first group wait
        common_start = n_last + 2200;
        corr_hold = 1'b1;
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200), 1);
        wait_samples(2200 + 320 * 4);
        corr_hold = 1'b0;
        wait_samples(run_samples - 2200 - 320 * 4);
      end
      ScenOverflow: begin
        common_start = n_last + 2200;
        for (int s = 0; s < SLOTS_USED; s++) enable_slot(s, 64'(2200 + below(4)), 1);
        wait_samples(run_samples / 3);
        corr_hold = 1'b1;
        wait_samples(run_samples / 3);
        corr_hold = 1'b0;
        wait_samples(run_samples / 3);
      end
      default: begin
        // Every slot of the stress test starts on the same sample
        if (SCEN == ScenStress) common_start = n_last + 2200;
        for (int s = 0; s < SLOTS_USED; s++) begin
          enable_slot(s, (SCEN == ScenStress) ? 64'(2200 + below(4)) : 64'(2200 + below(3000)), 1);
        end
        if (SCEN == ScenCommit || SCEN == ScenUpdate || SCEN == ScenKeep) begin
          longint unsigned stop;
          stop = cycle + 64'(run_samples) * DIV;
          while (cycle < stop) begin
            repeat (below(700 * DIV)) @(posedge clk);
            if (SCEN == ScenKeep) keep_commit(below(SLOTS_USED));
            else random_commit(below(SLOTS_USED));
          end
        end else begin
          wait_samples(run_samples);
        end
      end
    endcase

    // Drain and check
    gen_on = 1'b0;
    updates_on = 1'b0;
    corr_hold = 1'b0;
    repeat (200000) begin
      @(posedge clk);
      if (!job_valid && queue_held == 0 && upd_plans.size() == 0) break;
    end
    repeat (2000) @(posedge clk);
    check_drained();

    if (!Overflowing && (lost_pulses != untimed_windows + late_windows + catch_windows ||
                         queue_full_pulses != 0)) begin
      fail($sformatf(
           "%0d lost windows, %0d of untimed groups, %0d late, %0d catching up, %0d queue-full pulses",
           lost_pulses, untimed_windows, late_windows, catch_windows, queue_full_pulses));
    end
    if (SCEN == ScenFreeze && (late_pushes == 0 || late_windows == 0)) begin
      fail("no window was held back past the late limit");
    end
    if (SCEN == ScenFreeze && catch_must == 0) begin
      fail("no window on time while a slot caught up with its intervals");
    end
    if ((SCEN == ScenFreeze || SCEN == ScenHistory || SCEN == ScenLead) && untimed_windows == 0) begin
      fail("no window of a group whose token found no timestamp");
    end
    if (lost_pulses != lost_windows) begin
      fail($sformatf("%0d lost_window pulses for %0d lost windows", lost_pulses, lost_windows));
    end
    if (Overflowing && (lost_windows == 0 || queue_full_pulses == 0)) begin
      fail("the queue never overflowed");
    end
    if (seen_late != expect_late)
      fail($sformatf("%0d late pulses, expected %0d", seen_late, expect_late));
    if (SCEN == ScenUpdate && (expect_late < 5 || late_tokens < 5 || discarded < 2)) begin
      fail("too few late or stale updates");
    end
    if (SCEN == ScenDeadline && (races < 8 || expect_late < 3)) fail("too few deadline races");
    if (SCEN == ScenKeep && (kept_updates < 12 || kept_late < 4 || kept_refused < 2)) begin
      fail($sformatf(
           "too few kept updates: %0d (%0d late, %0d with a refusal)",
           kept_updates,
           kept_late,
           kept_refused
           ));
    end
    if (SCEN == ScenRoom && queue_peak < QueueDepth - 8) begin
      fail($sformatf("the tokens never met the reserve (queue peak %0d)", queue_peak));
    end
    if (SCEN == ScenFull && (full_attributed < 1 || blocked_granted < 1)) begin
      fail($sformatf(
           "queue-full case not reached: %0d attributed pulses, %0d blocked grants",
           full_attributed,
           blocked_granted
           ));
    end
    if (frozen_pushes != 0) fail($sformatf("%0d events handled while frozen", frozen_pushes));
    if (SCEN == ScenFreeze && lost_tokens == 0) fail("no token fell due during the freeze");
    if (!Overflowing && push_late_max > 64'(LateBound)) begin
      fail($sformatf("a job was pushed %0d cycles after it was due", push_late_max));
    end
    if (SCEN == ScenLead && start_tokens != 3) fail("a start in the lead test was refused");
    if (SCEN == ScenHistory && (hist_hit_near == 0 || hist_miss_near == 0 || hist_hit_early == 0 ||
                                hist_miss_first == 0 || hist_collisions == 0)) begin
      fail($sformatf(
           "history bounds not reached: %0d and %0d near the depth, %0d and %0d %s, %0d %s",
           hist_hit_near,
           hist_miss_near,
           hist_hit_early,
           hist_miss_first,
           "after reset",
           hist_collisions,
           "reads that met a write"
           ));
    end
    if (SCEN == ScenCommit && (grants_enabled < 5 || grants_disabled < 5 || refusals < 3 ||
                               start_tokens < SLOTS_USED + 3)) begin
      fail("too few commits of each kind");
    end
    if (windows_checked < 50 || tokens_checked < 5 || intervals_checked < 50) begin
      fail($sformatf(
           "too little traffic: %0d windows, %0d tokens, %0d intervals",
           windows_checked,
           tokens_checked,
           intervals_checked
           ));
    end
    $display("%s: %0d jobs (%0d windows, %0d tokens), %0d intervals", NAME, jobs_checked,
             windows_checked, tokens_checked, intervals_checked);
    $display("%s: %0d updates (%0d late, %0d stale)", NAME, updates_sent, expect_late, discarded);
    $display("%s: %0d commits (%0d at the commit point, %0d refused, %0d start tokens)", NAME,
             commits_done, grants_enabled, refusals, start_tokens);
    $display("%s: %0d windows lost late, %0d while catching up, %0d of them required", NAME,
             late_windows, catch_windows, catch_must);
    $display("%s: %0d lost windows, %0d lost tokens, queue peak %0d, push lateness %0d, %0d cycles",
             NAME, lost_windows, lost_tokens, queue_peak, push_late_max, cycle);
    $display("%s: %0d windows of groups whose token found no timestamp", NAME, untimed_windows);
    if (SCEN == ScenHistory) begin
      $display("%s: near the history depth %0d tokens found and %0d lost, %s", NAME, hist_hit_near,
               hist_miss_near, $sformatf("after reset %0d found and %0d lost before the first tick",
                                         hist_hit_early, hist_miss_first));
      $display("%s: %0d tokens read the history in the cycle their entry was written", NAME,
               hist_collisions);
    end
    if (SCEN == ScenKeep) begin
      $display("%s: %0d updates stored across a commit (%0d late, %0d with a refusal)", NAME,
               kept_updates, kept_late, kept_refused);
    end
    if (SCEN == ScenFull) begin
      $display("%s: %0d queue-full pulses (%0d with their own slot), %0d blocked grants", NAME,
               queue_full_pulses, full_attributed, blocked_granted);
    end
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1, "%s failed", NAME);
    end
  end

endmodule

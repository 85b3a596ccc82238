// Gate of bg_null alone: slots that restart with a first interval before their waiting ones,
// every sample's exclusion against the rule of the nulling section

module tb_null_order;
  import bg_pkg::*;

  localparam int unsigned Slots = 8;
  localparam int unsigned Samples = 60000;
  localparam int unsigned Lead = 384;
  localparam int unsigned LoLead = 55;
  localparam int unsigned HiLead = 52;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  bg_gate_t        gate;
  logic            gate_valid;
  logic            scan;
  logic     [31:0] lo;
  logic     [31:0] hi;
  logic            gate_en;
  logic     [15:0] thresh;
  logic     [11:0] tail;
  logic            scan_done;
  logic            exclude;

  bg_null_gate u_gate (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .gate_i      (gate),
      .gate_valid_i(gate_valid),
      .scan_i      (scan),
      .lo_i        (lo),
      .hi_i        (hi),
      .gate_en_i   (gate_en),
      .thresh_i    (thresh),
      .tail_i      (tail),
      .scan_done_o (scan_done),
      .exclude_o   (exclude)
  );

  // Rule of the specification: per slot at most two waiting entries
  typedef struct {
    logic [31:0] first;
    logic [31:0] last;
    longint unsigned power;
  } entry_t;

  entry_t waiting[Slots][$];
  logic seen;
  logic [31:0] e_end;
  int unsigned errors;
  int unsigned joins;
  int unsigned merges;
  int unsigned excluded;
  int unsigned checked;

  function automatic logic le(logic [31:0] x, logic [31:0] y);
    logic [31:0] diff;
    diff = y - x;
    return !diff[31];
  endfunction

  function automatic logic [31:0] later(logic [31:0] x, logic [31:0] y);
    return le(x, y) ? y : x;
  endfunction

  function automatic void model_arrive(int slot, entry_t a);
    entry_t j;
    if (waiting[slot].size() != 0 && !le(waiting[slot][$].first, a.first)) begin
      j = a;
      for (int k = 0; k < waiting[slot].size(); k++) begin
        if (le(waiting[slot][k].first, j.first)) j.first = waiting[slot][k].first;
        j.last = later(j.last, waiting[slot][k].last);
        if (waiting[slot][k].power > j.power) j.power = waiting[slot][k].power;
      end
      waiting[slot] = {j};
      joins++;
    end else if (waiting[slot].size() == 2) begin
      j = waiting[slot][0];
      j.last = later(j.last, waiting[slot][1].last);
      if (waiting[slot][1].power > j.power) j.power = waiting[slot][1].power;
      waiting[slot] = {j, a};
      merges++;
    end else begin
      waiting[slot].push_back(a);
    end
  endfunction

  function automatic logic model_sample(logic [31:0] s_lo, logic [31:0] s_hi);
    logic [31:0] reach;
    for (int s = 0; s < Slots; s++) begin
      while (waiting[s].size() != 0 && le(
          waiting[s][0].first, s_hi
      )) begin
        if (gate_en && waiting[s][0].power > longint'(thresh) * 256) begin
          reach = waiting[s][0].last + 32'(tail);
          if (!seen || !le(reach, e_end)) e_end = reach;
          seen = 1'b1;
        end
        void'(waiting[s].pop_front());
      end
    end
    return seen && le(s_lo, e_end);
  endfunction

  task automatic send(int slot, logic [31:0] first, logic [31:0] last, longint unsigned power);
    entry_t a;
    @(negedge clk);
    gate.slot = 5'(slot);
    gate.first = first;
    gate.last = last;
    gate.power = BG_POWER_W'(power);
    gate_valid = 1'b1;
    a.first = first;
    a.last = last;
    a.power = power;
    model_arrive(slot, a);
    @(negedge clk);
    gate_valid = 1'b0;
  endtask

  task automatic sample (longint unsigned m);
    logic expect_out;
    int unsigned guard;
    @(negedge clk);
    lo = 32'(4 * m) - 32'(LoLead);
    hi = 32'(4 * m) - 32'(HiLead);
    scan = 1'b1;
    expect_out = model_sample(lo, hi);
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!scan_done && guard < 200);
    if (!scan_done) begin
      $display("FAIL null_order: scan of m %0d never ended", m);
      $finish;
    end
    if (exclude != expect_out) begin
      errors++;
      if (errors < 10) $display("m %0d: exclude %0d, expected %0d", m, exclude, expect_out);
    end
    if (expect_out) excluded++;
    checked++;
    @(negedge clk);
    scan = 1'b0;
  endtask

  // Every slot sends its track 384 samples ahead; a restart begins a new track whose first
  // interval starts before the intervals still waiting
  longint unsigned next_first[Slots];
  int unsigned spacing[Slots];
  longint unsigned power[Slots];

  initial begin
    longint unsigned m;
    rst_n = 1'b0;
    gate = '0;
    gate_valid = 1'b0;
    scan = 1'b0;
    lo = '0;
    hi = '0;
    gate_en = 1'b1;
    thresh = 16'd3000;
    tail = 12'd40;
    seen = 1'b0;
    e_end = '0;
    errors = 0;
    joins = 0;
    merges = 0;
    excluded = 0;
    checked = 0;
    m = (64'd1 << 30) - 64'd3000;  // the input index wraps 2^32 in the run
    for (int s = 0; s < Slots; s++) begin
      spacing[s] = 320 + 4 * $urandom_range(0, 800);
      next_first[s] = 4 * m + 600 + 97 * s;
      power[s] = (s % 2 == 0) ? 3000 * 256 : 3000 * 256 + 1 + 500 * s;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned k = 0; k < Samples; k++) begin
      sample (m);
      m++;
      for (int s = 0; s < Slots; s++) begin
        // restart: the new track starts between now and the slot's next pulse
        if (next_first[s] > 4 * m + Lead + 200 && $urandom_range(0, 999) == 0) begin
          next_first[s] = 4 * m + 64'($urandom_range(0, 300));
          spacing[s] = 320 + 4 * $urandom_range(0, 800);
          if ($urandom_range(0, 1) == 0) power[s] = 64'($urandom_range(0, 6000)) * 256;
        end
        if (next_first[s] <= 4 * m + Lead) begin
          send(s, 32'(next_first[s]), 32'(next_first[s] + 64'($urandom_range(60, 255))), power[s]);
          next_first[s] += 64'(spacing[s]);
        end
      end
      if (k % 7000 == 0) tail = 12'($urandom_range(0, 100));
    end

    if (joins < 10) begin
      $display("FAIL null_order: only %0d out-of-order arrivals", joins);
    end else if (excluded < checked / 10 || excluded > checked - checked / 10) begin
      $display("FAIL null_order: %0d of %0d samples excluded", excluded, checked);
    end else if (errors != 0) begin
      $display("FAIL null_order: %0d samples differ from the rule", errors);
    end else begin
      $display("PASS null_order: %0d samples, %0d excluded, %0d joins, %0d merges", checked,
               excluded, joins, merges);
    end
    $finish;
  end

endmodule

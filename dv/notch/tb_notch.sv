// Self-checking bench of bg_notch against vectors from the bit-accurate model (notch_model.py), for
// the two loops, the E channel and the link mode
module tb_notch #(
    parameter string  NAME = "tb_notch",
    parameter string  VECS = "build/notch/tb_notch.txt",
    parameter longint SEED = 64'h0a7c_4e11_2b3d_9f05
);

  import bg_pkg::*;

  localparam int unsigned Div = 32;
  localparam int unsigned ReportLatency = 4096;
  localparam int unsigned PassLimit = 32;
  localparam int unsigned Chans = 3;
  localparam int unsigned Entries = 24;
  localparam int unsigned Fields = 2 * Chans;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  logic in_valid = 1'b0;
  logic in_ready;
  bg_real_t in_data;
  logic out_valid;
  logic out_ready = 1'b1;
  bg_real_t out_data;
  bg_notch_dly_t dly;
  logic [63:0] dly_n;
  bg_notch_stat_t stat;

  always #5 clk = !clk;

  bg_notch dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .glb_i      (glb),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .dly_o      (dly),
      .dly_n_o    (dly_n),
      .stat_o     (stat)
  );

  // Random numbers, xorshift64
  longint unsigned rng = SEED;
  function automatic longint unsigned rand64();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction
  function automatic int unsigned urand(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  longint now = 0;
  always @(posedge clk) now <= now + 1;

  int errors = 0;
  int segments = 0;
  int cuts = 0;
  int outputs_checked = 0;
  int status_checked = 0;
  int reports_checked = 0;
  int first_cycle_accepts = 0;
  int interval_max = 0;
  int interval_min = 1 << 30;
  string seg_name;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %s: segment %s: %s", NAME, seg_name, what);
  endfunction

  // Expected values of the running segment
  typedef struct {
    logic [15:0] y[Chans];
    logic [23:0] limit;
    logic [23:0] guard;
    logic [15:0] clip[Chans];
    logic [15:0] freq[Entries];
  } expect_t;

  typedef struct {
    int n;
    logic [31:0] v[Fields];
  } report_t;

  expect_t exp_q[$];
  int out_n;
  int acc_n;
  int reports_due = 0;
  int reports_changed = 0;
  logic [31:0] dly_cur[Fields];
  logic [31:0] dly_next[Fields];
  logic [63:0] dly_n_cur;
  logic [63:0] dly_n_next;
  bit next_pending;
  longint next_due;
  longint last_accept;
  bit paced_run;

  // Acceptance: status of the previous sample is complete when the next one is taken
  // Entry of the vectors: 2i + l for loop l and notch i, 16 + i for E notch i
  function automatic int entry(int c, int i);
    return (c < 2) ? 2 * i + c : 16 + i;
  endfunction

  function automatic void check_status(int idx);
    expect_t e;
    logic [23:0] limit;
    logic [23:0] guard;
    e = exp_q[idx];
    for (int c = 0; c < Chans; c++) begin
      for (int i = 0; i < 8; i++) begin
        if (stat.freq[c][i] !== e.freq[entry(c, i)])
          fail($sformatf(
               "sample %0d: freq[%0d][%0d] %h, model %h",
               idx,
               c,
               i,
               stat.freq[c][i],
               e.freq[entry(
                   c, i
               )]
               ));
        limit[entry(c, i)] = stat.limit[c][i];
        guard[entry(c, i)] = stat.guard[c][i];
      end
    end
    if (limit !== e.limit)
      fail($sformatf("sample %0d: limit flags %h, model %h", idx, limit, e.limit));
    if (guard !== e.guard)
      fail($sformatf("sample %0d: guard flags %h, model %h", idx, guard, e.guard));
    for (int c = 0; c < Chans; c++) begin
      if (stat.clip[c] !== e.clip[c])
        fail($sformatf("sample %0d: clip count %0d %h, model %h", idx, c, stat.clip[c], e.clip[c]));
    end
    status_checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      if (acc_n > 0) begin
        check_status(acc_n - 1);
        if (paced_run) begin
          if (int'(now - last_accept) > interval_max) interval_max = int'(now - last_accept);
          if (int'(now - last_accept) < interval_min) interval_min = int'(now - last_accept);
        end
      end
      last_accept = now;
      acc_n++;
    end
  end

  // Output order and values
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (out_n >= exp_q.size() || out_n >= acc_n) fail("output without an accepted sample");
      else begin
        if (out_data.n !== 64'(out_n))
          fail($sformatf("output n %0d, expected %0d", out_data.n, out_n));
        if (out_data.phase !== 4'(out_n % 10)) fail("output phase is not the input's");
        if (out_data.a !== exp_q[out_n].y[0] || out_data.b !== exp_q[out_n].y[1] ||
            out_data.e !== exp_q[out_n].y[2])
          fail($sformatf(
               "sample %0d: out %h %h %h, model %h %h %h",
               out_n,
               out_data.a,
               out_data.b,
               out_data.e,
               exp_q[out_n].y[0],
               exp_q[out_n].y[1],
               exp_q[out_n].y[2]
               ));
        outputs_checked++;
      end
      out_n++;
    end
  end

  // Delay report: the old value up to its due edge, the new one from the edge after. The check at
  // an edge sees the value of the cycle before it, so the new value shows first at next_due + 1.
  function automatic bit dly_is(logic [31:0] v[Fields], logic [63:0] n);
    return dly.phase_delay0 === v[0] && dly.phase_delay1 === v[1] && dly.phase_delay2 === v[2] &&
        dly.group_delay0 === v[3] && dly.group_delay1 === v[4] && dly.group_delay2 === v[5] &&
        dly_n === n;
  endfunction

  function automatic string dly_text(logic [31:0] v[Fields]);
    return $sformatf("%h %h %h %h %h %h", v[0], v[1], v[2], v[3], v[4], v[5]);
  endfunction

  always @(posedge clk) begin
    logic [31:0] seen[Fields];
    if (rst_n) begin
      seen = '{
          dly.phase_delay0,
          dly.phase_delay1,
          dly.phase_delay2,
          dly.group_delay0,
          dly.group_delay1,
          dly.group_delay2
      };
      if (stat.dly !== dly) fail("status delays differ from dly_o");
      if (next_pending && now > next_due) begin
        if (!dly_is(dly_next, dly_n_next))
          fail($sformatf(
               "delay report not published at its cycle: %s of sample %0d, model %s of sample %0d",
               dly_text(
                   seen
               ),
               dly_n,
               dly_text(
                   dly_next
               ),
               dly_n_next
               ));
        if (!dly_is(dly_cur, dly_n)) reports_changed++;
        dly_cur = dly_next;
        dly_n_cur = dly_n_next;
        next_pending = 1'b0;
        reports_checked++;
      end else if (!dly_is(dly_cur, dly_n_cur)) begin
        fail($sformatf(
             "delay report %s of sample %0d where %s of sample %0d is due%s",
             dly_text(
                 seen
             ),
             dly_n,
             dly_text(
                 dly_cur
             ),
             dly_n_cur,
             next_pending ? $sformatf(
                 " (next %s early)", dly_text(dly_next)
             ) : ""
             ));
      end
    end
  end

  // Output stalls in mode 2: short random ones and long ones that fill the output FIFO
  int mode;
  int stall_left = 0;
  int held_off = 0;

  // Longest delay report computation, from the rise of the unit's report busy to its fall
  int report_run = 0;
  int report_run_max = 0;

  always @(posedge clk) begin
    if (!rst_n) report_run <= 0;
    else if (dut.report_busy) report_run <= report_run + 1;
    else begin
      if (report_run > report_run_max) report_run_max <= report_run;
      report_run <= 0;
    end
  end
  always @(negedge clk) begin
    if (mode != 2) begin
      out_ready <= 1'b1;
    end else if (stall_left > 0) begin
      out_ready  <= 1'b0;
      stall_left <= stall_left - 1;
    end else if (urand(100) < 2) begin
      out_ready  <= 1'b0;
      stall_left <= urand(150);
    end else begin
      out_ready <= urand(100) < 60;
    end
  end

  // Samples held off by a full output FIFO
  always @(posedge clk) begin
    if (rst_n && in_valid && !in_ready && out_valid && !out_ready && now - last_accept > 28)
      held_off++;
  end

  // Vector reading
  int fd;
  string line;
  string kind;

  // Hex fields of a vector line after its first skip words
  function automatic void hex_fields(string text, int skip, ref logic [31:0] vals[$]);
    int pos;
    int start;
    vals.delete();
    pos = 0;
    for (int f = 0; pos < text.len(); f++) begin
      while (pos < text.len() && (text[pos] == " " || text[pos] == "\n")) pos++;
      if (pos >= text.len()) break;
      start = pos;
      while (pos < text.len() && text[pos] != " " && text[pos] != "\n") pos++;
      if (f >= skip) vals.push_back(32'(text.substr(start, pos - 1).atohex()));
    end
  endfunction

  // 'cfg EN STEP LINK W0..W23', word 8c + i being NOTCH_CFG[c][i]
  function automatic void set_cfg(string text);
    int en;
    int step;
    int link;
    logic [31:0] vals[$];
    logic [31:0] w[Entries];
    int r;
    r = $sscanf(text, "cfg %d %h %d", en, step, link);
    if (r != 3) begin
      fail($sformatf("unparsed line: %s", text));
      return;
    end
    hex_fields(text, 4, vals);
    if (vals.size() != Entries) begin
      fail($sformatf("unparsed line: %s", text));
      return;
    end
    for (int k = 0; k < Entries; k++) w[k] = vals[k];
    glb.notch_en   = en[0];
    glb.notch_step = 4'(step);
    glb.notch_link = link[0];
    for (int c = 0; c < Chans; c++) for (int i = 0; i < 8; i++) glb.notch_cfg[c][i] = w[8*c+i];
  endfunction

  task automatic reset_unit(bit first_access);
    // Release between edges, then offer a sample in the first cycle after release
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    exp_q.delete();
    out_n = 0;
    acc_n = 0;
    next_pending = 1'b0;
    for (int k = 0; k < Fields; k++) dly_cur[k] = '0;
    dly_n_cur = '0;
  endtask

  // Drive one segment; returns 0 at end of file
  task automatic run_segment(output bit more);
    int nsamp, cut, r;
    int sent;
    longint cut_at;
    bit first;
    string name;
    more = 1'b0;
    if ($fgets(line, fd) == 0) begin
      fail("vector file ends without 'end'");
      return;
    end
    r = $sscanf(line, "%s", kind);
    if (kind == "end") return;
    r = $sscanf(line, "seg %s %d %d %d", name, nsamp, cut, mode);
    if (r != 4) begin
      fail($sformatf("unparsed line: %s", line));
      return;
    end
    seg_name = name;
    segments++;
    paced_run = mode == 0;
    reset_unit(1'b1);
    sent  = 0;
    first = 1'b1;
    while (sent < nsamp) begin
      logic [31:0] v[$];
      logic [15:0] x[Chans];
      expect_t e;
      if ($fgets(line, fd) == 0) begin
        fail("vector file ends inside a segment");
        return;
      end
      r = $sscanf(line, "%s", kind);
      if (kind == "cfg") begin
        set_cfg(line);
        continue;
      end
      if (kind == "rep") begin
        report_t rep;
        int delay;
        r = $sscanf(line, "rep %d %d", rep.n, delay);
        hex_fields(line, 3, v);
        if (r != 2 || v.size() != Fields) fail($sformatf("unparsed line: %s", line));
        for (int k = 0; k < Fields && k < v.size(); k++) rep.v[k] = v[k];
        if (delay != ReportLatency)
          fail($sformatf("model publishes after %0d cycles, bench expects %0d", delay, ReportLatency
               ));
        // The report line follows its sample, which has just been taken
        if (rep.n != acc_n - 1) fail($sformatf("report of sample %0d out of step", rep.n));
        if (next_pending) fail("report due before the previous one was seen");
        dly_next = rep.v;
        dly_n_next = 64'(rep.n);
        next_pending = 1'b1;
        next_due = last_accept + ReportLatency;
        reports_due++;
        continue;
      end
      // 'smp XA XB XE YA YB YE LIMIT GUARD CLIP0 CLIP1 CLIP2 F0..F23'
      hex_fields(line, 1, v);
      if (kind != "smp" || v.size() != 3 * Chans + 2 + Entries) begin
        fail($sformatf("unparsed line: %s", line));
        return;
      end
      for (int c = 0; c < Chans; c++) begin
        x[c] = 16'(v[c]);
        e.y[c] = 16'(v[Chans+c]);
        e.clip[c] = 16'(v[2*Chans+2+c]);
      end
      e.limit = 24'(v[2*Chans]);
      e.guard = 24'(v[2*Chans+1]);
      for (int k = 0; k < Entries; k++) e.freq[k] = 16'(v[3*Chans+2+k]);
      exp_q.push_back(e);
      // Pacing: back to back, one per DIV, or random gaps
      if (!first) begin
        if (mode == 1) begin
          while (now - last_accept < Div) @(posedge clk);
        end else if (mode == 2) begin
          repeat (urand(40)) @(posedge clk);
        end
      end
      #1;
      in_data = '0;
      in_data.n = 64'(sent);
      in_data.phase = 4'(sent % 10);
      in_data.a = x[0];
      in_data.b = x[1];
      in_data.e = x[2];
      in_valid = 1'b1;
      if (first) begin
        // Offered in the first cycle after reset: taken at the next edge but one at the latest
        @(posedge clk);
        if (!in_ready) begin
          @(posedge clk);
          if (!in_ready) fail("sample offered after reset not taken in its second cycle");
        end
        first_cycle_accepts++;
        first = 1'b0;
      end else begin
        @(posedge clk);
        while (!in_ready) @(posedge clk);
      end
      #1 in_valid = 1'b0;
      sent++;
    end
    // Drain, or cut by a reset in mid-traffic
    if (cut > 0) begin
      repeat (urand(40)) @(posedge clk);
      #3;
      cuts++;
    end else begin
      cut_at = now;
      while (out_n < nsamp && now - cut_at < 10000) @(posedge clk);
      if (out_n < nsamp) fail($sformatf("only %0d of %0d outputs", out_n, nsamp));
      repeat (40) @(posedge clk);
      if (acc_n > 0) check_status(acc_n - 1);
      while (next_pending && now - cut_at < 20000) @(posedge clk);
      if (next_pending) fail("report left unchecked");
    end
    more = 1'b1;
  endtask

  initial begin
    bit more;
    glb = '0;
    in_data = '0;
    fd = $fopen(VECS, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", NAME, VECS);
      $finish;
    end
    more = 1'b1;
    while (more) run_segment(more);
    $fclose(fd);
    $display(
        "%s: %0d segments, %0d resets in mid-traffic, %0d outputs, %0d status checks, %0d reports",
        NAME, segments, cuts, outputs_checked, status_checked, reports_checked);
    $display("%s: %0d reports changed the delays, each exactly %0d cycles after its sample", NAME,
             reports_changed, ReportLatency);
    $display(
        "%s: %0d samples offered in the first cycle after reset; back-to-back accept interval %0d to %0d cycles",
        NAME, first_cycle_accepts, interval_min, interval_max);
    if (interval_max > PassLimit || interval_max == 0) fail("a sample per DIV 32 is not sustained");
    $display("%s: %0d cycles with a sample held off by a full output FIFO", NAME, held_off);
    $display("%s: longest delay report computation %0d cycles", NAME, report_run_max);
    // The computation starts at the end of the report sample's pass, up to PassLimit cycles after
    // the accept that starts the publication delay
    if (report_run_max == 0 || report_run_max > ReportLatency - PassLimit)
      fail("delay report computation not seen or not within the publication delay");
    if (segments < 10 || cuts < 2 || outputs_checked < 20000 || reports_checked < 50 ||
        reports_changed < 20 ||
        status_checked < 20000 || held_off == 0)
      fail("checked too little");
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd400_000_000);
    $display("FAIL %s: watchdog", NAME);
    $finish;
  end

endmodule

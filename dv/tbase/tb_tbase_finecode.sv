// bg_tbase bench: PPS edges on every fine-code boundary, and one 2^-32 ns either side
module tb_tbase_finecode;

  import bg_pkg::*;

  localparam string Name = "tb_tbase_finecode";
  localparam int unsigned MaxCycles = 100000;
  localparam int unsigned Codes = 32;
  localparam int unsigned Incs = 4;
  localparam int unsigned Nudges = 5;
  localparam longint unsigned NsPerSec = 64'd1_000_000_000;
  localparam longint unsigned SecUnits = NsPerSec << 32;
  localparam longint unsigned VisibleLsb = 64'd65536;

  // Every increment is a multiple of 32 * 2^16 units, so k * I / 32 lies on the loadable grid
  localparam longint unsigned IncTable[Incs] = '{
      64'h0000_0003_2000_0000,
      64'h0000_FFFF_FFE0_0000,
      64'h0000_0000_0020_0000,
      64'h0000_1357_9BE0_0000
  };
  localparam int unsigned OffNsTable[Incs] = '{0, 999_999_999, 123_456_789, 500_000_000};
  localparam int unsigned OffFracTable[Incs] = '{0, 'hFFFF, 'h8001, 'h4000};
  localparam longint NudgeTable[Nudges] = '{0, 1, -1, 65536, -65536};
  localparam int unsigned RefireWidths[5] = '{1, 2, 3, 6, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bg_glb_t glb;
  bg_tb_cmd_t cmd;
  logic adc_sample;
  logic sample_valid;
  bg_sample_t sample;
  logic tick_valid;
  bg_tick_t tick;
  bg_tb_stat_t stat;
  logic pps;
  logic [4:0] pps_fine;
  bg_err_t err;

  always #5 clk = !clk;

  bg_tbase dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .glb_i         (glb),
      .cmd_i         (cmd),
      .adc_sample_o  (adc_sample),
      .adc_valid_i   (1'b0),
      .adc_a_i       (16'd0),
      .adc_b_i       (16'd0),
      .adc_e_i       (16'd0),
      .sample_valid_o(sample_valid),
      .sample_ready_i(1'b1),
      .sample_o      (sample),
      .tick_valid_o  (tick_valid),
      .tick_ready_i  (1'b1),
      .tick_o        (tick),
      .stat_o        (stat),
      .pps_o         (pps),
      .pps_fine_o    (pps_fine),
      .err_o         (err)
  );

  // Fine code lead and hold, checked on the ports alone
  a_fine_lead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps
  ) |-> $past(
      pps_fine, 1
  ) == pps_fine && $past(
      pps_fine, 2
  ) == pps_fine)
  else $error("FAIL %s: fine code not stable %0d cycles before the rise", Name, BG_PPS_FINE_LEAD);

  a_fine_high :
  assert property (@(posedge clk) disable iff (!rst_n) pps && $past(pps) |-> $stable(pps_fine))
  else $error("FAIL %s: fine code changed during the pulse", Name);

  a_fine_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pps
  ) |-> $stable(
      pps_fine
  ) [* BG_PPS_FINE_HOLD])
  else $error("FAIL %s: fine code changed within %0d cycles of the fall", Name, BG_PPS_FINE_HOLD);

  // Reference, per cycle, in exact integers of 2^-32 ns (time within the second)
  longint unsigned acc_t[];
  longint unsigned acc_sec[];
  longint unsigned acc_inc[];
  longint unsigned hist_off[];
  bit hist_en[];
  int unsigned hist_width[];
  bit exp_pps[];
  bit exp_rise[];
  int exp_fine_at[];
  longint unsigned inc_reg;
  longint unsigned slew_inc_reg;
  longint unsigned slew_left;
  int fine_now;

  // Edges placed by construction: cycle and code of the rise, or no rise
  typedef struct {
    longint cycle;
    int     code;
    bit     fire;
  } directed_t;
  directed_t directed[$];

  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int pushed = 0;
  int rises = 0;
  int accepted = 0;
  int dropped = 0;
  int refire_kept = 0;
  int refire_dropped = 0;
  bit [Codes-1:0] exact_codes[Incs];
  logic pps_last;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("FAIL %s: cycle %0d: %s", Name, cycle, what);
  endtask

  function automatic longint unsigned offset_units();
    return (longint'(glb.pps_offset_ns) << 32) | (longint'(glb.pps_offset_frac) << 16);
  endfunction

  // Inputs of cycle x are in glb and cmd: advance the reference
  task automatic model_update();
    longint x = cycle;
    longint unsigned t;
    longint unsigned sec;
    longint unsigned o;
    longint unsigned inc;
    longint unsigned distance;
    int unsigned width;
    int code;
    bit blocked;

    hist_off[x] = offset_units();
    hist_en[x] = glb.pps_en;
    hist_width[x] = glb.pps_width;

    // increment of cycle x + 1
    if (cmd.inc_set) inc_reg = longint'(cmd.inc);
    if (cmd.slew_stop || (cmd.slew && cmd.slew_cycles == 0)) slew_left = 0;
    else if (cmd.slew) begin
      slew_left = longint'(cmd.slew_cycles);
      slew_inc_reg = longint'(cmd.slew_inc);
    end
    acc_inc[x+1] = slew_left != 0 ? slew_inc_reg : inc_reg;
    if (slew_left != 0) slew_left--;

    // accumulator of cycle x + 2
    if (cmd.load) begin
      acc_t[x+2]   = (longint'(cmd.load_time.ns) << 32) | (longint'(cmd.load_time.frac) << 16);
      acc_sec[x+2] = longint'(cmd.load_time.sec);
    end else begin
      t   = acc_t[x+1] + acc_inc[x+1];
      sec = acc_sec[x+1];
      if (t >= SecUnits) begin
        t -= SecUnits;
        sec = (sec + 1) & 64'h0000_FFFF_FFFF_FFFF;
      end
      acc_t[x+2]   = t;
      acc_sec[x+2] = sec;
    end

    // a pulse rising next cycle takes the width of this cycle
    if (exp_rise[x+1]) begin
      width = hist_width[x] == 0 ? 1 : hist_width[x];
      for (int unsigned j = 0; j < width && x + 1 + j < MaxCycles + 64; j++) exp_pps[x+1+j] = 1'b1;
    end

    // candidate rise in cycle x + 3, tested on the accumulator of cycle x - 5
    if (x >= 5) begin
      t = acc_t[x-5];
      inc = acc_inc[x-5];
      o = x >= 6 ? hist_off[x-6] : hist_off[0];
      distance = o >= t ? o - t : o + SecUnits - t;
      if (inc != 0 && distance < inc) begin
        code = int'((distance * 32) / inc);
        blocked = 1'b0;
        for (longint j = x - 1; j <= x + 2; j++) begin
          if (j >= 0 && (exp_pps[j] || exp_rise[j])) blocked = 1'b1;
        end
        if (hist_en[x] && !blocked) begin
          exp_rise[x+3] = 1'b1;
          exp_fine_at[x+1] = code;
          accepted++;
        end else begin
          dropped++;
        end
      end
    end
  endtask

  // Outputs of cycle x against the reference and the directed list
  task automatic check_outputs();
    longint x = cycle;
    bit rose;
    directed_t want;

    if (exp_fine_at[x] >= 0) fine_now = exp_fine_at[x];
    if (pps !== exp_pps[x]) fail($sformatf("pps %b, expected %b", pps, exp_pps[x]));
    if (pps_fine !== 5'(fine_now))
      fail($sformatf("pps_fine %0d, expected %0d", pps_fine, fine_now));

    if (x >= BG_TB_LEAD) begin
      if (stat.now.sec !== 48'(acc_sec[x-BG_TB_LEAD]) ||
          stat.now.ns !== 32'(acc_t[x-BG_TB_LEAD] >> 32) ||
          stat.now.frac !== 16'(acc_t[x-BG_TB_LEAD] >> 16))
        fail($sformatf(
             "time of day %0d.%09d.%h, expected %0d.%09d.%h",
             stat.now.sec,
             stat.now.ns,
             stat.now.frac,
             acc_sec[x-BG_TB_LEAD],
             acc_t[x-BG_TB_LEAD] >> 32,
             16'(acc_t[x-BG_TB_LEAD] >> 16)
             ));
      if (stat.inc !== 48'(acc_inc[x-BG_TB_LEAD]))
        fail($sformatf("inc %h, expected %h", stat.inc, 48'(acc_inc[x-BG_TB_LEAD])));
    end else if (stat.now !== '0 || stat.inc !== BG_INC_RESET) begin
      fail("time of day or increment not at reset value");
    end

    rose = pps === 1'b1 && pps_last === 1'b0;
    if (rose) rises++;
    pps_last = pps;

    if (directed.size() > 0 && directed[0].cycle < x) begin
      fail($sformatf("directed edge of cycle %0d not checked", directed[0].cycle));
      void'(directed.pop_front());
    end
    if (directed.size() > 0 && directed[0].cycle == x) begin
      want = directed.pop_front();
      checked++;
      if (want.fire && !rose) fail($sformatf("no PPS rise, expected one with code %0d", want.code));
      else if (want.fire && pps_fine !== 5'(want.code))
        fail($sformatf("PPS rose with code %0d, expected %0d", pps_fine, want.code));
      else if (!want.fire && rose) fail("PPS rose where the edge must be dropped");
    end
  endtask

  // End the current cycle
  task automatic next();
    model_update();
    @(negedge clk);
    cycle++;
    check_outputs();
    cmd = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) next();
  endtask

  task automatic expect_edge(longint at, int code, bit fire);
    directed_t item;
    item.cycle = at;
    item.code  = code;
    item.fire  = fire;
    directed.push_back(item);
    pushed++;
  endtask

  // Load a time `back` units before the offset; the load shows at the accumulator two cycles on
  task automatic load_before_edge(longint unsigned back, longint unsigned sec);
    longint unsigned o = offset_units();
    longint unsigned start = o >= back ? o - back : o + SecUnits - back;
    cmd.load = 1'b1;
    cmd.load_time.sec = 48'(sec);
    cmd.load_time.ns = 32'(start >> 32);
    cmd.load_time.frac = 16'(start >> 16);
    if ((start & 64'hFFFF) != 0) fail("edge placement not on the loadable grid");
  endtask

  // Place the edge at k * I / 32 + nudge after the accumulator time of cycle y = c + 2 + lead.
  // A nudge of one unit is made by a one-cycle slew of I -/+ 1, because a load clears the
  // hidden fraction bits. en_mode 1 clears pps_en in cycle x - 3 only (edge dropped), en_mode 2
  // clears it in x - 4 and x - 2 only (edge kept).
  task automatic fine_case(int unsigned which, int unsigned k, longint nudge, int unsigned lead,
                           int unsigned width, int unsigned en_mode);
    longint unsigned inc = IncTable[which];
    longint unsigned part = (inc / Codes) * k;
    longint target = longint'(part) + nudge;
    longint c = cycle;
    longint whole;
    longint rest;
    longint fire_at;
    int code;
    bit unit_nudge = nudge == 1 || nudge == -1;

    // expected from the placement: the cycle whose interval holds the edge, and its code
    whole = target >= 0 ? target / longint'(inc) : -((-target + longint'(inc) - 1) / longint'(inc));
    rest = target - whole * longint'(inc);
    code = int'((rest * 32) / longint'(inc));
    fire_at = c + 2 + lead + BG_TB_LEAD + whole;
    expect_edge(fire_at, code, en_mode != 1);
    if (nudge == 0 && en_mode == 0) exact_codes[which][k] = 1'b1;

    glb.pps_width = 24'(width);
    load_before_edge(unit_nudge ? part + lead * inc : longint'(part) + nudge + lead * inc,
                     64'(which * 1000 + k));
    next();
    if (unit_nudge) begin
      cmd.slew = 1'b1;
      cmd.slew_inc = 48'(longint'(inc) - nudge);
      cmd.slew_cycles = 32'd1;
    end
    while (cycle < fire_at + (width == 0 ? 1 : width) + BG_PPS_FINE_HOLD + 1) begin
      glb.pps_en = !((en_mode == 1 && cycle == fire_at - 3) ||
                     (en_mode == 2 && (cycle == fire_at - 4 || cycle == fire_at - 2)));
      next();
    end
    glb.pps_en = 1'b1;
  endtask

  // Two edges `gap` cycles apart: the second is kept only when pps_o is low in the four cycles
  // before it, so its code changes no earlier than the third low cycle after the first pulse.
  task automatic refire_case(int unsigned gap, int unsigned width);
    longint unsigned inc = IncTable[0];
    int unsigned lead = 6;
    int unsigned high = width == 0 ? 1 : width;
    longint first_at = cycle + 2 + lead + BG_TB_LEAD;
    longint second_load = cycle + lead + gap;
    bit keep = gap >= high + 4;

    expect_edge(first_at, 5, 1'b1);
    expect_edge(first_at + gap, 20, keep);
    if (keep) refire_kept++;
    else refire_dropped++;
    glb.pps_width = 24'(width);
    load_before_edge((inc / Codes) * 5 + lead * inc, 64'd77);
    next();
    while (cycle < second_load) next();
    load_before_edge((inc / Codes) * 20, 64'd77);
    while (cycle < first_at + gap + high + BG_PPS_FINE_HOLD + 2) next();
  endtask

  initial begin
    acc_t = new[MaxCycles + 64];
    acc_sec = new[MaxCycles + 64];
    acc_inc = new[MaxCycles + 64];
    hist_off = new[MaxCycles + 64];
    hist_en = new[MaxCycles + 64];
    hist_width = new[MaxCycles + 64];
    exp_pps = new[MaxCycles + 64];
    exp_rise = new[MaxCycles + 64];
    exp_fine_at = new[MaxCycles + 64];
    foreach (exp_fine_at[i]) exp_fine_at[i] = -1;
    foreach (exact_codes[i]) exact_codes[i] = '0;
    inc_reg = longint'(BG_INC_RESET);
    slew_inc_reg = 0;
    slew_left = 0;
    fine_now = 0;
    pps_last = 1'b0;
    acc_t[0] = 0;
    acc_sec[0] = 0;
    acc_inc[0] = longint'(BG_INC_RESET);
    acc_t[1] = longint'(BG_INC_RESET);
    acc_sec[1] = 0;

    glb = '0;
    glb.div = 10'(BG_DIV_RESET);
    glb.pps_width = 24'd3;
    glb.pps_offset_ns = 32'(OffNsTable[0]);
    glb.pps_offset_frac = 16'(OffFracTable[0]);
    cmd = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    check_outputs();
    idle(20);

    // every code with each increment, exactly on the boundary and nudged either side
    for (int unsigned which = 0; which < Incs; which++) begin
      glb.pps_en = 1'b0;
      glb.pps_offset_ns = 32'(OffNsTable[which]);
      glb.pps_offset_frac = 16'(OffFracTable[which]);
      cmd.inc_set = 1'b1;
      cmd.inc = 48'(IncTable[which]);
      idle(20);
      glb.pps_en = 1'b1;
      idle(4);
      for (int unsigned k = 0; k < Codes; k++) begin
        for (int unsigned n = 0; n < Nudges; n++) begin
          fine_case(which, k, NudgeTable[n], 3 + (k * Nudges + n) % 29, (k + n) % 6, 0);
        end
      end
    end

    // the enable is sampled in cycle x - 3 only
    for (int unsigned k = 14; k < 18; k++) begin
      fine_case(Incs - 1, k, 0, 10, 2, 1);
      fine_case(Incs - 1, k, 0, 10, 2, 2);
    end

    // lead and hold: a second edge right after a pulse, at every gap up to past the hold
    glb.pps_en = 1'b0;
    glb.pps_offset_ns = 32'(OffNsTable[2]);
    glb.pps_offset_frac = 16'(OffFracTable[2]);
    cmd.inc_set = 1'b1;
    cmd.inc = 48'(IncTable[0]);
    idle(20);
    glb.pps_en = 1'b1;
    idle(4);
    foreach (RefireWidths[w]) begin
      for (int unsigned gap = 1; gap <= RefireWidths[w] + 8; gap++)
      refire_case(gap, RefireWidths[w]);
    end
    idle(10);

    if (directed.size() != 0) fail($sformatf("%0d directed edges not reached", directed.size()));
    foreach (exact_codes[i]) begin
      if (exact_codes[i] != '1) fail($sformatf("increment %0d: not every exact code placed", i));
    end
    if (checked != pushed || refire_kept < 5 || refire_dropped < 5 || dropped == 0)
      fail($sformatf(
           "coverage: %0d of %0d directed, %0d kept and %0d dropped refires",
           checked,
           pushed,
           refire_kept,
           refire_dropped
           ));
    $display("%s: %0d cycles, %0d directed edges, %0d rises, %0d candidates kept, %0d dropped",
             Name, cycle, checked, rises, accepted, dropped);
    if (errors == 0) begin
      $display("PASS %s", Name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", Name, errors);
      $fatal(1);
    end
  end

  // Watchdog
  longint wall = 0;
  always @(posedge clk) begin
    wall <= wall + 1;
    if (wall > longint'(MaxCycles)) begin
      $display("FAIL %s: watchdog after %0d cycles", Name, wall);
      $fatal(1);
    end
  end

endmodule

// Unit testbench of bg_xrate's decision path and gate stream against a model written from the
// interface specification (cross-rate blanking and cancelling) and the unit section
module tb_xrate #(
    parameter string TEST = "random",
    parameter string NAME = {"xrate_", TEST},
    parameter int unsigned SEED = 1
);
  import bg_pkg::*;

  localparam bg_cfg_t CFG = BG_CFG_BUILD;
  localparam bit CancelBuilt = CFG.cancel_en;
  localparam bit EBuilt = CFG.e_en;
  localparam int unsigned FeDelayQ4 = BG_FE_DELAY_Q4;
  localparam int unsigned FeDelay = BG_FE_DELAY_Q4 / 16;
  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned Keep = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned seen_blank = 0;
  int unsigned seen_cancel = 0;
  int unsigned seen_clear = 0;
  int unsigned seen_r6 = 0;
  int unsigned seen_multi = 0;
  int unsigned seen_same_id = 0;
  int unsigned seen_gone = 0;
  int unsigned seen_limit = 0;
  int unsigned seen_missed = 0;
  int unsigned seen_overlaps = 0;
  int unsigned seen_cancel_e = 0;
  int unsigned seen_held = 0;
  int unsigned seen_unmeasured = 0;
  int unsigned seen_emptied = 0;
  int unsigned seen_r2 = 0;
  int unsigned seen_r3 = 0;
  int unsigned seen_own_limit = 0;
  int unsigned seen_own_refused = 0;
  int unsigned seen_remeasure = 0;
  int unsigned seen_alone_refuses = 0;
  int unsigned seen_plain_limit = 0;
  int unsigned seen_camp_other = 0;
  int unsigned seen_camp_latest = 0;
  int unsigned seen_latest = 0;
  int unsigned seen_clamped_beat = 0;
  int unsigned seen_aged = 0;
  int unsigned seen_apart = 0;
  int unsigned seen_order = 0;
  int unsigned seen_order_equal = 0;
  int unsigned seen_order_clamp = 0;
  int unsigned seen_order_other = 0;
  int unsigned seen_order_incomplete = 0;
  int unsigned seen_order_quiet = 0;
  int unsigned seen_order_removed = 0;
  int unsigned seen_order_eclamp = 0;
  int unsigned seen_clamp_holds = 0;
  int unsigned seen_unordered_pass = 0;
  int unsigned seen_clamp_refused = 0;
  int unsigned seen_clamp_remeasure = 0;
  int unsigned settled_checked = 0;
  int unsigned gates_checked = 0;
  int unsigned gates_powered = 0;
  int unsigned gates_skipped = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  bg_glb_t glb;
  logic cfg_valid;
  logic cfg_ready;
  bg_cfgbc_t cfg;
  logic xint_valid;
  logic xint_ready;
  bg_xint_t xint;
  logic amp_valid;
  logic amp_ready;
  bg_amp_t amp;
  logic job_in_valid;
  logic job_in_ready;
  bg_job_t job_in;
  logic job_out_valid;
  logic job_out_ready;
  bg_job_t job_out;
  logic feed_in_valid;
  bg_corr_feed_t feed_in;
  logic feed_out_valid;
  bg_corr_feed_t feed_out;
  logic ctap_bank;
  logic [BG_TAP_W-1:0] ctap_addr;
  bg_cplx16_t [1:0] ctap;
  bg_gate_t gate;
  logic gate_valid;

  bg_xrate #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .glb_i       (glb),
      .cfg_valid_i (cfg_valid),
      .cfg_ready_o (cfg_ready),
      .cfg_i       (cfg),
      .xint_valid_i(xint_valid),
      .xint_ready_o(xint_ready),
      .xint_i      (xint),
      .amp_valid_i (amp_valid),
      .amp_ready_o (amp_ready),
      .amp_i       (amp),
      .job_valid_i (job_in_valid),
      .job_ready_o (job_in_ready),
      .job_i       (job_in),
      .job_valid_o (job_out_valid),
      .job_ready_i (job_out_ready),
      .job_o       (job_out),
      .feed_valid_i(feed_in_valid),
      .feed_i      (feed_in),
      .feed_valid_o(feed_out_valid),
      .feed_o      (feed_out),
      .ctap_bank_o (ctap_bank),
      .ctap_addr_o (ctap_addr),
      .ctap_i      (ctap),
      .gate_o      (gate),
      .gate_valid_o(gate_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned first;
    int unsigned last;
    bit code_neg;
    bit parity;
    bit gone;
  } entry_t;

  bit m_en[Slots];
  int m_station[Slots];
  int m_npulses[Slots];
  int m_code_a[Slots];
  int m_code_b[Slots];
  int m_ratio[Slots];
  bit m_allow[Slots];
  int m_gain[Slots];
  int m_limit[Slots];
  int m_count[Slots];
  bit m_parity[Slots];
  entry_t m_entries[Slots][$];
  // Every interval ever sent, to check that the kept ones are enough
  entry_t m_history[Slots][$];
  // Power and parity of the last beat, and per group parity the measured and cancelled powers,
  // the held set, the cancel source, whether a beat arrived and the cancel amplitudes (re, im of
  // loop 0, loop 1 and the E channel)
  longint m_power[Slots];
  bit m_last[Slots];
  longint m_meas[Slots][2];
  bit [Slots-1:0] m_held[Slots][2];
  longint m_canc[Slots][2];
  int m_src[Slots][2];
  bit m_arrived[Slots][2];
  int m_camp[Slots][2][6];
  // Span and age of each measured power, and the clamp marks of the cancel amplitude (Z) and of
  // the measured power (K)
  int unsigned m_span_first[Slots][2];
  int unsigned m_span_last[Slots][2];
  int m_age[Slots][2];
  bit m_zclamp[Slots][2];
  bit m_kclamp[Slots][2];
  // Pending state since the slot's last amplitude
  bit [Slots-1:0] m_pending[Slots];
  bit m_wpar[Slots];
  bit m_wk[Slots];
  int m_ws[Slots];
  bit m_wjoined[Slots];
  int unsigned m_wfirst[Slots];
  int unsigned m_wlast[Slots];
  // Order of each pair, one fact for both slots: m_above[x][y] names y the louder for x's windows
  bit m_ordered[Slots][Slots];
  bit m_above[Slots][Slots];
  // Gate beats due, in interval order
  bg_gate_t m_gates[$];
  int m_guard;
  bit m_cancel_en;

  function automatic void model_clear(int s);
    m_power[s] = 0;
    m_last[s] = 0;
    for (int q = 0; q < 2; q++) begin
      m_meas[s][q] = 0;
      m_held[s][q] = '0;
      m_canc[s][q] = 0;
      m_src[s][q] = 0;
      m_arrived[s][q] = 0;
      m_span_first[s][q] = 0;
      m_span_last[s][q] = 0;
      m_age[s][q] = 0;
      m_zclamp[s][q] = 0;
      m_kclamp[s][q] = 0;
      for (int i = 0; i < 6; i++) m_camp[s][q][i] = 0;
    end
    m_pending[s] = '0;
    m_wpar[s] = 0;
    m_wk[s] = 0;
    m_ws[s] = 0;
    m_wjoined[s] = 0;
    m_wfirst[s] = 0;
    m_wlast[s] = 0;
    for (int o = 0; o < Slots; o++) begin
      m_ordered[s][o] = 0;
      m_ordered[o][s] = 0;
      m_above[s][o] = 0;
      m_above[o][s] = 0;
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < Slots; s++) begin
      m_en[s] = 0;
      m_station[s] = 0;
      m_npulses[s] = 0;
      m_code_a[s] = 0;
      m_code_b[s] = 0;
      m_ratio[s] = 0;
      m_allow[s] = 0;
      m_gain[s] = 0;
      m_count[s] = 0;
      m_parity[s] = 0;
      m_entries[s].delete();
      m_history[s].delete();
      m_limit[s] = 0;
      model_clear(s);
    end
    m_gates.delete();
  endfunction

  function automatic void model_commit(int slot, int unsigned ctrl, int unsigned code,
                                       int unsigned xr);
    bit en_new = ctrl[0];
    if (en_new && (!m_en[slot] || ctrl[1])) begin
      m_count[slot]  = 0;
      m_parity[slot] = 0;
    end
    if (!en_new) begin
      for (int i = 0; i < m_entries[slot].size(); i++) m_entries[slot][i].gone = 1;
    end
    m_en[slot] = en_new;
    m_station[slot] = (ctrl >> 8) & 8'hff;
    m_npulses[slot] = (ctrl >> 16) & 5'h1f;
    m_code_a[slot] = code & 16'hffff;
    m_code_b[slot] = (code >> 16) & 16'hffff;
    m_ratio[slot] = xr & 8'hff;
    m_allow[slot] = CancelBuilt ? xr[8] : 0;
    m_gain[slot] = CancelBuilt ? ((xr >> 16) & 16'hffff) : 0;
    m_limit[slot] = CancelBuilt ? ((xr >> 9) & 7'h7f) : 0;
    if (!en_new) begin
      for (int i = 0; i < m_history[slot].size(); i++) m_history[slot][i].gone = 1;
    end
  endfunction

  function automatic void model_interval(int slot, int unsigned first, int unsigned last);
    entry_t e;
    int p = m_count[slot];
    int unsigned word = m_parity[slot] ? m_code_b[slot] : m_code_a[slot];
    e.first = first;
    e.last = last;
    e.code_neg = word[p];
    e.parity = m_parity[slot];
    e.gone = 0;
    if (EBuilt && m_en[slot]) begin
      m_gates.push_back('{slot: BG_SLOT_W'(slot), first: first, last: last, power: m_power[slot]
                        });
    end else begin
      gates_skipped++;
    end
    m_entries[slot].push_back(e);
    if (m_entries[slot].size() > Keep) void'(m_entries[slot].pop_front());
    m_history[slot].push_back(e);
    if (m_history[slot].size() > 64) void'(m_history[slot].pop_front());
    if (p + 1 >= m_npulses[slot]) begin
      m_count[slot]  = 0;
      m_parity[slot] = !m_parity[slot];
    end else begin
      m_count[slot] = p + 1;
    end
  endfunction

  function automatic int clamp_amp(longint value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return int'(value);
  endfunction

  function automatic longint floor_div(longint num, longint den);
    longint q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic bit at_clamp(int value);
    return value == 32767 || value == -32767;
  endfunction

  // The E channel's parts take the gain but stay out of the power. The beat is of the parity of
  // the slot's last unblanked window, and a group with a cancelled window sets the cancelled power.
  // An uncancelled beat orders its slot against every held slot whose power of this event it
  // meets, after it drops the order of every pair whose other slot is not in its held set. K takes
  // the loop parts only.
  function automatic void model_amp(int slot, int parts[4], int e_re = 0, int e_im = 0);
    int all[6] = '{parts[0], parts[1], parts[2], parts[3], e_re, e_im};
    int q = m_wpar[slot];
    longint u = 0;
    bit clamped = 0;
    bit kx = 0;
    for (int i = 0; i < 4; i++) u += longint'(parts[i]) * longint'(parts[i]);
    for (int i = 0; i < 6; i++) begin
      if ((i < 4 || EBuilt) && at_clamp(all[i])) clamped = 1;
      if (i < 4 && at_clamp(all[i])) kx = 1;
    end
    m_power[slot] = u;
    m_last[slot] = q;
    m_arrived[slot][q] = 1;
    for (int i = 0; i < 6; i++) begin
      longint raw = floor_div(longint'(all[i]) * longint'(m_gain[slot]) + 1024, 2048);
      m_camp[slot][q][i] = (CancelBuilt && (i < 4 || EBuilt)) ? clamp_amp(raw) : 0;
      if (CancelBuilt && (i < 4 || EBuilt) && longint'(m_camp[slot][q][i]) != raw) clamped = 1;
    end
    m_zclamp[slot][q] = clamped;
    if (clamped) seen_clamped_beat++;
    if (m_wk[slot]) begin
      m_canc[slot][q] = u;
      m_src[slot][q]  = m_ws[slot];
    end else begin
      for (int z = 0; z < Slots; z++) begin
        if (z == slot || m_pending[slot][z]) continue;
        if (m_ordered[slot][z]) seen_order_removed++;
        m_ordered[slot][z] = 0;
        m_ordered[z][slot] = 0;
        m_above[slot][z] = 0;
        m_above[z][slot] = 0;
      end
      for (int y = 0; y < Slots; y++) begin
        bit meet[2];
        if (y == slot || !m_pending[slot][y]) continue;
        for (int c = 0; c < 2; c++) begin
          meet[c] = m_meas[y][c] > 0 && m_held[y][c][slot] && m_age[y][c] < 2
              && spans_meet(m_span_first[y][c], m_span_last[y][c], m_wfirst[slot], m_wlast[slot]);
          if (m_meas[y][c] > 0 && m_held[y][c][slot] && m_age[y][c] >= 2) seen_aged++;
          if (m_meas[y][c] > 0 && m_held[y][c][slot] && m_age[y][c] < 2 && !meet[c]) seen_apart++;
        end
        if (meet[0] || meet[1]) begin
          int c = meet[m_last[y]] ? m_last[y] : !m_last[y];
          longint uy = m_meas[y][c];
          bit ky = m_kclamp[y][c];
          bit y_louder = (ky && !kx) || (ky == kx && uy > u);
          bit x_louder = (kx && !ky) || (ky == kx && u > uy);
          m_ordered[slot][y] = 1;
          m_ordered[y][slot] = 1;
          m_above[slot][y] = y_louder;
          m_above[y][slot] = x_louder;
          seen_order++;
          if (!y_louder && !x_louder) seen_order_equal++;
          if (ky != kx) seen_order_clamp++;
          if (clamped && !kx) seen_order_eclamp++;
          if (c != m_last[y]) seen_order_other++;
        end
      end
      m_meas[slot][q] = u;
      m_held[slot][q] = m_pending[slot];
      m_span_first[slot][q] = m_wfirst[slot];
      m_span_last[slot][q] = m_wlast[slot];
      m_age[slot][q] = 0;
      m_kclamp[slot][q] = kx;
      m_canc[slot][q] = 0;
    end
    m_pending[slot] = '0;
    m_wk[slot] = 0;
    m_wjoined[slot] = 0;
    m_wfirst[slot] = 0;
    m_wlast[slot] = 0;
  endfunction

  function automatic bit overlap(int unsigned first, int unsigned last, int unsigned lo,
                                 int unsigned hi);
    int unsigned a = last - lo;
    int unsigned b = hi - first;
    return (a < 32'h8000_0000) && (b < 32'h8000_0000);
  endfunction

  // Two spans [f1, l1] and [f2, l2] intersect, modulo 2^32
  function automatic bit spans_meet(int unsigned f1, int unsigned l1, int unsigned f2,
                                    int unsigned l2);
    int unsigned a = l1 - f2;
    int unsigned b = l2 - f1;
    return (a < 32'h8000_0000) && (b < 32'h8000_0000);
  endfunction

  // A complete relation (qx, qy) is held when each held set names the other slot, and not held
  // (clean or mixed) otherwise
  function automatic bit is_held(int x, int y, int qx, int qy);
    return m_held[x][qx][y] && m_held[y][qy][x];
  endfunction

  function automatic bit complete(int x, int y, int qx, int qy);
    return m_meas[x][qx] > 0 && m_meas[y][qy] > 0;
  endfunction

  // A complete relation that is not held, at RATIO; a held one never holds
  function automatic bit holds(int x, int y, int qx, int qy);
    longint r = longint'(m_ratio[x]);
    if (!complete(x, y, qx, qy) || is_held(x, y, qx, qy)) return 0;
    if (m_kclamp[y][qy] && !m_kclamp[x][qx]) begin
      if (!(m_meas[y][qy] * 256 > r * r * m_meas[x][qx])) seen_clamp_holds++;
      return 1;
    end
    return m_meas[y][qy] * 256 > r * r * m_meas[x][qx];
  endfunction

  // Interferer test of slot y against a window of x of parity p, with py the parity of y's latest
  // overlapping pulse: the pair's order where it has one, else r1, r2 and r3 where used. Gives the
  // interferer's relation (which: 1, 2 or 3, 0 for none), the first complete held one, else the
  // first that holds, else the first complete one, and whether it is held. by_order is set when
  // the order names y while no relation holds.
  function automatic bit louder(int x, int y, bit p, bit py, output int qx, output int qy,
                                output int which, output bit by_order, output bit held);
    int rqx[3];
    int rqy[3];
    bit used[3];
    bit h[3];
    bit any_holds = 0;
    bit interferer;
    rqx[0] = p;
    rqy[0] = py;
    rqx[1] = !p;
    rqy[1] = !py;
    rqx[2] = (m_meas[x][0] > 0) ? 0 : 1;
    rqy[2] = (m_meas[y][0] > 0) ? 0 : 1;
    used[0] = 1;
    used[1] = 1;
    used[2] = !complete(x, y, rqx[0], rqy[0]) && !complete(x, y, rqx[1], rqy[1]);
    for (int r = 0; r < 3; r++) begin
      h[r] = used[r] && holds(x, y, rqx[r], rqy[r]);
      if (h[r]) any_holds = 1;
    end
    interferer = m_ordered[x][y] ? m_above[x][y] : any_holds;
    by_order = m_ordered[x][y] && m_above[x][y] && !any_holds;
    which = 0;
    for (int r = 0; r < 3 && which == 0; r++) begin
      if (used[r] && complete(x, y, rqx[r], rqy[r]) && is_held(x, y, rqx[r], rqy[r]))
        which = r + 1;
    end
    for (int r = 0; r < 3 && which == 0; r++) if (h[r]) which = r + 1;
    for (int r = 0; r < 3 && which == 0; r++) begin
      if (used[r] && complete(x, y, rqx[r], rqy[r])) which = r + 1;
    end
    // none complete: r3's parities, not held
    qx = (which == 0) ? rqx[2] : rqx[which-1];
    qy = (which == 0) ? rqy[2] : rqy[which-1];
    held = (which != 0) && is_held(x, y, qx, qy);
    if (interferer && which == 0) seen_order_incomplete++;
    return interferer;
  endfunction

  // Cancel limit of source y for x in relation (qx, qy), in exact integers: the held limit on
  // the cancelled power against y, which a re-measure group overrides, within for a held relation
  // without one, and the plain limit for a relation that is not held
  function automatic bit within_limit(int x, int y, int qx, int qy, bit held, bit remeasure,
                                      output bit own);
    logic [127:0] ux = 128'(m_meas[x][qx]);
    logic [127:0] uy = 128'(m_meas[y][qy]);
    logic [127:0] lsq = 128'(m_limit[x] * m_limit[x]);
    own = 0;
    if (m_limit[x] == 0) return 1;
    if (held) begin
      if (!(m_canc[x][qx] > 0 && m_src[x][qx] == y)) return 1;
      own = 1;
      if (49 * uy <= lsq * 128'(m_canc[x][qx])) begin
        if (64 * uy > lsq * ux) seen_alone_refuses++;
        return 1;
      end
      if (remeasure) seen_remeasure++;
      return remeasure;
    end
    return 64 * uy <= lsq * ux;
  endfunction

  // Outcome of one job, and the state change it causes
  function automatic bg_job_t model_job(bg_job_t job);
    bg_job_t out = job;
    int x = job.slot;
    bit p = job.parity;
    int nt;
    int unsigned lo;
    int unsigned hi;
    int count = 0;
    int src = 0;
    int src_entry = 0;
    int count_all = 0;
    bit [Slots-1:0] near = '0;
    bit [Slots-1:0] hist_near = '0;
    bit py[Slots];
    bit hist_py[Slots];
    bit is_louder[Slots];
    int rel_qx[Slots];
    int rel_qy[Slots];
    int which[Slots];
    bit by_order[Slots];
    bit rel_held[Slots];
    bit any_by_order = 0;
    bit own;
    out.cancel = '0;
    // Every token empties the slot's pending state and ages its powers, and a start token clears
    // its whole entry and its orders
    if (job.kind == BG_JOB_TOKEN) begin
      if (m_pending[x] != '0) seen_emptied++;
      m_pending[x] = '0;
      m_wk[x] = 0;
      m_wjoined[x] = 0;
      m_wfirst[x] = 0;
      m_wlast[x] = 0;
      for (int q = 0; q < 2; q++) if (m_age[x][q] < 2) m_age[x][q]++;
    end
    if (job.kind == BG_JOB_TOKEN && job.start) begin
      model_clear(x);
      seen_clear++;
    end
    if (job.kind != BG_JOB_WINDOW || job.lost) return out;
    nt = (job.ntaps == 0 || job.ntaps > 64) ? 64 : int'(job.ntaps);
    lo = (job.m0 << 2) - FeDelay - m_guard;
    hi = ((job.m0 + 14 + nt) << 2) + 3 - FeDelay + m_guard;
    // Overlaps, and the parity of each slot's latest overlapping pulse
    for (int y = 0; y < Slots; y++) begin
      int hits = 0;
      bit first_parity = 0;
      py[y] = 0;
      hist_py[y] = 0;
      for (int i = 0; i < m_entries[y].size(); i++) begin
        if (y != x && overlap(m_entries[y][i].first, m_entries[y][i].last, lo, hi)) begin
          if (m_station[y] == m_station[x]) begin
            seen_same_id++;
          end else begin
            if (hits == 0) first_parity = m_entries[y][i].parity;
            else if (m_entries[y][i].parity != first_parity) seen_latest++;
            hits++;
            near[y] = 1;
            py[y] = m_entries[y][i].parity;
          end
        end
      end
      for (int i = 0; i < m_history[y].size(); i++) begin
        int signed after = int'(m_history[y][i].last - lo);
        if (y != x && after >= -(1 << 24) && m_station[y] != m_station[x]
            && overlap(m_history[y][i].first, m_history[y][i].last, lo, hi)) begin
          hist_near[y] = 1;
          hist_py[y] = m_history[y][i].parity;
        end
      end
    end
    for (int y = 0; y < Slots; y++) begin
      is_louder[y] = near[y] && louder(x, y, p, py[y], rel_qx[y], rel_qy[y], which[y],
                                       by_order[y], rel_held[y]);
      for (int i = 0; i < m_entries[y].size(); i++) begin
        if (is_louder[y] && overlap(m_entries[y][i].first, m_entries[y][i].last, lo, hi)) begin
          count++;
          src = y;
          src_entry = i;
          if (by_order[y]) any_by_order = 1;
        end
      end
    end
    // The same test against every interval sent, kept or not
    for (int y = 0; y < Slots; y++) begin
      int hqx;
      int hqy;
      int hwhich;
      bit hby;
      bit hheld;
      if (hist_near[y] && louder(x, y, p, hist_py[y], hqx, hqy, hwhich, hby, hheld)) begin
        for (int i = 0; i < m_history[y].size(); i++) begin
          int signed after = int'(m_history[y][i].last - lo);
          if (after >= -(1 << 24) && overlap(m_history[y][i].first, m_history[y][i].last, lo, hi))
            count_all++;
        end
      end
    end
    if (count_all != count) seen_missed++;
    if (count_all != 0) seen_overlaps++;
    // Entries more than 2^24 samples before the window start are dropped
    for (int y = 0; y < Slots; y++) begin
      for (int i = m_entries[y].size() - 1; i >= 0; i--) begin
        int signed after = int'(m_entries[y][i].last - lo);
        if (after < -(1 << 24)) m_entries[y].delete(i);
      end
    end
    // A slot without a measured power passes whatever overlaps it
    if (m_meas[x][0] == 0 && m_meas[x][1] == 0) begin
      bit next_to_measured = 0;
      for (int y = 0; y < Slots; y++) begin
        if (near[y] && (m_meas[y][0] > 0 || m_meas[y][1] > 0)) next_to_measured = 1;
      end
      if (next_to_measured) seen_unmeasured++;
      count = 0;
    end
    // A held pair without an order passes
    for (int y = 0; y < Slots; y++) begin
      if (near[y] && !m_ordered[x][y] && count == 0 && (m_meas[x][0] > 0 || m_meas[x][1] > 0)
          && which[y] != 0 && rel_held[y])
        seen_unordered_pass++;
      if (near[y] && m_ordered[x][y] && !m_above[x][y] && (m_meas[x][0] > 0 || m_meas[x][1] > 0))
        seen_order_quiet++;
    end
    if (count != 0) begin
      if (any_by_order) seen_held++;
      if (count > 1) seen_multi++;
      if (which[src] == 2) seen_r2++;
      if (which[src] == 3) seen_r3++;
    end
    if (count == 1 && CancelBuilt && m_cancel_en && m_allow[x] && m_en[src]
        && !m_entries[src][src_entry].gone) begin
      bit remeasure = (job.seq % 16) < 2;
      // a held relation takes the source's amplitude of the relation, any other its latest
      bit c = !rel_held[src] ? m_last[src] : (m_arrived[src][py[src]] ? py[src] : !py[src]);
      bit clamped = m_zclamp[src][c] || m_kclamp[src][rel_qy[src]];
      bit ok = !clamped && within_limit(x, src, rel_qx[src], rel_qy[src], rel_held[src],
                                        remeasure, own);
      if (clamped) begin
        own = 0;
        seen_clamp_refused++;
        if (remeasure) seen_clamp_remeasure++;
      end
      if (own) seen_own_limit++;
      if (own && !ok) seen_own_refused++;
      if (!clamped && !own && m_limit[x] != 0) seen_plain_limit++;
      if (!ok) seen_limit++;
      if (ok) begin
        // bits 21 to 6 of 16 * first + FE_DELAY_Q4 depend on the low 22 bits of first only
        int unsigned place = (((m_entries[src][src_entry].first & 32'h3f_ffff) << 4) + FeDelayQ4)
            >> 6;
        if (rel_held[src] && c != py[src]) seen_camp_other++;
        if (!rel_held[src]) seen_camp_latest++;
        out.cancel.en = 1;
        out.cancel.slot = BG_SLOT_W'(src);
        out.cancel.code_neg = m_entries[src][src_entry].code_neg;
        out.cancel.offset = 16'(place - job.m0);
        out.cancel.amp0.re = 16'(m_camp[src][c][0]);
        out.cancel.amp0.im = 16'(m_camp[src][c][1]);
        out.cancel.amp1.re = 16'(m_camp[src][c][2]);
        out.cancel.amp1.im = 16'(m_camp[src][c][3]);
        out.cancel.amp2.re = 16'(m_camp[src][c][4]);
        out.cancel.amp2.im = 16'(m_camp[src][c][5]);
        if (m_camp[src][c][4] != 0 || m_camp[src][c][5] != 0) seen_cancel_e++;
        seen_cancel++;
      end
    end
    if (count != 0 && !out.cancel.en) begin
      if (count == 1 && m_entries[src][src_entry].gone) seen_gone++;
      out.blank = 1;
      seen_blank++;
    end
    if (job.blank) out.cancel = '0;
    // Every window that leaves unblanked adds its overlapping slots and its span to the pending
    // state
    if (!out.blank) begin
      m_pending[x] |= near;
      m_wpar[x] = p;
      if (!m_wjoined[x]) m_wfirst[x] = lo;
      m_wjoined[x] = 1;
      m_wlast[x] = hi;
      if (out.cancel.en) begin
        m_wk[x] = 1;
        m_ws[x] = src;
      end
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers; each waits for its handshake, and events keep the gaps that make the order exact
  // ---------------------------------------------------------------------------------------------
  bg_job_t expected[$];
  bg_job_t last_decided;
  int unsigned ready_percent = 100;
  bit in_reset = 0;

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_glb(int guard, bit cancel_en);
    glb.xrate_guard = 16'(guard);
    glb.cancel_en = cancel_en;
    m_guard = guard;
    m_cancel_en = cancel_en;
    idle(3);
  endtask

  task automatic send_commit(int slot, int unsigned ctrl, int unsigned code, int unsigned xr);
    int order[16];
    for (int w = 0; w < 16; w++) order[w] = w;
    order.shuffle();
    for (int i = 0; i < 16; i++) begin
      cfg_valid = 1;
      cfg.slot  = BG_SLOT_W'(slot);
      cfg.word  = BG_WORD_W'(order[i]);
      cfg.last  = (i == 15);
      // The E channel's weight rides along and must not matter here
      cfg.ext   = $urandom;
      case (order[i])
        0: cfg.data = ctrl;
        7: cfg.data = code;
        15: cfg.data = xr;
        default: cfg.data = $urandom;
      endcase
      @(posedge clk);
      while (!cfg_ready) @(posedge clk);
      @(negedge clk);
      cfg_valid = 0;
    end
    model_commit(slot, ctrl, code, xr);
    idle(3);
  endtask

  task automatic send_interval(int slot, int unsigned first, int unsigned last);
    xint_valid = 1;
    xint.slot  = BG_SLOT_W'(slot);
    xint.first = first;
    xint.last  = last;
    @(posedge clk);
    while (!xint_ready) @(posedge clk);
    @(negedge clk);
    xint_valid = 0;
    model_interval(slot, first, last);
    idle(2);
  endtask

  // The E channel's amplitude is drawn here in every build. A beat at the clamp is a clamped
  // beat where the E channel is built, so the extremes are drawn only with wild_e; the other
  // tests keep the E channel and its gain product inside the clamp.
  bit wild_e = 0;

  task automatic draw_e(output int e_re, output int e_im);
    int span = wild_e ? 32767 : 15000;
    e_re = int'($urandom_range(2 * span)) - span;
    e_im = int'($urandom_range(2 * span)) - span;
    if (wild_e && $urandom_range(7) == 0) e_re = ($urandom_range(1) == 0) ? 32767 : -32767;
    if ($urandom_range(3) == 0) e_im = e_im / 64;
  endtask

  task automatic send_amp(int slot, int parts[4]);
    int e_re;
    int e_im;
    draw_e(e_re, e_im);
    amp_valid = 1;
    amp.slot = BG_SLOT_W'(slot);
    amp.amp0.re = 16'(parts[0]);
    amp.amp0.im = 16'(parts[1]);
    amp.amp1.re = 16'(parts[2]);
    amp.amp1.im = 16'(parts[3]);
    amp.amp2.re = 16'(e_re);
    amp.amp2.im = 16'(e_im);
    @(posedge clk);
    while (!amp_ready) @(posedge clk);
    @(negedge clk);
    amp_valid = 0;
    model_amp(slot, parts, e_re, e_im);
    idle(3);
  endtask

  // Jobs of one burst go back to back; the gap after the burst keeps later events out of it
  task automatic send_jobs(bg_job_t jobs[$]);
    foreach (jobs[i]) begin
      job_in_valid = 1;
      job_in = jobs[i];
      @(posedge clk);
      while (!job_in_ready) @(posedge clk);
      last_decided = model_job(jobs[i]);
      expected.push_back(last_decided);
      @(negedge clk);
      job_in_valid = 0;
    end
    idle(9);
  endtask

  function automatic bg_job_t random_job();
    bg_job_t job;
    job = '0;
    job.seq = 16'($urandom);
    job.parity = 1'($urandom);
    job.pulse = 4'($urandom);
    job.last = 1'($urandom);
    job.data = 1'($urandom);
    job.code_neg = 1'($urandom);
    job.late = 1'($urandom);
    job.sub = $urandom;
    job.g.n = {$urandom, $urandom};
    job.g.frac = $urandom;
    job.ts.sec = 48'({$urandom, $urandom});
    job.ts.ns = $urandom;
    job.npulses = 5'($urandom);
    return job;
  endfunction

  // A window's group sequence is random outside the re-measure groups (0 and 1 modulo 16) unless
  // given, and random over all values with seq -2
  function automatic bg_job_t window_job(int slot, int unsigned m0, int ntaps, int parity = 0,
                                         int seq = -1);
    bg_job_t job = random_job();
    if (parity >= 0) job.parity = 1'(parity);
    if (seq >= 0) job.seq = BG_SEQ_W'(seq);
    else if (seq == -1 && job.seq % 16 < 2) job.seq[3] = 1'b1;
    job.kind = BG_JOB_WINDOW;
    job.slot = BG_SLOT_W'(slot);
    job.m0 = m0;
    job.ntaps = 7'(ntaps);
    return job;
  endfunction

  function automatic bg_job_t token_job(int slot, bit start);
    bg_job_t job = random_job();
    job.kind = BG_JOB_TOKEN;
    job.slot = BG_SLOT_W'(slot);
    job.start = start;
    job.ts = '0;
    return job;
  endfunction

  task automatic send_window(int slot, int unsigned m0, int ntaps, int parity = 0, int seq = -1);
    bg_job_t jobs[$];
    jobs.push_back(window_job(slot, m0, ntaps, parity, seq));
    send_jobs(jobs);
  endtask

  // Output monitor with random back-pressure
  always @(negedge clk) begin
    job_out_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && job_out_valid && job_out_ready) begin
      if (expected.size() == 0) begin
        $error("%s: unexpected job slot %0d kind %0d", NAME, job_out.slot, job_out.kind);
        errors++;
      end else begin
        automatic bg_job_t want = expected.pop_front();
        checked++;
        if (job_out !== want) begin
          errors++;
          if (errors < 20)
            $error(
                "%s: job slot %0d m0 %0d: blank %0d/%0d cancel en %0d/%0d slot %0d/%0d neg %0d/%0d off %0d/%0d amp0 %0d,%0d/%0d,%0d",
                NAME,
                want.slot,
                want.m0,
                job_out.blank,
                want.blank,
                job_out.cancel.en,
                want.cancel.en,
                job_out.cancel.slot,
                want.cancel.slot,
                job_out.cancel.code_neg,
                want.cancel.code_neg,
                $signed(
                    job_out.cancel.offset
                ),
                $signed(
                    want.cancel.offset
                ),
                $signed(
                    job_out.cancel.amp0.re
                ),
                $signed(
                    job_out.cancel.amp0.im
                ),
                $signed(
                    want.cancel.amp0.re
                ),
                $signed(
                    want.cancel.amp0.im
                )
            );
        end
      end
    end
  end

  // Gate stream, no ready: every beat against the model's next one
  always @(posedge clk) begin
    if (rst_n && gate_valid) begin
      if (!EBuilt) begin
        $error("%s: gate beat without the E channel", NAME);
        errors++;
      end else if (m_gates.size() == 0) begin
        $error("%s: unexpected gate beat slot %0d first %0d", NAME, gate.slot, gate.first);
        errors++;
      end else begin
        automatic bg_gate_t want = m_gates.pop_front();
        gates_checked++;
        if (want.power != 0) gates_powered++;
        if (gate !== want) begin
          errors++;
          if (errors < 20)
            $error(
                "%s: gate slot %0d/%0d first %0d/%0d last %0d/%0d power %0d/%0d",
                NAME,
                gate.slot,
                want.slot,
                gate.first,
                want.first,
                gate.last,
                want.last,
                gate.power,
                want.power
            );
        end
      end
    end
  end

  // The feed is not used here: it must stay quiet and the tap address still
  always @(posedge clk) begin
    if (rst_n && feed_out_valid) begin
      $error("%s: feed beat with no beat in", NAME);
      errors++;
    end
  end

  task automatic drain();
    int unsigned wait_cycles = 0;
    while (expected.size() != 0 && wait_cycles < 10_000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (expected.size() != 0) begin
      $error("%s: %0d jobs never came out", NAME, expected.size());
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned ctrl_word(bit en, bit restart, int station, int npulses);
    return (npulses << 16) | (station << 8) | (restart << 1) | en;
  endfunction

  function automatic int unsigned xrate_word(int ratio, bit allow, int gain, int limit = 0);
    return (gain << 16) | (limit << 9) | (allow << 8) | ratio;
  endfunction

  // A scheduled event of the two-slot collision scenario, in sample time
  typedef struct {
    longint time_n;
    int order;
    int kind;  // 0 interval, 1 token, 2 window, 3 amplitude
    int slot;
    int unsigned first;
    int unsigned last;
    int unsigned m0;
    bit start;
    int group;
  } event_t;

  // Pulse placement as the scheduler does it, with G in 1/16 samples
  task automatic schedule_slot(ref event_t events[$], input int slot, input longint g0_q4,
                               input longint gri_q4, input int groups, input int npulses,
                               input int spacing, input int track_pt, input int ntaps);
    longint g_q4 = g0_q4;
    for (int k = 0; k < groups; k++) begin
      event_t ev;
      longint last_due = 0;
      ev = '{default: 0};
      ev.slot = slot;
      ev.group = k;
      ev.kind = 1;
      ev.time_n = g_q4 / 16;
      ev.start = (k == 0);
      events.push_back(ev);
      for (int p = 0; p < npulses; p++) begin
        longint t0_q4 = g_q4 + 16 * (p * spacing - track_pt);
        longint first = t0_q4 / 16;
        longint u_q6 = t0_q4 + FeDelayQ4;
        longint m0 = u_q6 / 64 - 8;
        ev = '{default: 0};
        ev.slot = slot;
        ev.group = k;
        ev.kind = 0;
        ev.first = int'(first);
        ev.last = int'(first + 4 * ntaps - 1);
        ev.time_n = first - 384;
        events.push_back(ev);
        ev.kind = 2;
        ev.m0 = int'(m0);
        ev.time_n = 4 * (m0 + 78) + 8;
        last_due = ev.time_n;
        events.push_back(ev);
      end
      ev = '{default: 0};
      ev.slot = slot;
      ev.group = k;
      ev.kind = 3;
      ev.time_n = last_due + 900;
      events.push_back(ev);
      g_q4 += gri_q4;
    end
  endtask

  // Window spans of slot x, to count the R6 cases: a pulse of y starting inside x's window
  // whose own window is issued after x's
  task automatic run_collide();
    event_t events[$];
    int x = 3;
    int y = 7;
    int parts[4];
    set_glb(8, 0);
    send_commit(x, ctrl_word(1, 0, 8'h11, 8), 32'h5a5a_a5a5, xrate_word(48, 1, 1024));
    send_commit(y, ctrl_word(1, 0, 8'h22, 8), 32'h3c3c_c3c3, xrate_word(48, 1, 900));
    schedule_slot(events, x, 64'd16 * 5000 + 5, 64'd16 * 20000, 24, 8, 1000, 40, 64);
    schedule_slot(events, y, 64'd16 * 5400 + 9, 64'd16 * 23130 + 3, 24, 8, 1000, 60, 64);
    // stable order by time
    foreach (events[i]) events[i].order = i;
    events.sort() with (item.time_n * 4096 + item.order);
    // R6 count from the schedule alone
    foreach (events[i]) begin
      if (events[i].kind == 2 && events[i].slot == x) begin
        int unsigned lo = (events[i].m0 << 2) - FeDelay;
        int unsigned hi = ((events[i].m0 + 78) << 2) + 3 - FeDelay;
        foreach (events[k]) begin
          if (events[k].kind == 2 && events[k].slot == y && k > i) begin
            int unsigned yf = ((events[k].m0 + 8) << 2) - FeDelay;
            if (yf - lo < hi - lo) seen_r6++;
          end
        end
      end
    end
    foreach (events[i]) begin
      // the second half of the run cancels
      if (i == events.size() / 2) set_glb(8, 1);
      case (events[i].kind)
        0: send_interval(events[i].slot, events[i].first, events[i].last);
        1: begin
          bg_job_t jobs[$];
          jobs.push_back(token_job(events[i].slot, events[i].start));
          send_jobs(jobs);
        end
        2: send_window(events[i].slot, events[i].m0, 64, events[i].group % 2);
        default: begin
          // x about 20 dB below y
          int scale = (events[i].slot == y) ? 10 : 1;
          parts[0] = scale * (900 + $urandom_range(100));
          parts[1] = scale * (-400 + $urandom_range(50));
          parts[2] = scale * (300 + $urandom_range(30));
          parts[3] = scale * (200 + $urandom_range(30));
          send_amp(events[i].slot, parts);
        end
      endcase
    end
  endtask

  // Dense pulses on both slots (spacing 320) with windows held in the queue for up to the
  // specified 200 samples after they fall due: every overlapping pulse must still be kept
  task automatic run_dense();
    event_t events[$];
    int x = 0;
    int y = 1;
    int parts[4];
    set_glb(64, 0);
    send_commit(x, ctrl_word(1, 0, 8'h11, 8), 32'h5a5a_a5a5, xrate_word(32, 1, 1024, 0));
    send_commit(y, ctrl_word(1, 0, 8'h22, 8), 32'h3c3c_c3c3, xrate_word(32, 1, 900, 0));
    schedule_slot(events, x, 64'd16 * 5000 + 3, 64'd16 * 5000, 40, 8, 320, 30, 64);
    schedule_slot(events, y, 64'd16 * 6300 + 11, 64'd16 * 5700 + 4, 36, 8, 320, 30, 64);
    foreach (events[i]) begin
      if (events[i].kind == 2) begin
        events[i].time_n += ($urandom_range(2) == 0) ? 200 : $urandom_range(200);
      end
    end
    foreach (events[i]) events[i].order = i;
    events.sort() with (item.time_n * 4096 + item.order);
    foreach (events[i]) begin
      // the second half cancels, with a cancel limit of 4.0 in its last quarter
      if (i == events.size() / 2) set_glb(64, 1);
      if (i == 3 * events.size() / 4) begin
        send_commit(x, ctrl_word(1, 0, 8'h11, 8), 32'h5a5a_a5a5, xrate_word(32, 1, 1024, 32));
      end
      case (events[i].kind)
        0: send_interval(events[i].slot, events[i].first, events[i].last);
        1: begin
          bg_job_t jobs[$];
          jobs.push_back(token_job(events[i].slot, events[i].start));
          send_jobs(jobs);
        end
        2: send_window(events[i].slot, events[i].m0, 64, events[i].group % 2);
        default: begin
          // y about 10 dB above x, and 20 dB in every third group
          int scale = (events[i].slot == y) ? ((events[i].group % 3 == 0) ? 10 : 3) : 1;
          parts[0] = scale * (900 + $urandom_range(100));
          parts[1] = scale * (-400 + $urandom_range(50));
          parts[2] = scale * (300 + $urandom_range(30));
          parts[3] = scale * (200 + $urandom_range(30));
          send_amp(events[i].slot, parts);
        end
      endcase
    end
  endtask


  // Sign of a one-pulse slot's code in a group of the given parity
  function automatic int code_sign(int unsigned code, int parity);
    return code[16*parity] ? -1 : 1;
  endfunction

  // Two stations on GRI 2,000 with one pulse, the second 60 samples later and about 23 times
  // stronger, so every window of each slot holds the other's pulse. The amplitudes are made as
  // tracking would measure them: a window that passes holds rho = 0.63 of the other pulse, a
  // cancelled one rho times what the subtraction leaves of it, and a blanked group sends none.
  // Slot x starts in group start_x and slot y in group start_y; from the group after both have
  // started, every window of x must be blanked (cancelled when cancel_x) and every one of y pass.
  // These outcomes are the model's, and the output monitor holds the unit to them job by job.
  // With phase codes (bit 0 of CODE_A and bit 16 of CODE_B, one pulse) the other pulse enters a
  // window with the product of the two slots' code signs in that group. The cases of the later
  // tests also set the spacing, the two stations' loop 0 amplitudes (loop 1 takes 0.3 of them),
  // the group from which y is on the air, and the first group checked with x's outcome there.
  // Every window carries its group number as its sequence. With remeasure_only, x must be
  // cancelled in the re-measure groups and blanked in all others; from group step_at, y's loop 0
  // amplitude is step_amp, and x is blanked in groups blank_from to blank_to - 1.
  task automatic run_hold_case(int x, int y, int ratio_x, bit cancel_x, int limit_x, int start_x,
                               int start_y, int groups, int unsigned base,
                               int unsigned code_x = 0, int unsigned code_y = 0,
                               int rho_num = 63, int spacing = 60, int weak_amp = 2500,
                               int strong_amp = 12000, int air_y = 0, int settle_at = -1,
                               int want_x = -1, bit remeasure_only = 0, int step_at = -1,
                               int step_amp = 0, int blank_from = -1, int blank_to = -1);
    localparam int RhoDen = 100;
    localparam int TrackPt = 40;
    int own[Slots][4];
    event_t events[$];
    int settle = (settle_at >= 0) ? settle_at : ((start_x > start_y) ? start_x : start_y) + 1;
    int want_weak = (want_x >= 0) ? want_x : ((cancel_x && CancelBuilt) ? 2 : 1);
    int outcome[Slots][int];
    int cancel_left[Slots][int][4];
    if (want_weak == 2 && !CancelBuilt) want_weak = 1;
    own[x] = '{weak_amp, 40, weak_amp * 3 / 10, -30};
    own[y] = '{strong_amp, -150, strong_amp * 3 / 10, 90};
    foreach (own[s]) if (s != x && s != y) own[s] = '{0, 0, 0, 0};
    for (int k = 0; k < groups; k++) begin
      foreach (own[s]) begin
        if ((s == x && k >= start_x) || (s == y && k >= start_y)) begin
          event_t ev = '{default: 0};
          int unsigned t0 = base + 2000 * k + ((s == y) ? spacing : 0) - TrackPt;
          int unsigned m0 = ((t0 << 4) + FeDelayQ4) / 64 - 8;
          if (s == y && step_at >= 0 && k == step_at) begin
            // a step of y's signal
            ev.kind = 5;
            ev.time_n = longint'(base + 2000 * k) - 700;
            events.push_back(ev);
          end
          ev.slot  = s;
          ev.group = k;
          if (k == ((s == x) ? start_x : start_y)) begin
            ev.kind   = 4;
            ev.time_n = longint'(t0) - 600;
            events.push_back(ev);
          end
          ev.kind   = 1;
          ev.start  = (k == ((s == x) ? start_x : start_y));
          ev.time_n = longint'(t0) - 500;
          events.push_back(ev);
          ev.kind   = 0;
          ev.start  = 0;
          ev.first  = t0;
          ev.last   = t0 + 255;
          ev.time_n = longint'(t0) - 384;
          events.push_back(ev);
          ev.kind = 2;
          ev.m0 = m0;
          ev.time_n = 4 * (longint'(m0) + 78) + 8;
          events.push_back(ev);
          // the amplitude of x comes before the window of y, so x is measured first
          ev.kind = 3;
          ev.time_n += 20;
          events.push_back(ev);
        end
      end
    end
    foreach (events[i]) events[i].order = i;
    events.sort() with (item.time_n * 4096 + item.order);
    foreach (events[i]) begin
      int s = events[i].slot;
      int k = events[i].group;
      int other = (s == x) ? y : x;
      case (events[i].kind)
        5: own[y] = '{step_amp, -150, step_amp * 3 / 10, 90};
        4: begin
          if (s == x) begin
            send_commit(x, ctrl_word(1, 0, 8'h31 + x, 1), code_x, xrate_word(
                        ratio_x, cancel_x, 2048, limit_x));
          end else begin
            send_commit(y, ctrl_word(1, 0, 8'h31 + y, 1), code_y, xrate_word(48, 0, 2048));
          end
        end
        0: send_interval(s, events[i].first, events[i].last);
        1: begin
          bg_job_t jobs[$];
          jobs.push_back(token_job(s, events[i].start));
          send_jobs(jobs);
        end
        2: begin
          send_window(s, events[i].m0, 64, (k - ((s == x) ? start_x : start_y)) % 2, k);
          outcome[s][k] = last_decided.blank ? 1 : (last_decided.cancel.en ? 2 : 0);
          cancel_left[s][k] = '{
              int'($signed(last_decided.cancel.amp0.re)),
              int'($signed(last_decided.cancel.amp0.im)),
              int'($signed(last_decided.cancel.amp1.re)),
              int'($signed(last_decided.cancel.amp1.im))
          };
          if (k >= settle) begin
            int want_here = want_weak;
            bit want;
            if (remeasure_only && want_weak == 2 && k % 16 >= 2) want_here = 1;
            if (k >= blank_from && k < blank_to) want_here = 1;
            want = (s == x) ? (outcome[s][k] == want_here) : (outcome[s][k] == 0);
            settled_checked++;
            if (!want) begin
              $error("%s: slot %0d group %0d: outcome %0d (0 pass, 1 blank, 2 cancel)", NAME, s, k,
                     outcome[s][k]);
              errors++;
            end
          end
        end
        default: begin
          // tracking sends no amplitude for a blanked group
          if (outcome[s][k] != 1) begin
            int parts[4];
            // a station sends its codes before its slot starts, in the same A/B sequence
            int relation = code_sign(code_x, (k - start_x + 2 * groups) % 2)
                * code_sign(code_y, (k - start_y + 2 * groups) % 2);
            for (int c = 0; c < 4; c++) begin
              int left = own[other][c] - ((outcome[s][k] == 2) ? cancel_left[s][k][c] : 0);
              int noise = int'($urandom_range(20)) - 10;
              if (other == y && k < air_y) left = 0;
              parts[c] = own[s][c] + relation * left * rho_num / RhoDen + noise;
            end
            send_amp(s, parts);
          end
        end
      endcase
    end
  endtask

  // The pair measured or enabled in either order, at ratios 3.0 and 15.9, with cancelling
  task automatic run_hold();
    set_glb(0, 1);
    // committed together, x measured first
    run_hold_case(0, 1, 48, 0, 0, 0, 0, 8, 32'd100_000);
    run_hold_case(2, 3, 255, 0, 0, 0, 0, 8, 32'd200_000);
    // y tracked first, x enabled later with a cancel limit of 12.5
    run_hold_case(4, 5, 48, 1, 100, 3, 0, 9, 32'd300_000);
    // x tracked first while y is on the air, y enabled later
    run_hold_case(6, 7, 48, 1, 0, 0, 2, 8, 32'd400_000);
  endtask

  // A weak slot enabled next to a tracked station 125 samples later and 4.8 times stronger, whose
  // pulse enters the weak window at rho = -0.20, so the weak slot's first measured power is about
  // 0.1 % of its own. RATIO_CANCEL 100 (12.5) is above the stations' ratio, so every group after
  // the first must be cancelled (blanked without the canceller).
  task automatic run_lock();
    set_glb(0, 1);
    run_hold_case(0, 1, 48, 1, 100, 3, 0, 12, 32'd100_000, 0, 0, -20, 125);
    run_hold_case(2, 3, 48, 1, 100, 3, 0, 12, 32'd200_000, 32'h0001_0000, 32'h0001_0001, -20,
                  125);
  endtask

  // Stations 1.96 apart in power, 55 samples apart (rho = -0.63), x tracked alone until y comes
  // on the air and is enabled in group 2, so x keeps a power from before y in the other parity.
  // From group 3 on the weaker slot must be blanked and the stronger never.
  task automatic run_stale();
    set_glb(0, 0);
    run_hold_case(0, 1, 48, 0, 0, 0, 2, 12, 32'd100_000, 0, 0, -63, 55, 2500, 3500, 2);
    run_hold_case(2, 3, 48, 0, 0, 0, 3, 13, 32'd200_000, 0, 0, -63, 55, 2500, 3500, 3);
  endtask

  // A weak slot tracked from group 0 next to a station 15 times stronger (rho = 0.10, 151 samples
  // later) that is on the air but tracked only from group 1, so one parity of the weak slot holds a
  // power from before. RATIO_CANCEL 100 (12.5) is below the ratio: after the first cancel of each
  // parity, every group of the weak slot must be blanked.
  task automatic run_early();
    set_glb(0, 1);
    run_hold_case(0, 1, 48, 1, 100, 0, 1, 14, 32'd100_000, 0, 0, 10, 151, 700, 10_500, 0, 4, 1);
    run_hold_case(2, 3, 48, 1, 100, 0, 2, 14, 32'd200_000, 0, 0, 10, 151, 700, 10_500, 0, 5, 1);
  endtask

  // A held pair under the held cancel limit, y tracked first and x enabled in group 3, at the loop
  // amplitudes' ratio Q and rho = -0.7, over 36 groups whose sequence starts at 0. At Q 2 and
  // RATIO_CANCEL 17 (2.1) the limit's estimate of the ratio is about 2.3, and at Q 4 the pair is
  // truly beyond it, so in both x is cancelled in its first two groups after the first, and from
  // then on only in the re-measure groups. When y's signal rises from 12,000 to 18,000 LSB in
  // group 8 at RATIO_CANCEL 40 (5.0), the windows of groups 8 and 9 are cancelled with y's old
  // amplitude and measure a cancelled power far below x's share, so x is blanked until the
  // re-measure groups 16 and 17 and cancelled from then on.
  task automatic run_remeasure();
    set_glb(0, 1);
    run_hold_case(0, 1, 48, 1, 17, 3, 0, 36, 32'd100_000, 0, 0, -70, 55, 6000, 12_000, 0, 6, -1,
                  1);
    run_hold_case(2, 3, 48, 1, 17, 3, 0, 36, 32'd200_000, 32'h0001_0000, 32'h0001_0001, -70, 55,
                  3000, 12_000, 0, 6, -1, 1);
    run_hold_case(4, 5, 48, 1, 40, 3, 0, 24, 32'd300_000, 0, 0, -70, 55, 6000, 12_000, 0, 4, -1, 0,
                  8, 18_000, 10, 16);
  endtask

  // Mixed relations, in which one slot's power holds the other station and the other's is clean.
  // Each slot is measured in parity 0 only, so r1 or r3 pairs the two parity 0 powers. A weak
  // window whose own power is clean against a strong power that holds it is blanked once the
  // strong station exceeds RATIO, and not at the 16 cap; the same against RATIO_CANCEL takes the
  // plain cancel limit. A strong window whose own power holds the weak pulse out of phase, below
  // the weak slot's clean power, is not blanked at RATIO 48.
  task automatic run_mixed();
    int unsigned far = 32'd3_000_000 / 4;
    set_glb(0, 0);
    for (int i = 0; i < 2; i++) begin
      int x = 2 * i;
      int y = 2 * i + 1;
      int unsigned m0 = (32'd100_000 + 32'd100_000 * i) / 4;
      int unsigned lo = (m0 << 2) - FeDelay;
      send_commit(x, ctrl_word(1, 0, 8'h70 + x, 1), 0, xrate_word(i ? 255 : 48, 0, 2048));
      send_commit(y, ctrl_word(1, 0, 8'h70 + y, 1), 0, xrate_word(48, 0, 2048));
      hold_power(y, x, 64'd100_000_000, far + 8000 * i);
      set_power(x, 0, 64'd1_000_000, far + 8000 * i + 4000);
      send_interval(y, lo + 150, lo + 405);
      send_window(x, m0, 64, 0);
      expect_result(x, i ? 0 : 1, i ? "mixed, 100 times the power, RATIO 255"
                    : "mixed, 100 times the power, RATIO 48");
    end
    // RATIO 255 needs more than 254 times the power
    hold_power(3, 2, 64'd300_000_000, far + 8000);
    send_window(2, 32'd200_000 / 4, 64, 0);
    expect_result(2, 1, "mixed, 300 times the power, RATIO 255");
    // the weaker station clean at 6.8e6, the stronger holding it out of phase at 3.6e6
    send_commit(4, ctrl_word(1, 0, 8'h74, 1), 0, xrate_word(48, 0, 2048));
    send_commit(5, ctrl_word(1, 0, 8'h75, 1), 0, xrate_word(48, 0, 2048));
    set_power(4, 0, 64'd6_812_500, far + 20_000);
    hold_power(5, 4, 64'd3_600_000, far + 24_000);
    send_interval(4, 32'd300_000 - FeDelay + 150, 32'd300_000 - FeDelay + 405);
    send_window(5, 32'd300_000 / 4, 64, 0);
    expect_result(5, 0, "mixed, stronger window holding the weaker out of phase");
    send_interval(5, 32'd310_000 - FeDelay + 150, 32'd310_000 - FeDelay + 405);
    send_window(4, 32'd310_000 / 4, 64, 0);
    expect_result(4, 0, "mixed, weaker window, stronger below RATIO");
    // cancel limit of a mixed relation: the plain limit, 64 Uy <= RATIO_CANCEL^2 Ux
    set_glb(0, 1);
    for (int i = 0; i < 2; i++) begin
      int x = 6 + 2 * i;
      int y = 7 + 2 * i;
      int unsigned m0 = (32'd400_000 + 32'd100_000 * i) / 4;
      int unsigned lo = (m0 << 2) - FeDelay;
      send_commit(x, ctrl_word(1, 0, 8'h70 + x, 1), 0, xrate_word(48, 1, 2048, i ? 127 : 64));
      send_commit(y, ctrl_word(1, 0, 8'h70 + y, 1), 0, xrate_word(48, 0, 2048));
      hold_power(y, x, 64'd100_000_000, far + 40_000 + 8000 * i);
      set_power(x, 0, 64'd1_000_000, far + 44_000 + 8000 * i);
      send_interval(y, lo + 150, lo + 405);
      send_window(x, m0, 64, 0);
      expect_result(x, i ? 2 : 1, i ? "mixed, plain limit at RATIO_CANCEL 127"
                    : "mixed, plain limit refuses at RATIO_CANCEL 64");
    end
  endtask

  // A token empties the pending set: the overlaps of a group that sends no amplitude, or of a
  // window just ahead of the token, must not reach the held set. The weak slot x has RATIO 255 and
  // the strong slot y of another station about 23 times its power. y's power holds x and its
  // window lies next to x's, so an amplitude of x whose held set names y meets y's power and
  // orders the pair, and the next window of x is blanked. Without y in the held set the relation
  // is not held and x passes at RATIO 255. A start token of y removes the order, and y is
  // measured again holding x. Each step's outcome is checked here as well as by the model, job by
  // job.
  task automatic expect_outcome(int slot, bit blank, string step);
    settled_checked++;
    if (last_decided.blank != blank) begin
      $error("%s: slot %0d %s: blank %0d, want %0d", NAME, slot, step, last_decided.blank, blank);
      errors++;
    end
  endtask

  task automatic run_token_pair(int x, int y, int unsigned base);
    int weak_amp[4] = '{2500, 40, 750, -30};
    int strong_amp[4] = '{12000, -150, 3600, 90};
    int unsigned m0 = base / 4;
    int unsigned lo = (m0 << 2) - FeDelay;
    int unsigned free_m0 = m0 + 500;
    bg_job_t jobs[$];
    send_commit(x, ctrl_word(1, 0, 8'h40 + x, 1), 0, xrate_word(255, 0, 0));
    send_commit(y, ctrl_word(1, 0, 8'h40 + y, 1), 0, xrate_word(48, 0, 0));
    // y measured holding x, its window 160 samples after x's
    send_interval(x, lo + 200, lo + 455);
    send_jobs('{token_job(y, 1)});
    send_window(y, m0 + 40, 64);
    send_amp(y, strong_amp);
    send_amp(x, weak_amp);
    send_interval(y, lo + 100, lo + 355);
    send_interval(y, lo + 9000, lo + 9255);
    // a group whose window passes with y and that sends no amplitude
    jobs = '{token_job(x, 0), window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 0, "first window, y not held");
    // the next group's window is free of y and its amplitude holds nothing
    jobs = '{token_job(x, 0), window_job(x, free_m0, 64)};
    send_jobs(jobs);
    send_amp(x, weak_amp);
    jobs = '{token_job(x, 0), window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 0, "after a group without amplitude");
    // that window passed with y, and its amplitude comes before the next token: y is held
    send_amp(x, weak_amp);
    jobs = '{token_job(x, 0), window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 1, "y held");
    // a blanked group sends no amplitude; a free group's amplitude holds nothing again
    jobs = '{token_job(x, 0), window_job(x, free_m0, 64)};
    send_jobs(jobs);
    send_amp(x, weak_amp);
    // y measured again holding x, without an order
    send_jobs('{token_job(y, 1)});
    send_window(y, m0 + 40, 64);
    send_amp(y, strong_amp);
    // a window right ahead of a token in one burst: the token drops what it added
    jobs = '{token_job(x, 0), window_job(x, m0, 64), token_job(x, 0)};
    send_jobs(jobs);
    send_amp(x, weak_amp);
    jobs = '{window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 0, "window ahead of a token");
    // a window right behind a token in one burst adds to the new set
    jobs = '{token_job(x, 0), window_job(x, free_m0, 64)};
    send_jobs(jobs);
    send_amp(x, weak_amp);
    jobs = '{token_job(x, 0), window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 0, "window behind a token");
    send_amp(x, weak_amp);
    jobs = '{window_job(x, m0, 64)};
    send_jobs(jobs);
    expect_outcome(x, 1, "held from a window behind a token");
  endtask

  task automatic run_token();
    set_glb(0, 0);
    run_token_pair(0, 1, 32'd100_000);
    run_token_pair(9, 4, 32'd300_000);
    run_token_pair(30, 17, 32'hffff_f000);
  endtask

  // The hold cases with codes that flip the sign between the two pulses every group: the weak
  // station is positive in A groups and negative in B groups, the strong one negative in both, and
  // the other pulse enters at rho -0.7, its carrier half a cycle off, so it is in phase in A groups.
  // The weak slot's power with the strong pulse in phase then exceeds the strong slot's power with
  // the weak pulse out of phase, and powers of different relations would invert the order.
  task automatic run_flip();
    int unsigned weak_code = 32'h0001_0000;
    int unsigned strong_code = 32'h0001_0001;
    set_glb(0, 1);
    run_hold_case(0, 1, 48, 0, 0, 0, 0, 10, 32'd100_000, weak_code, strong_code, -70);
    run_hold_case(2, 3, 255, 0, 0, 0, 0, 10, 32'd200_000, weak_code, strong_code, -70);
    run_hold_case(4, 5, 48, 1, 100, 3, 0, 11, 32'd300_000, weak_code, strong_code, -70);
    run_hold_case(6, 7, 48, 1, 0, 0, 2, 10, 32'd400_000, weak_code, strong_code, -70);
    run_hold_case(8, 9, 48, 1, 100, 0, 3, 11, 32'd500_000, weak_code, strong_code, -70);
  endtask

  // A power as the sum of four squares, each part inside the clamp
  function automatic longint isqrt(longint n);
    longint r = longint'($sqrt(real'(n)));
    while (r * r > n) r--;
    while ((r + 1) * (r + 1) <= n) r++;
    return r;
  endfunction

  function automatic void power_parts(longint n, output int parts[4]);
    longint top = 32766;
    longint a0 = (isqrt(n) > top) ? top : isqrt(n);
    for (longint a = a0; a >= 0 && a > a0 - 256; a--) begin
      longint r1 = n - a * a;
      longint b0 = (isqrt(r1) > top) ? top : isqrt(r1);
      if (r1 > 3 * top * top) break;
      for (longint b = b0; b >= 0 && b > b0 - 256; b--) begin
        longint r2 = r1 - b * b;
        longint c0 = (isqrt(r2) > top) ? top : isqrt(r2);
        if (r2 > 2 * top * top) break;
        for (longint c = c0; c >= 0 && c > c0 - 256; c--) begin
          longint r3 = r2 - c * c;
          longint d = isqrt(r3);
          if (r3 > top * top) break;
          if (d * d == r3) begin
            parts = '{int'(a), int'(b), int'(c), int'(d)};
            return;
          end
        end
      end
    end
    $error("%s: no four squares found for %0d", NAME, n);
    errors++;
    parts = '{0, 0, 0, 0};
  endfunction

  task automatic send_power(int slot, longint n);
    int parts[4];
    power_parts(n, parts);
    send_amp(slot, parts);
  endtask

  // Power of slot s measured in a window of the given parity that holds a new pulse of `other`,
  // so that `other` is in that parity's held set. With start the slot is cleared first, so the
  // window passes whatever the powers are.
  task automatic hold_power(int s, int other, longint n, int unsigned at_m0, bit parity = 0,
                            bit start = 1);
    int unsigned lo = (at_m0 << 2) - FeDelay;
    if (start) send_jobs('{token_job(s, 1)});
    send_interval(other, lo + 150, lo + 405);
    send_window(s, at_m0, 64, parity);
    send_power(s, n);
  endtask

  // Outcome of the last window: cancelled when want_cancel and the canceller is built, else
  // blanked, or passed when pass is set
  task automatic expect_result(int slot, int want, string step);
    int seen = last_decided.blank ? 1 : (last_decided.cancel.en ? 2 : 0);
    if (want == 2 && !CancelBuilt) want = 1;
    settled_checked++;
    if (seen != want) begin
      $error("%s: slot %0d %s: outcome %0d, want %0d (0 pass, 1 blank, 2 cancel)", NAME, slot, step,
             seen, want);
      errors++;
    end
  endtask

  // One event of a held pair at a fresh place: both slots start, x's window overlaps y's interval
  // and y's window, 80 samples later, overlaps x's, so both pass, x measures rs and y measures rp,
  // which orders the pair. The next window of x is cancelled (held, no
  // cancelled power yet), its beat sets V = v, and x takes RATIO_CANCEL limit. Without held, y is
  // measured clean and x's first window lies apart, so the relation is clean.
  task automatic limit_setup(int x, int y, int unsigned base, int ratio, int limit, longint rs,
                             longint rp, longint v, bit held);
    int unsigned m0 = base / 4;
    int unsigned lo = (m0 << 2) - FeDelay;
    send_commit(x, ctrl_word(1, 0, 8'h50 + x, 1), 0, xrate_word(ratio, 1, 2048, 127));
    send_commit(y, ctrl_word(1, 0, 8'h50 + y, 1), 0, xrate_word(48, 0, 2048));
    send_jobs('{token_job(x, 1), token_job(y, 1)});
    send_interval(y, lo + 150, lo + 405);
    if (held) begin
      send_interval(x, lo + 230, lo + 485);
      send_window(x, m0, 64);
      expect_result(x, 0, "first window, no measured power");
      send_power(x, rs);
      send_window(y, m0 + 20, 64);
      send_power(y, rp);
    end else begin
      send_power(y, rp);
      send_window(x, m0 + 4000, 64);
      expect_result(x, 0, "first window, no measured power");
      send_power(x, rs);
    end
    send_jobs('{token_job(x, 0)});
    send_window(x, m0, 64);
    expect_result(x, 2, held ? "setup cancel, held without a cancelled power"
                  : "setup cancel on the plain limit");
    // a blanked group sends no amplitude
    if (CancelBuilt) send_power(x, v);
    send_jobs('{token_job(x, 0)});
    send_commit(x, ctrl_word(1, 0, 8'h50 + x, 1), 0, xrate_word(ratio, 1, 2048, limit));
  endtask

  // Largest source power within the held limit
  function automatic longint held_bound(longint v, int limit);
    return (longint'(limit) * longint'(limit) * v) / 49;
  endfunction

  task automatic run_limit();
    longint bound;
    int unsigned m0;
    int unsigned lo;
    set_glb(0, 1);
    // RATIO_CANCEL 8: 49 Uy = 64 V exactly at Uy = 6.4e8 and V = 4.9e8, far above Ux = 1e8
    limit_setup(1, 2, 32'd100_000, 16, 8, 64'd100_000_000, 64'd640_000_000, 64'd490_000_000, 1);
    send_window(1, 32'd100_000 / 4, 64);
    expect_result(1, 2, "held limit at its boundary");
    limit_setup(1, 2, 32'd140_000, 16, 8, 64'd100_000_000, 64'd640_000_001, 64'd490_000_000, 1);
    send_window(1, 32'd140_000 / 4, 64);
    expect_result(1, 1, "held limit one step beyond");
    send_jobs('{token_job(1, 0)});
    send_window(1, 32'd140_000 / 4, 64, 0, 32'd16);
    expect_result(1, 2, "held limit one step beyond, in a re-measure group");
    // RATIO_CANCEL 127 with powers near 2^32: the largest source power within, and one above
    bound = held_bound(64'd12_760_000, 127);
    limit_setup(3, 4, 32'd200_000, 16, 127, 64'd1_000_000, bound, 64'd12_760_000, 1);
    send_window(3, 32'd200_000 / 4, 64);
    expect_result(3, 2, "held limit at 127, largest power within");
    limit_setup(3, 4, 32'd240_000, 16, 127, 64'd1_000_000, bound + 1, 64'd12_760_000, 1);
    send_window(3, 32'd240_000 / 4, 64);
    expect_result(3, 1, "held limit at 127, one above");
    // Equal powers give no louder slot; a later event with a third slot z in x's held set names
    // y the louder. The held limit then weighs y against x's cancelled power alone: V = 1 refuses
    // whatever the order of the equal event was.
    m0 = 32'd300_000 / 4;
    lo = (m0 << 2) - FeDelay;
    send_commit(5, ctrl_word(1, 0, 8'h55, 1), 0, xrate_word(8, 1, 2048, 127));
    send_commit(6, ctrl_word(1, 0, 8'h56, 1), 0, xrate_word(48, 0, 2048));
    send_commit(16, ctrl_word(1, 0, 8'h66, 1), 0, xrate_word(48, 0, 2048));
    send_jobs('{token_job(5, 1), token_job(6, 1), token_job(16, 1)});
    send_interval(6, lo + 150, lo + 405);
    send_interval(5, lo + 230, lo + 485);
    send_window(5, m0, 64);
    send_power(5, 64'd80_000_000);
    send_window(6, m0 + 20, 64);
    send_power(6, 64'd80_000_000);
    m0 += 2000;
    lo += 8000;
    send_interval(6, lo + 150, lo + 405);
    send_interval(16, lo + 100, lo + 355);
    send_interval(5, lo + 230, lo + 485);
    send_jobs('{token_job(5, 0), token_job(6, 0)});
    send_window(5, m0, 64);
    expect_result(5, 0, "equal powers, z unmeasured");
    send_power(5, 64'd80_000_000);
    send_window(6, m0 + 20, 64);
    expect_result(6, 0, "equal powers");
    send_power(6, 64'd160_000_000);
    send_jobs('{token_job(5, 0)});
    send_window(5, m0, 64);
    expect_result(5, 2, "y louder, no cancelled power");
    if (CancelBuilt) send_power(5, 64'd1);
    send_jobs('{token_job(5, 0)});
    send_commit(5, ctrl_word(1, 0, 8'h55, 1), 0, xrate_word(8, 1, 2048, 8));
    send_window(5, m0, 64);
    expect_result(5, 1, "held limit on a cancelled power of 1 refuses");
    // A held relation whose source is not the one S names is within the limit: z is held and
    // quieter while x is cancelled against y, and S names y. Then z is measured again louder, in
    // an event of a parity 1 window of x apart from y, and y holds x without an order.
    m0 = 32'd400_000 / 4;
    lo = (m0 << 2) - FeDelay;
    send_commit(7, ctrl_word(1, 0, 8'h57, 1), 0, xrate_word(16, 1, 2048, 127));
    send_commit(8, ctrl_word(1, 0, 8'h58, 1), 0, xrate_word(48, 0, 2048));
    send_commit(9, ctrl_word(1, 0, 8'h59, 1), 0, xrate_word(48, 0, 2048));
    send_jobs('{token_job(7, 1)});
    send_interval(8, lo + 150, lo + 405);
    hold_power(8, 7, 64'd200_000_000, m0 + 20);
    send_interval(9, lo + 100, lo + 355);
    hold_power(9, 7, 64'd50_000_000, m0 + 25);
    send_window(7, m0, 64);
    expect_result(7, 0, "first window, no measured power");
    send_power(7, 64'd100_000_000);
    send_jobs('{token_job(7, 0)});
    send_window(7, m0, 64);
    expect_result(7, 2, "cancel against y, z held and quieter");
    if (CancelBuilt) send_power(7, 64'd225_000_000);
    send_jobs('{token_job(7, 0)});
    send_commit(7, ctrl_word(1, 0, 8'h57, 1), 0, xrate_word(16, 1, 2048, 8));
    send_interval(9, lo + 12_100, lo + 12_355);
    hold_power(9, 7, 64'd400_000_000, m0 + 3025);
    send_jobs('{token_job(7, 0)});
    send_window(7, m0 + 3000, 64, 1);
    expect_result(7, 0, "parity 1 window with z, held without an order");
    send_power(7, 64'd100_000_000);
    hold_power(8, 7, 64'd50_000_000, m0 + 20);
    send_jobs('{token_job(7, 0)});
    send_window(7, m0, 64);
    expect_result(7, 2, "z not the cancel source: held relation within");
    // The plain limit in a clean relation
    limit_setup(10, 11, 32'd500_000, 16, 8, 64'd100_000_000, 64'd400_000_000, 64'd225_000_000,
                0);
    send_window(10, 32'd500_000 / 4, 64);
    expect_result(10, 1, "clean relation: plain limit refuses");
    // The hold pair at RATIO_CANCEL 50. Both cases weigh x's parity 0 cancelled power V, about
    // 0.60^2 of x's own power (2.47e6), against y's power through r1 or r2. x enabled at group 3
    // meets y's power with the weak pulse in phase (2.01e8): 49 Uy = 9.9e9 is above 2500 V =
    // 6.2e9, so x is cancelled in groups 4 and 5 without V and blanked from group 6. Started
    // together with the codes of the flip, y's parity 0 power holds the weak pulse out of phase
    // (1.185e8): 49 Uy = 5.8e9 is within, so x is cancelled in every group after the first.
    run_hold_case(12, 13, 48, 1, 50, 3, 0, 12, 32'd600_000, 0, 0, 63, 60, 2500, 12000, 0, -1, -1,
                  0, -1, 0, 6, 12);
    run_hold_case(14, 15, 48, 1, 50, 0, 0, 12, 32'd700_000, 32'h0001_0000, 32'h0001_0001);
  endtask

  // Powers of slot s in either parity, through a window of that parity that overlaps nothing
  task automatic set_power(int s, int parity, longint n, int unsigned free_m0);
    send_window(s, free_m0, 64, parity);
    send_power(s, n);
  endtask

  // The parity kept with each interval and the latest overlapping interval of the source
  task automatic run_parity();
    int x = 1;
    int y = 2;
    int unsigned m0 = 32'd100_000 / 4;
    int unsigned lo = (m0 << 2) - FeDelay;
    int unsigned far = 32'd3_000_000;
    int parts[4];
    set_glb(0, 0);
    send_commit(x, ctrl_word(1, 0, 8'h61, 1), 0, xrate_word(16, 0, 2048));
    send_commit(y, ctrl_word(1, 0, 8'h62, 1), 0, xrate_word(16, 0, 2048));
    // y strong in parity 0 and weak in parity 1, x between them, above y's parity 0 in parity 1
    set_power(y, 1, 64'd100_000, far / 4);
    set_power(y, 0, 64'd4_000_000, far / 4);
    set_power(x, 0, 64'd1_000_000, far / 4 + 1000);
    set_power(x, 1, 64'd10_000_000, far / 4 + 1000);
    // one pulse a group: the intervals of y alternate parity 0, 1, 0, 1
    send_interval(y, lo + 150, lo + 405);
    send_window(x, m0, 64, 0);
    expect_result(x, 1, "latest overlapping pulse of parity 0");
    send_interval(y, lo + 100, lo + 355);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "latest overlapping pulse of parity 1");
    send_interval(y, lo + 9000, lo + 9255);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "a newer pulse that does not overlap");
    send_interval(y, lo + 120, lo + 375);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "latest overlapping pulse of parity 1 again");
    send_interval(y, lo + 130, lo + 385);
    send_window(x, m0, 64, 0);
    expect_result(x, 1, "latest of three overlapping pulses of parity 0");
    // a restart sets the count back to parity 0, and the kept intervals keep theirs
    send_interval(y, lo + 140, lo + 395);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "parity 1 before the restart");
    send_commit(y, ctrl_word(1, 1, 8'h62, 3), 0, xrate_word(16, 0, 2048));
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "kept parity after the restart");
    // three pulses a group: parities 0, 0, 0, then 1
    for (int k = 0; k < 4; k++) begin
      send_interval(y, lo + 110 + k, lo + 365 + k);
      send_window(x, m0, 64, 0);
      expect_result(x, (k < 3) ? 1 : 0, "three pulses a group");
    end
    // r2: the window's parity pair fails, the other pair holds
    send_commit(3, ctrl_word(1, 0, 8'h63, 1), 0, xrate_word(16, 0, 2048));
    send_commit(4, ctrl_word(1, 0, 8'h64, 1), 0, xrate_word(16, 0, 2048));
    set_power(3, 0, 64'd50_000_000, far / 4 + 2000);
    set_power(3, 1, 64'd1_000_000, far / 4 + 2000);
    set_power(4, 0, 64'd2_000_000, far / 4 + 3000);
    set_power(4, 1, 64'd2_000_000, far / 4 + 3000);
    send_interval(4, lo + 20_150, lo + 20_405);
    send_window(3, m0 + 5000, 64, 0);
    expect_result(3, 1, "relation r2");
    // r3: x measured in parity 1 only and y in parity 0 only
    send_commit(5, ctrl_word(1, 0, 8'h65, 1), 0, xrate_word(16, 0, 2048));
    send_commit(6, ctrl_word(1, 0, 8'h66, 1), 0, xrate_word(16, 0, 2048));
    set_power(5, 1, 64'd1_000_000, far / 4 + 4000);
    send_power(6, 64'd2_000_000);
    send_interval(6, lo + 40_150, lo + 40_405);
    send_window(5, m0 + 10_000, 64, 0);
    expect_result(5, 1, "relation r3");
    // a clean relation takes the source's latest amplitude, whatever the pulse's parity
    set_glb(0, 1);
    send_commit(7, ctrl_word(1, 0, 8'h67, 1), 0, xrate_word(16, 1, 2048));
    send_commit(8, ctrl_word(1, 0, 8'h68, 1), 0, xrate_word(16, 0, 2048));
    set_power(7, 0, 64'd1_000_000, far / 4 + 5000);
    parts = '{3000, -2000, 1500, 700};
    send_amp(8, parts);
    send_interval(8, lo + 60_000 + 9000, lo + 60_000 + 9255);
    send_interval(8, lo + 60_150, lo + 60_405);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "clean relation, latest amplitude of parity 0");
    send_window(8, far / 4 + 6000, 64, 1);
    parts = '{-2500, 1800, -900, 400};
    send_amp(8, parts);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "clean relation, latest amplitude of parity 1");
    send_window(8, far / 4 + 6000, 64, 0);
    parts = '{2800, -1500, 1200, 600};
    send_amp(8, parts);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "clean relation, latest amplitude against a pulse of parity 1");
    // a held relation takes the amplitude of the pulse's parity, or the other parity's while that
    // one has none; the source's windows lie next to x's, so the two amplitudes order the pair
    send_jobs('{token_job(7, 1)});
    hold_power(8, 7, 64'd13_000_000, m0 + 15_040);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 0, "first window, no measured power");
    send_power(7, 64'd1_000_000);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "held relation, parity 0 amplitude for a pulse of parity 1");
    hold_power(8, 7, 64'd9_000_000, m0 + 15_040, 1, 0);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "held relation, amplitude of the pulse's parity");
    hold_power(8, 7, 64'd11_000_000, m0 + 15_040, 0, 0);
    send_window(7, m0 + 15_000, 64, 0);
    expect_result(7, 2, "held relation, the pulse's parity rather than the latest");
  endtask

  // Drive a burst back to back with an amplitude beat of slot `slot` accepted `k` cycles after the
  // handshake of jobs[anchor]. The model takes the beat after the first `ahead` jobs of the burst, the
  // order that the decision timing gives for that cycle.
  task automatic burst_with_beat(bg_job_t jobs[$], int anchor, int k, int slot, longint power,
                                 int ahead);
    int parts[4];
    int e_re;
    int e_im;
    int last = anchor + k;
    draw_e(e_re, e_im);
    power_parts(power, parts);
    foreach (jobs[i]) begin
      if (i == ahead) model_amp(slot, parts, e_re, e_im);
      last_decided = model_job(jobs[i]);
      expected.push_back(last_decided);
    end
    if (ahead >= jobs.size()) model_amp(slot, parts, e_re, e_im);
    if (jobs.size() > last) last = jobs.size() - 1;
    for (int n = 0; n <= last; n++) begin
      job_in_valid = (n < jobs.size());
      if (n < jobs.size()) job_in = jobs[n];
      amp_valid = (n == anchor + k);
      amp.slot = BG_SLOT_W'(slot);
      amp.amp0.re = 16'(parts[0]);
      amp.amp0.im = 16'(parts[1]);
      amp.amp1.re = 16'(parts[2]);
      amp.amp1.im = 16'(parts[3]);
      amp.amp2.re = 16'(e_re);
      amp.amp2.im = 16'(e_im);
      @(posedge clk);
      if ((job_in_valid && !job_in_ready) || (amp_valid && !amp_ready)) begin
        $error("%s: burst held back in cycle %0d", NAME, n);
        errors++;
      end
      @(negedge clk);
    end
    job_in_valid = 0;
    amp_valid = 0;
    idle(12);
  endtask

  // Beats against tokens and a window's pending update, each judged by a later window of x
  task automatic run_pending();
    int x = 1;
    int y = 2;
    int unsigned m0 = 32'd100_000 / 4;
    int unsigned lo = (m0 << 2) - FeDelay;
    longint weak_power = 64'd6_000_000;
    set_glb(0, 0);
    send_commit(x, ctrl_word(1, 0, 8'h71, 1), 0, xrate_word(255, 0, 2048));
    send_commit(y, ctrl_word(1, 0, 8'h72, 1), 0, xrate_word(48, 0, 2048));
    hold_power(y, x, 64'd140_000_000, m0 + 40);
    // intervals far from x's windows for the gate stream, then the one that x's windows overlap
    for (int k = 1; k <= 4; k++) send_interval(y, lo - 10_000 * k, lo - 10_000 * k + 255);
    send_interval(y, lo + 150, lo + 405);
    // plain token: a beat six or seven cycles after it takes the pending set, eight does not
    for (int k = 6; k <= 8; k++) begin
      send_jobs('{token_job(x, 1)});
      send_window(x, m0, 64, 0);
      burst_with_beat('{token_job(x, 0)}, 0, k, x, weak_power, (k <= 7) ? 0 : 1);
      send_window(x, m0, 64, 0);
      expect_result(x, (k <= 7) ? 1 : 0, $sformatf("beat %0d cycles after a plain token", k));
    end
    // start token at RATIO 16 against a clean y: a beat six cycles after it is cleared, seven or
    // eight are kept
    send_power(y, 64'd140_000_000);
    send_commit(x, ctrl_word(1, 0, 8'h71, 1), 0, xrate_word(16, 0, 2048));
    for (int k = 6; k <= 8; k++) begin
      burst_with_beat('{token_job(x, 1)}, 0, k, x, weak_power, (k <= 6) ? 0 : 1);
      send_window(x, m0, 64, 0);
      expect_result(x, (k <= 6) ? 0 : 1, $sformatf("beat %0d cycles after a start token", k));
    end
    // a window's pending update: a beat eight cycles after the window takes its slots and parity
    hold_power(y, x, 64'd140_000_000, m0 + 40);
    send_commit(x, ctrl_word(1, 0, 8'h71, 1), 0, xrate_word(255, 0, 2048));
    for (int k = 7; k <= 8; k++) begin
      send_jobs('{token_job(x, 1)});
      burst_with_beat('{window_job(x, m0, 64, 1)}, 0, k, x, weak_power, (k <= 7) ? 0 : 1);
      send_jobs('{token_job(x, 0)});
      send_window(x, m0, 64, 1);
      expect_result(x, (k <= 7) ? 0 : 1, $sformatf("beat %0d cycles after a window", k));
    end
    // window, token and beat in one cycle: ahead of a plain token, behind a start token
    for (int start = 0; start <= 1; start++) begin
      send_jobs('{token_job(x, 1)});
      burst_with_beat('{window_job(x, m0, 64, 1), token_job(x, start)}, 1, 7, x, weak_power,
                      start ? 2 : 1);
      send_window(x, m0, 64, 1);
      expect_result(x, start ? 0 : 1, start ? "window, start token and beat together"
                    : "window, token and beat together");
    end
    // the pending parity outlives a token: x strong in parity 0, a parity 1 window, a token, then
    // the beat lands in parity 1 (y clean)
    send_power(y, 64'd140_000_000);
    send_commit(x, ctrl_word(1, 0, 8'h71, 1), 0, xrate_word(16, 0, 2048));
    send_jobs('{token_job(x, 1)});
    send_window(x, m0 + 4000, 64, 0);
    send_power(x, 64'd400_000_000);
    send_window(x, m0, 64, 1);
    expect_result(x, 0, "parity 1 window against x's parity 0 power");
    send_jobs('{token_job(x, 0)});
    send_power(x, weak_power);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "beat after a token kept the window's parity");
    // a token between a cancelled window and its beat: the beat is a measured power of 6e6 with
    // nothing held, which removes the pair's order, and y at 23 times is below RATIO 255, so the
    // window passes. Had the beat been taken as the cancelled power, the order would stay and the
    // held limit would refuse (49 Uy = 6.9e9 above 1024 V = 6.1e9), so the window would be blanked.
    hold_power(y, x, 64'd140_000_000, m0 + 40);
    set_glb(0, 1);
    send_commit(x, ctrl_word(1, 0, 8'h71, 1), 0, xrate_word(255, 1, 2048, 32));
    send_jobs('{token_job(x, 1)});
    send_window(x, m0, 64, 0);
    send_power(x, 64'd50_000_000);
    send_jobs('{token_job(x, 0)});
    send_window(x, m0, 64, 0);
    expect_result(x, 2, "held pair cancelled");
    send_jobs('{token_job(x, 0)});
    send_power(x, weak_power);
    send_window(x, m0, 64, 0);
    expect_result(x, 0, "token emptied the cancel flag");
  endtask

  // Ratio and guard boundaries, one window at a time
  task automatic run_ratio();
    int parts [4];
    int x = 1;
    int y = 2;
    set_glb(0, 0);
    send_commit(x, ctrl_word(1, 0, 1, 4), 0, xrate_word(16, 0, 0));
    send_commit(y, ctrl_word(1, 0, 2, 4), 0, xrate_word(16, 0, 0));
    // P(x) = 256 with ratio 1.0: P(y) = 256 ties and does not blank, 257 blanks
    parts = '{16, 0, 0, 0};
    send_amp(x, parts);
    send_interval(y, 4000, 4255);
    parts = '{0, 0, 16, 0};
    send_amp(y, parts);
    send_window(x, 1000, 64);
    parts = '{0, 0, 16, 1};
    send_amp(y, parts);
    send_window(x, 1000, 64);
    // ratio 0 blanks any measured station, ratio 255 needs more than 254 times the power
    send_commit(x, ctrl_word(1, 0, 1, 4), 0, xrate_word(0, 0, 0));
    parts = '{0, 0, 0, 1};
    send_amp(y, parts);
    send_window(x, 1000, 64);
    send_commit(x, ctrl_word(1, 0, 1, 4), 0, xrate_word(255, 0, 0));
    parts = '{255, 0, 0, 0};
    send_amp(y, parts);
    send_window(x, 1000, 64);
    parts = '{255, 1, 0, 0};
    send_amp(y, parts);
    send_window(x, 1000, 64);
    // span edges with guard 0 and 20, and a 16-tap window
    for (int guard = 0; guard <= 20; guard += 20) begin
      set_glb(guard, 0);
      for (int delta = -2; delta <= 2; delta++) begin
        int unsigned lo = (1000 << 2) - FeDelay - guard;
        int unsigned hi16 = ((1000 + 14 + 16) << 2) + 3 - FeDelay + guard;
        send_interval(y, lo + 200, lo - 1 + delta);
        send_interval(y, lo + 9000, lo + 9100);
        send_window(x, 1000, 64);
        send_interval(y, hi16 + delta, hi16 + 300);
        send_interval(y, lo + 9000, lo + 9100);
        send_window(x, 1000, 16);
        send_window(x, 1000, 0);
        send_window(x, 1000, 100);
      end
    end
    // random ratios and powers
    for (int i = 0; i < 300; i++) begin
      send_commit(x, ctrl_word(1, 0, 1, 4), 0, xrate_word($urandom_range(255), 0, 0));
      for (int k = 0; k < 4; k++) parts[k] = $urandom_range(2000) - 1000;
      send_amp(x, parts);
      for (int k = 0; k < 4; k++) parts[k] = ($urandom_range(2000) - 1000) * $urandom_range(20);
      send_amp(y, parts);
      send_interval(y, 4000 + $urandom_range(400), 4300 + $urandom_range(200));
      send_window(x, 1000, $urandom_range(64));
    end
    // equality through r2: the window's own pair fails, the powers of the other parities tie
    set_glb(0, 0);
    send_commit(5, ctrl_word(1, 0, 5, 1), 0, xrate_word(16, 0, 0));
    send_commit(6, ctrl_word(1, 0, 6, 1), 0, xrate_word(16, 0, 0));
    set_power(5, 0, 64'd1_000_000, 32'd500_000);
    set_power(5, 1, 64'd256, 32'd500_000);
    set_power(6, 0, 64'd1, 32'd510_000);
    set_power(6, 1, 64'd256, 32'd510_000);
    send_interval(6, 32'd400_000, 32'd400_255);
    send_window(5, 32'd100_000, 64, 0);
    set_power(6, 1, 64'd257, 32'd510_000);
    send_window(5, 32'd100_000, 64, 0);
    // equality through r3: x measured in parity 1 only, y in parity 0 only
    send_commit(7, ctrl_word(1, 0, 7, 1), 0, xrate_word(16, 0, 0));
    send_commit(8, ctrl_word(1, 0, 8, 1), 0, xrate_word(16, 0, 0));
    set_power(7, 1, 64'd256, 32'd520_000);
    send_power(8, 64'd256);
    send_interval(8, 32'd600_000, 32'd600_255);
    send_window(7, 32'd150_000, 64, 0);
    send_power(8, 64'd257);
    send_window(7, 32'd150_000, 64, 0);
  endtask

  // Second interferer, both pulses of one station, single source cancelled
  task automatic run_second();
    int parts[4];
    set_glb(4, 1);
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(16, 1, 2000));
    send_commit(2, ctrl_word(1, 0, 2, 2), 32'h0002_0001, xrate_word(16, 1, 3000));
    send_commit(3, ctrl_word(1, 0, 3, 2), 0, xrate_word(16, 1, 1500));
    parts = '{100, 0, 0, 0};
    send_amp(1, parts);
    parts = '{3000, -2000, 1000, 500};
    send_amp(2, parts);
    parts = '{-2500, 700, 0, -900};
    send_amp(3, parts);
    // one interferer: cancelled
    send_interval(2, 4100, 4355);
    send_window(1, 1000, 64);
    // a second station overlapping: blanked
    send_interval(3, 4200, 4455);
    send_window(1, 1000, 64);
    // the second station weaker than the ratio allows: cancelled again
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(100, 1, 2000));
    parts = '{300, 0, 0, 0};
    send_amp(1, parts);
    parts = '{100, 0, 0, 0};
    send_amp(3, parts);
    send_window(1, 1000, 64);
    // both pulses of slot 2 inside a wide guard: blanked
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(16, 1, 2000));
    parts = '{100, 0, 0, 0};
    send_amp(1, parts);
    send_interval(2, 4400, 4655);
    set_glb(200, 1);
    send_window(1, 1000, 64);
    // cancel not allowed on the window's slot: blanked
    set_glb(4, 1);
    send_interval(2, 9000, 9255);
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(16, 0, 2000));
    send_window(1, 1100, 64);
    // cancel enable off: blanked
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(16, 1, 2000));
    set_glb(4, 0);
    send_window(1, 1100, 64);
    set_glb(4, 1);
    send_window(1, 1100, 64);
    // cancel limit 2.0: a source exactly four times the power cancels, one above it blanks
    send_commit(1, ctrl_word(1, 0, 1, 2), 0, xrate_word(16, 1, 2000, 16));
    parts = '{100, 0, 0, 0};
    send_amp(1, parts);
    send_amp(3, parts);
    parts = '{200, 0, 0, 0};
    send_amp(2, parts);
    send_interval(2, 4800, 5055);
    send_window(1, 1200, 64);
    parts = '{200, 1, 0, 0};
    send_amp(2, parts);
    send_window(1, 1200, 64);
  endtask

  // Same station id never blanks, a lost window and tokens pass unchanged
  task automatic run_same_id();
    int parts[4];
    bg_job_t jobs[$];
    set_glb(16, 1);
    send_commit(4, ctrl_word(1, 0, 9, 8), 0, xrate_word(0, 1, 100));
    send_commit(5, ctrl_word(1, 0, 9, 1), 0, xrate_word(0, 1, 100));
    parts = '{1, 0, 0, 0};
    send_amp(4, parts);
    parts = '{30000, 30000, 30000, 30000};
    send_amp(5, parts);
    for (int i = 0; i < 20; i++) begin
      send_interval(5, 4000 + 10 * i, 4255 + 10 * i);
      send_window(4, 1000 + i, $urandom_range(64));
    end
    // the same pair with different ids blanks or cancels
    send_commit(5, ctrl_word(1, 0, 10, 1), 0, xrate_word(0, 1, 100));
    send_window(4, 1000, 64);
    jobs.push_back(window_job(4, 1000, 64));
    jobs[0].lost = 1;
    jobs.push_back(token_job(4, 0));
    jobs.push_back(token_job(5, 0));
    send_jobs(jobs);
  endtask

  // Source slot disabled after its pulse was predicted, then enabled again
  task automatic run_disable();
    int parts[4];
    set_glb(8, 1);
    send_commit(1, ctrl_word(1, 0, 1, 8), 0, xrate_word(32, 1, 500));
    send_commit(2, ctrl_word(1, 0, 2, 8), 32'hff00_00ff, xrate_word(32, 1, 700));
    parts = '{200, 0, 0, 0};
    send_amp(1, parts);
    parts = '{4000, 100, -300, 2000};
    send_amp(2, parts);
    // mid-group: pulses 0 to 3 predicted, then the source is disabled
    for (int p = 0; p < 4; p++) send_interval(2, 4000 + 1000 * p, 4255 + 1000 * p);
    send_window(1, 1000 + 250 * 3, 64);
    send_commit(2, ctrl_word(0, 0, 2, 8), 32'hff00_00ff, xrate_word(32, 1, 700));
    send_window(1, 1000 + 250 * 3, 64);
    send_window(1, 1000 + 250 * 2, 64);
    // enabled again with a new start: the old intervals still only blank, new ones cancel
    send_commit(2, ctrl_word(1, 0, 2, 8), 32'h0f0f_f0f0, xrate_word(32, 1, 700));
    send_window(1, 1000 + 250 * 3, 64);
    send_interval(2, 40000, 40255);
    send_window(1, 9750, 64);
    // a restart of an enabled slot restarts the pulse count
    send_interval(2, 41000, 41255);
    send_commit(2, ctrl_word(1, 1, 2, 3), 32'h0005_0002, xrate_word(32, 1, 700));
    for (int p = 0; p < 7; p++) begin
      send_interval(2, 50000 + 1000 * p, 50255 + 1000 * p);
      send_window(1, 12250 + 250 * p, 64);
    end
    // start token of the source clears its amplitude: no interferer until it measures again
    begin
      bg_job_t jobs[$];
      jobs.push_back(token_job(2, 1));
      jobs.push_back(window_job(1, 12250 + 250 * 6, 64));
      send_jobs(jobs);
    end
    send_amp(2, parts);
    send_window(1, 12250 + 250 * 6, 64);
  endtask

  // Two beats in consecutive cycles, first s1 then s2
  task automatic send_amp_pair(int s1, int p1[4], int s2, int p2[4]);
    int e_re[2];
    int e_im[2];
    int slot[2] = '{s1, s2};
    draw_e(e_re[0], e_im[0]);
    draw_e(e_re[1], e_im[1]);
    for (int b = 0; b < 2; b++) begin
      int parts[4];
      if (b == 0) parts = p1;
      else parts = p2;
      amp_valid = 1;
      amp.slot = BG_SLOT_W'(slot[b]);
      amp.amp0.re = 16'(parts[0]);
      amp.amp0.im = 16'(parts[1]);
      amp.amp1.re = 16'(parts[2]);
      amp.amp1.im = 16'(parts[3]);
      amp.amp2.re = 16'(e_re[b]);
      amp.amp2.im = 16'(e_im[b]);
      @(posedge clk);
      if (!amp_ready) begin
        $error("%s: back-to-back beat %0d held back", NAME, b);
        errors++;
        while (!amp_ready) @(posedge clk);
      end
      model_amp(slot[b], parts, e_re[b], e_im[b]);
      @(negedge clk);
    end
    amp_valid = 0;
    idle(3);
  endtask

  // A beat with the E channel's parts given
  task automatic send_amp_e(int slot, int parts[4], int e_re, int e_im);
    amp_valid = 1;
    amp.slot = BG_SLOT_W'(slot);
    amp.amp0.re = 16'(parts[0]);
    amp.amp0.im = 16'(parts[1]);
    amp.amp1.re = 16'(parts[2]);
    amp.amp1.im = 16'(parts[3]);
    amp.amp2.re = 16'(e_re);
    amp.amp2.im = 16'(e_im);
    @(posedge clk);
    while (!amp_ready) @(posedge clk);
    @(negedge clk);
    amp_valid = 0;
    model_amp(slot, parts, e_re, e_im);
    idle(3);
  endtask

  function automatic int outcome_of(bg_job_t job);
    return job.blank ? 1 : (job.cancel.en ? 2 : 0);
  endfunction

  task automatic expect_seen(int slot, int seen, int want, string step);
    if (want == 2 && !CancelBuilt) want = 1;
    settled_checked++;
    if (seen != want) begin
      $error("%s: slot %0d %s: outcome %0d, want %0d (0 pass, 1 blank, 2 cancel)", NAME, slot, step,
             seen, want);
      errors++;
    end
  endtask

  // One event of slots x and y at m0 with a token of each ahead of it: x's window overlaps a new
  // interval of y, y's window 80 samples later overlaps a new interval of x, and the outcomes are
  // checked against want_x and want_y (-1 not checked). The slots whose windows were not blanked
  // then send the given amplitudes, y first with y_first, back to back with together.
  task automatic pair_event(int x, int y, int unsigned m0, int parts_x[4], int parts_y[4],
                            int want_x, int want_y, string step, bit y_first = 0,
                            bit together = 0, bit send_x = 1, bit send_y = 1);
    int unsigned lo = (m0 << 2) - FeDelay;
    int out_x;
    int out_y;
    send_jobs('{token_job(x, 0), token_job(y, 0)});
    send_interval(y, lo + 150, lo + 405);
    send_interval(x, lo + 230, lo + 485);
    send_window(x, m0, 64);
    out_x = outcome_of(last_decided);
    send_window(y, m0 + 20, 64);
    out_y = outcome_of(last_decided);
    if (want_x >= 0) expect_seen(x, out_x, want_x, step);
    if (want_y >= 0) expect_seen(y, out_y, want_y, step);
    send_x = send_x && out_x != 1;
    send_y = send_y && out_y != 1;
    if (send_x && send_y && together) begin
      if (y_first) send_amp_pair(y, parts_y, x, parts_x);
      else send_amp_pair(x, parts_x, y, parts_y);
    end else if (y_first) begin
      if (send_y) send_amp(y, parts_y);
      if (send_x) send_amp(x, parts_x);
    end else begin
      if (send_x) send_amp(x, parts_x);
      if (send_y) send_amp(y, parts_y);
    end
  endtask

  // Orders of a pair: formed by the second amplitude of an event in either order, back to back,
  // neither louder for equal powers, a clamped beat the louder, never from a power of age 2 or a
  // span apart, and removed by a start token
  task automatic run_order();
    int quiet[4] = '{2500, 40, 750, -30};
    int loud[4] = '{12000, -150, 3600, 90};
    int at_top[4] = '{32767, 0, 0, 0};
    int at_bottom[4] = '{-32767, 100, 0, 0};
    int big[4] = '{30000, 20000, 10000, 0};
    int a = 0;
    int b = 1;
    int unsigned m0 = 32'd100_000 / 4;
    int unsigned lo;
    set_glb(0, 0);
    send_commit(a, ctrl_word(1, 0, 8'h20, 1), 0, xrate_word(255, 0, 2048));
    send_commit(b, ctrl_word(1, 0, 8'h21, 1), 0, xrate_word(255, 0, 2048));
    // back to back, a first, then b first
    for (int i = 0; i < 2; i++) begin
      send_jobs('{token_job(a, 1), token_job(b, 1)});
      pair_event(a, b, m0, quiet, loud, 0, 0, "first event", i, 1);
      m0 += 2000;
      pair_event(a, b, m0, quiet, loud, 1, 0, i ? "ordered, b's beat first" : "ordered, a's beat first");
      m0 += 2000;
      pair_event(a, b, m0, quiet, loud, 1, 0, "order kept while a is blanked");
      m0 += 2000;
    end
    // equal powers name neither, even at RATIO 0
    send_commit(a, ctrl_word(1, 0, 8'h20, 1), 0, xrate_word(0, 0, 2048));
    send_commit(b, ctrl_word(1, 0, 8'h21, 1), 0, xrate_word(0, 0, 2048));
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    pair_event(a, b, m0, loud, loud, 0, 0, "first event, equal powers", 0, 1);
    m0 += 2000;
    pair_event(a, b, m0, loud, loud, 0, 0, "equal powers, neither louder");
    m0 += 2000;
    send_commit(a, ctrl_word(1, 0, 8'h20, 1), 0, xrate_word(255, 0, 2048));
    send_commit(b, ctrl_word(1, 0, 8'h21, 1), 0, xrate_word(255, 0, 2048));
    // a clamped beat is the louder whatever the powers; two clamped beats go by power
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    pair_event(a, b, m0, at_top, big, 0, 0, "first event, a clamped", 1, 1);
    m0 += 2000;
    pair_event(a, b, m0, at_top, big, 0, 1, "a clamped, b louder in power");
    m0 += 2000;
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    pair_event(a, b, m0, at_top, at_bottom, 0, 0, "first event, both clamped", 0, 1);
    m0 += 2000;
    pair_event(a, b, m0, at_top, at_bottom, 1, 0, "both clamped, b above in power");
    m0 += 2000;
    // a power of age 2 never meets, one of age 1 does
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    pair_event(a, b, m0, quiet, loud, 0, 0, "first event, a's beat late", 0, 0, 0, 1);
    send_jobs('{token_job(b, 0)});
    send_jobs('{token_job(b, 0)});
    send_amp(a, quiet);
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 0, 0, "b's power of age 2 met nothing", 0, 0, 0, 1);
    send_jobs('{token_job(b, 0)});
    send_amp(a, quiet);
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "b's power of age 1 met");
    m0 += 2000;
    // spans apart never meet
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    lo = (m0 << 2) - FeDelay;
    send_interval(b, lo + 150, lo + 405);
    send_interval(a, lo + 12_230, lo + 12_485);
    send_window(a, m0, 64);
    expect_seen(a, outcome_of(last_decided), 0, "first window, b's window apart");
    send_window(b, m0 + 3020, 64);
    expect_seen(b, outcome_of(last_decided), 0, "first window apart");
    send_amp(a, quiet);
    send_amp(b, loud);
    m0 += 4000;
    pair_event(a, b, m0, quiet, loud, 0, 0, "spans apart met nothing", 0, 1);
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "ordered after an event together");
    m0 += 2000;
    // a start token of either slot removes the order
    send_jobs('{token_job(a, 1)});
    pair_event(a, b, m0, quiet, loud, 0, 0, "start token of the quieter slot");
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "ordered again");
    m0 += 2000;
    send_jobs('{token_job(b, 1)});
    pair_event(a, b, m0, quiet, loud, 0, 0, "start token of the louder slot");
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "ordered once more");
  endtask

  // Two stations on GRIs that differ by drift_q4 / 16 samples a group, y offset_q4 / 16 samples
  // after x at group 0 and about 4.8 times stronger in amplitude, so each pulse lies in the other
  // slot's windows in every group. A window that passes holds the other pulse with
  // rho = (128 - d) / 128 at the offset d and the carrier turned by 36 degrees a sample of offset,
  // y's window with the conjugate, so the cross term of one event is the same in both and changes
  // from group to group. Every window carries its group number as its sequence. From the group after
  // both slots have started, every window of x must be blanked (cancelled with cancel_x) and no
  // window of y.
  task automatic run_gri_case(int x, int y, int start_x, int start_y, int offset_q4,
                              int drift_q4, int groups, int unsigned base, bit cancel_x = 0);
    localparam int TrackPt = 30;
    event_t events[$];
    int settle = ((start_x > start_y) ? start_x : start_y) + 1;
    int want_weak = (cancel_x && CancelBuilt) ? 2 : 1;
    int outcome[Slots][int];
    int own_x[4] = '{2500, 40, 750, -30};
    int own_y[4] = '{12000, -150, 3600, 90};
    for (int k = 0; k < groups; k++) begin
      for (int i = 0; i < 2; i++) begin
        int s = i ? y : x;
        if ((s == x && k >= start_x) || (s == y && k >= start_y)) begin
          event_t ev = '{default: 0};
          longint t0_q4 = 16 * (longint'(base) + 2000 * k - TrackPt)
              + ((s == y) ? offset_q4 + drift_q4 * k : 0);
          int unsigned t0 = int'(t0_q4 / 16);
          int unsigned m0 = int'((t0_q4 + FeDelayQ4) / 64) - 8;
          ev.slot  = s;
          ev.group = k;
          if (k == ((s == x) ? start_x : start_y)) begin
            ev.kind   = 4;
            ev.time_n = longint'(t0) - 600;
            events.push_back(ev);
          end
          ev.kind   = 1;
          ev.start  = (k == ((s == x) ? start_x : start_y));
          ev.time_n = longint'(t0) - 500;
          events.push_back(ev);
          ev.kind   = 0;
          ev.start  = 0;
          ev.first  = t0;
          ev.last   = t0 + 255;
          ev.time_n = longint'(t0) - 384;
          events.push_back(ev);
          ev.kind = 2;
          ev.m0 = m0;
          ev.time_n = 4 * (longint'(m0) + 78) + 8;
          events.push_back(ev);
          ev.kind = 3;
          ev.time_n += 20;
          events.push_back(ev);
        end
      end
    end
    foreach (events[i]) events[i].order = i;
    events.sort() with (item.time_n * 4096 + item.order);
    foreach (events[i]) begin
      int s = events[i].slot;
      int k = events[i].group;
      case (events[i].kind)
        4: begin
          if (s == x) begin
            send_commit(x, ctrl_word(1, 0, 8'h31 + x, 1), 0, xrate_word(48, cancel_x, 2048));
          end else begin
            send_commit(y, ctrl_word(1, 0, 8'h31 + y, 1), 0, xrate_word(48, 0, 2048));
          end
        end
        0: send_interval(s, events[i].first, events[i].last);
        1: send_jobs('{token_job(s, events[i].start)});
        2: begin
          send_window(s, events[i].m0, 64, (k - ((s == x) ? start_x : start_y)) % 2, k);
          outcome[s][k] = outcome_of(last_decided);
          if (k >= settle) begin
            expect_seen(s, outcome[s][k], (s == x) ? want_weak : 0,
                        $sformatf("group %0d, GRIs apart", k));
          end
        end
        default: begin
          if (outcome[s][k] != 1) begin
            int parts[4];
            int other_on = (s == x) ? (k >= start_y) : (k >= start_x);
            real d = real'(offset_q4 + drift_q4 * k) / 16.0;
            real rho = (128.0 - d) / 128.0;
            real phi = 2.0 * 3.14159265358979 * d / 10.0;
            real wr = rho * $cos(phi);
            real wi = (s == x) ? rho * $sin(phi) : -rho * $sin(phi);
            int own[4];
            int oth[4];
            if (s == x) begin
              own = own_x;
              oth = own_y;
            end else begin
              own = own_y;
              oth = own_x;
            end
            // a cancelled window keeps its own station
            if (outcome[s][k] == 2) other_on = 0;
            for (int l = 0; l < 2; l++) begin
              real re = real'(oth[2*l]) * wr - real'(oth[2*l+1]) * wi;
              real im = real'(oth[2*l]) * wi + real'(oth[2*l+1]) * wr;
              parts[2*l] = own[2*l] + (other_on ? int'(re) : 0) + int'($urandom_range(20)) - 10;
              parts[2*l+1] = own[2*l+1] + (other_on ? int'(im) : 0) + int'($urandom_range(20)) - 10;
            end
            send_amp(s, parts);
          end
        end
      endcase
    end
  endtask

  task automatic run_gri();
    set_glb(0, 1);
    // the reported geometry: y 25.3 samples after x, 0.563 samples later each group
    run_gri_case(0, 1, 0, 0, 405, 9, 20, 32'd100_000);
    run_gri_case(2, 3, 0, 0, 752, 11, 20, 32'd200_000);
    run_gri_case(4, 5, 0, 0, 752, -11, 20, 32'd300_000);
    // x tracked first, y enabled later; y tracked first, x enabled later and cancelled
    run_gri_case(6, 7, 0, 3, 480, 5, 20, 32'd400_000);
    run_gri_case(8, 9, 3, 0, 405, 9, 20, 32'd500_000, 1);
  endtask

  // The held limit weighs the source against x's cancelled power, whatever x's own power: in a
  // re-measure group it passes, and three slots in each other's windows change nothing. An order
  // ends when the pair stops overlapping and forms again at a later crossing. An E part at the
  // clamp leaves the order to the powers. A clamped power of y holds against an unclamped one of
  // x below RATIO.
  localparam int HeldlimitChecks = 28;
  task automatic run_heldlimit();
    int quiet[4] = '{2500, 40, 750, -30};
    int loud[4] = '{12000, -150, 3600, 90};
    int at_top[4] = '{32767, 0, 0, 0};
    int below_top[4] = '{32766, 0, 0, 0};
    int unsigned m0;
    int unsigned lo;
    int a;
    int b;
    set_glb(0, 1);
    // V above Ux: 49 Uy one step above 64 V refuses (largest within 522,448,979), a re-measure
    // group passes, and V = Uy / 4 passes where the plain limit on Ux would refuse
    limit_setup(0, 1, 32'd100_000, 16, 8, 64'd100_000_000, 64'd522_448_980, 64'd400_000_000, 1);
    send_window(0, 32'd100_000 / 4, 64);
    expect_result(0, 1, "held limit one above V");
    send_jobs('{token_job(0, 0)});
    send_window(0, 32'd100_000 / 4, 64, 0, 32'd17);
    expect_result(0, 2, "held limit one above V, re-measure group");
    limit_setup(2, 3, 32'd140_000, 16, 16, 64'd10_000_000, 64'd400_000_000, 64'd100_000_000, 1);
    send_window(2, 32'd140_000 / 4, 64);
    expect_result(2, 2, "held limit within on V, plain limit would refuse");
    // a third slot held by x or by y: the limit still takes V
    for (int side = 0; side < 2; side++) begin
      int x = 4 + 3 * side;
      int y = 5 + 3 * side;
      int z = 6 + 3 * side;
      m0 = (32'd200_000 + 32'd40_000 * side) / 4;
      lo = (m0 << 2) - FeDelay;
      send_commit(x, ctrl_word(1, 0, 8'h60 + x, 1), 0, xrate_word(16, 1, 2048, 127));
      send_commit(y, ctrl_word(1, 0, 8'h60 + y, 1), 0, xrate_word(48, 0, 2048));
      send_commit(z, ctrl_word(1, 0, 8'h60 + z, 1), 0, xrate_word(48, 0, 2048));
      send_jobs('{token_job(x, 1), token_job(y, 1), token_job(z, 1)});
      send_interval(y, lo + 150, lo + 405);
      send_interval(x, lo + 230, lo + 485);
      if (side == 0) send_interval(z, lo - 200, lo + 55);
      else send_interval(z, lo + 330, lo + 585);
      send_window(x, m0, 64);
      expect_result(x, 0, "first window, no measured power");
      send_power(x, 64'd100_000_000);
      send_window(y, m0 + 20, 64);
      send_power(y, 64'd120_000_000);
      send_jobs('{token_job(x, 0)});
      send_window(x, m0, 64);
      expect_result(x, 2, "held, no cancelled power yet");
      if (CancelBuilt) send_power(x, 64'd10_000);
      send_jobs('{token_job(x, 0), token_job(x, 0)});
      send_window(x, m0, 64);
      expect_result(x, 1, side ? "z held by y, V refuses" : "z held by x, V refuses");
    end
    // the order ends when x's window no longer holds y and forms again at the next crossing
    a = 12;
    b = 13;
    m0 = 32'd300_000 / 4;
    send_commit(a, ctrl_word(1, 0, 8'h6c, 1), 0, xrate_word(255, 0, 2048));
    send_commit(b, ctrl_word(1, 0, 8'h6d, 1), 0, xrate_word(255, 0, 2048));
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    pair_event(a, b, m0, quiet, loud, 0, 0, "first event");
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "ordered");
    m0 += 2000;
    send_jobs('{token_job(a, 0)});
    send_window(a, m0 + 1000, 64);
    expect_result(a, 0, "window apart from b");
    send_amp(a, quiet);
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 0, 0, "order removed, held without an order passes");
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "order formed again at the later crossing");
    m0 += 2000;
    // an E part at the clamp is no clamp of the order: the louder power of b decides
    a = 14;
    b = 15;
    send_commit(a, ctrl_word(1, 0, 8'h6e, 1), 0, xrate_word(255, 0, 2048));
    send_commit(b, ctrl_word(1, 0, 8'h6f, 1), 0, xrate_word(255, 0, 2048));
    send_jobs('{token_job(a, 1), token_job(b, 1)});
    lo = (m0 << 2) - FeDelay;
    send_interval(b, lo + 150, lo + 405);
    send_interval(a, lo + 230, lo + 485);
    send_window(a, m0, 64);
    send_window(b, m0 + 20, 64);
    send_amp(b, loud);
    send_amp_e(a, quiet, 32767, -32767);
    m0 += 2000;
    pair_event(a, b, m0, quiet, loud, 1, 0, "E part at the clamp, b louder");
    m0 += 2000;
    // a clamped power of y exceeds RATIO 255 of an unclamped power of x, which it does not in
    // power; one step inside the clamp it does not hold
    for (int k = 0; k < 2; k++) begin
      a = 16 + 2 * k;
      b = 17 + 2 * k;
      lo = (m0 << 2) - FeDelay;
      send_commit(a, ctrl_word(1, 0, 8'h70 + a, 1), 0, xrate_word(255, 1, 2048, 0));
      send_commit(b, ctrl_word(1, 0, 8'h70 + b, 1), 0, xrate_word(48, 0, 2048));
      send_jobs('{token_job(a, 1), token_job(b, 1)});
      set_power(a, 0, 64'd6_000_000, m0 + 3000);
      send_window(b, m0 + 6000, 64, 0);
      if (k) send_amp_e(b, below_top, 500, 300);
      else send_amp_e(b, at_top, 500, 300);
      send_interval(b, lo + 150, lo + 405);
      send_window(a, m0, 64);
      expect_result(a, k ? 0 : 1, k ? "power one step inside the clamp, below RATIO"
                    : "clamped power exceeds RATIO");
      send_window(a, m0, 64, 0, 32'd16);
      expect_result(a, k ? 0 : 1, k ? "inside the clamp, re-measure group"
                    : "clamped power, re-measure group");
      m0 += 4000;
    end
  endtask

  // Clamped beats of the source: a part at 32767 or -32767, a gain product beyond the clamp, or
  // the E channel at the clamp where it is built, refuse the cancel in every group; K follows the
  // relation's power and Z the amplitude that the request takes
  task automatic run_clamp();
    int quiet[4] = '{2500, 40, 750, -30};
    int clamped_parts[5][4] = '{
        '{32767, 0, 100, 0},
        '{100, -32767, 0, 0},
        '{20000, 100, 0, 0},
        '{12000, -150, 3600, 90},
        '{12000, 32767, 3600, 90}
    };
    int clean[4] = '{12000, -150, 3600, 90};
    int x;
    int y;
    int unsigned m0;
    int unsigned lo;
    set_glb(0, 1);
    for (int i = 0; i < 5; i++) begin
      bit e_clamp = (i == 3);
      int want = (e_clamp && !EBuilt) ? 2 : 1;
      x = 2 * i;
      y = 2 * i + 1;
      m0 = (32'd100_000 + 32'd20_000 * i) / 4;
      lo = (m0 << 2) - FeDelay;
      send_commit(x, ctrl_word(1, 0, 8'h30 + x, 1), 0, xrate_word(16, 1, 2048, 0));
      send_commit(y, ctrl_word(1, 0, 8'h30 + y, 1), 0, xrate_word(48, 0, (i == 2) ? 4096 : 2048));
      send_jobs('{token_job(x, 1), token_job(y, 1)});
      set_power(x, 0, 64'd6_000_000, m0 + 3000);
      send_amp_e(y, clamped_parts[i], e_clamp ? 32767 : 500, e_clamp ? -200 : 300);
      send_interval(y, lo + 150, lo + 405);
      send_window(x, m0, 64);
      expect_result(x, want, $sformatf("clean relation, clamped source %0d", i));
      send_window(x, m0, 64, 0, 32'd16);
      expect_result(x, want, $sformatf("clean relation, clamped source %0d, re-measure group", i));
    end
    // K of the relation's power: y clamped in parity 0 and clean in parity 1
    x = 10;
    y = 11;
    m0 = 32'd300_000 / 4;
    lo = (m0 << 2) - FeDelay;
    send_commit(x, ctrl_word(1, 0, 8'h3a, 1), 0, xrate_word(16, 1, 2048, 0));
    send_commit(y, ctrl_word(1, 0, 8'h3b, 1), 0, xrate_word(48, 0, 2048));
    send_jobs('{token_job(x, 1), token_job(y, 1)});
    set_power(x, 0, 64'd6_000_000, m0 + 3000);
    send_window(y, m0 + 6000, 64, 0);
    send_amp_e(y, clamped_parts[0], 500, 300);
    send_window(y, m0 + 6000, 64, 1);
    send_amp_e(y, clean, 500, 300);
    send_interval(y, lo + 150, lo + 405);
    send_window(x, m0, 64);
    expect_result(x, 1, "relation's power clamped (parity 0 pulse)");
    send_interval(y, lo + 8150, lo + 8405);
    send_window(x, m0 + 2000, 64);
    expect_result(x, 2, "relation's power clean (parity 1 pulse)");
    // a held pair whose louder slot was clamped: no cancel, also in re-measure groups
    x = 12;
    y = 13;
    m0 = 32'd400_000 / 4;
    lo = (m0 << 2) - FeDelay;
    send_commit(x, ctrl_word(1, 0, 8'h3c, 1), 0, xrate_word(48, 1, 2048, 127));
    send_commit(y, ctrl_word(1, 0, 8'h3d, 1), 0, xrate_word(48, 0, 2048));
    send_jobs('{token_job(x, 1), token_job(y, 1)});
    pair_event(x, y, m0, quiet, clamped_parts[0], 0, 0, "first event, y clamped");
    for (int k = 0; k < 4; k++) begin
      send_jobs('{token_job(x, 0)});
      send_window(x, m0, 64, 0, k < 2 ? 32'd16 + k : 32'd5 + k);
      expect_result(x, 1, k < 2 ? "held, y clamped, re-measure group" : "held, y clamped");
    end
  endtask

  // A cancel gain that keeps most beats inside the clamp, and one in eight anywhere
  function automatic int random_gain();
    return ($urandom_range(7) == 0) ? int'($urandom_range(65535)) : int'($urandom_range(2048));
  endfunction

  // Random settings, intervals, amplitudes and job bursts around one moving sample time
  task automatic run_random(int steps);
    int unsigned now = 32'hffff_0000 + $urandom_range(1000);
    int parts[4];
    int used = 6;
    set_glb($urandom_range(64), 1);
    for (int s = 0; s < used; s++) begin
      send_commit(s, ctrl_word(1, 0, $urandom_range(3), $urandom_range(1, 16)), $urandom,
                  xrate_word($urandom_range(64), $urandom_range(1), random_gain()));
    end
    for (int i = 0; i < steps; i++) begin
      int pick = $urandom_range(99);
      int slot = $urandom_range(used - 1);
      now += $urandom_range(40);
      if (pick < 30) begin
        int unsigned first = now + $urandom_range(600) - 300;
        send_interval(slot, first, first + 4 * $urandom_range(1, 64) - 1);
      end else if (pick < 45) begin
        for (int k = 0; k < 4; k++) parts[k] = $urandom_range(65534) - 32767;
        if ($urandom_range(3) == 0) for (int k = 0; k < 4; k++) parts[k] = parts[k] / 64;
        send_amp(slot, parts);
      end else if (pick < 85) begin
        bg_job_t jobs[$];
        int n = $urandom_range(1, 6);
        for (int k = 0; k < n; k++) begin
          int unsigned m0 = ((now + FeDelay) >> 2) - $urandom_range(60) + 20;
          bg_job_t job = window_job($urandom_range(used - 1), m0, $urandom_range(70), -1, -2);
          if ($urandom_range(9) == 0) job.lost = 1;
          if ($urandom_range(7) == 0)
            job = token_job($urandom_range(used - 1), $urandom_range(2) == 0);
          if ($urandom_range(30) == 0) job.kind = bg_job_kind_e'(2'd2);
          jobs.push_back(job);
        end
        send_jobs(jobs);
      end else if (pick < 95) begin
        int unsigned ctrl = ctrl_word(
            $urandom_range(3) != 0, $urandom_range(3) == 0, $urandom_range(3), $urandom_range(0, 16)
        );
        int limit = ($urandom_range(1) == 0) ? 0 : $urandom_range(127);
        int ratio = $urandom_range(64);
        bit allow = $urandom_range(3) != 0;
        send_commit(slot, ctrl, $urandom, xrate_word(ratio, allow, random_gain(), limit));
      end else begin
        set_glb($urandom_range(300), $urandom_range(3) != 0);
      end
      if (i % 200 == 199) ready_percent = $urandom_range(20, 100);
    end
  endtask

  // A long unbroken burst of jobs with back-pressure
  task automatic run_burst();
    bg_job_t jobs[$];
    int parts[4];
    set_glb(12, 1);
    for (int s = 0; s < 32; s++) begin
      send_commit(s, ctrl_word(1, 0, s % 7, 16), $urandom, xrate_word(8 + s, 1, 400 + s));
      for (int k = 0; k < 4; k++) parts[k] = $urandom_range(20000) - 10000;
      send_amp(s, parts);
      send_interval(s, 4000 + 97 * s, 4255 + 97 * s);
      send_interval(s, 4400 + 97 * s, 4655 + 97 * s);
    end
    for (int r = 0; r < 4; r++) begin
      ready_percent = (r == 0) ? 100 : 30 + 20 * r;
      jobs.delete();
      for (int i = 0; i < 64; i++) begin
        if (i % 9 == 0) jobs.push_back(token_job(i % 32, 0));
        else jobs.push_back(window_job(i % 32, 1000 + 3 * i, 16 + i % 49, -1, -2));
      end
      send_jobs(jobs);
      drain();
    end
  endtask

  // Reset in mid-traffic, then every input offered in the first cycle after reset
  task automatic run_reset();
    int parts[4];
    bg_job_t jobs[$];
    run_random(300);
    ready_percent = 30;
    for (int i = 0; i < 6; i++) jobs.push_back(window_job(i, 1000 + i, 64));
    fork
      send_jobs(jobs);
      begin
        idle(3);
        in_reset = 1;
        rst_n = 0;
      end
    join_any
    disable fork;
    // the reset drops everything in flight
    job_in_valid = 0;
    cfg_valid = 0;
    xint_valid = 0;
    amp_valid = 0;
    idle(3);
    expected.delete();
    model_reset();
    gates_skipped = 0;
    @(negedge clk);
    rst_n = 1;
    in_reset = 0;
    // first cycle after the release: nothing may be accepted
    job_in_valid = 1;
    job_in = window_job(0, 1000, 64);
    cfg_valid = 1;
    cfg = '{slot: 5'd0, word: BG_SW_CTRL, data: 32'h1, ext: 32'h0, last: 1'b1};
    xint_valid = 1;
    xint = '{slot: 5'd1, first: 32'd4000, last: 32'd4255};
    amp_valid = 1;
    amp = '0;
    #1;
    if (job_in_ready || cfg_ready || xint_ready || amp_ready) begin
      $error("%s: a ready is high in the first cycle after reset", NAME);
      errors++;
    end
    @(posedge clk);
    @(negedge clk);
    // second cycle: each transfer is taken once
    if (!(job_in_ready && cfg_ready && xint_ready && amp_ready)) begin
      $error("%s: a ready is low in the second cycle after reset", NAME);
      errors++;
    end
    expected.push_back(model_job(job_in));
    model_commit(0, 32'h1, 0, 0);
    model_interval(1, 4000, 4255);
    @(posedge clk);
    @(negedge clk);
    job_in_valid = 0;
    cfg_valid = 0;
    xint_valid = 0;
    amp_valid = 0;
    parts = '{0, 0, 0, 0};
    model_amp(0, parts);
    idle(8);
    drain();
    ready_percent = 100;
    run_random(300);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    automatic int unsigned seed = SEED;
    void'($urandom(seed));
    #1 rst_n = 0;
    glb = '0;
    cfg_valid = 0;
    cfg = '0;
    xint_valid = 0;
    xint = '0;
    amp_valid = 0;
    amp = '0;
    job_in_valid = 0;
    job_in = '0;
    feed_in_valid = 0;
    feed_in = '0;
    ctap = '0;
    model_reset();
    m_guard = 0;
    m_cancel_en = 0;
    wild_e = (TEST == "random" || TEST == "reset" || TEST == "burst" || TEST == "collide"
              || TEST == "dense");
    idle(4);
    rst_n = 1;
    idle(2);
    case (TEST)
      "collide": run_collide();
      "dense":   run_dense();
      "ratio":   run_ratio();
      "second":  run_second();
      "same_id": run_same_id();
      "disable": run_disable();
      "random":  run_random(4000);
      "burst":   run_burst();
      "reset":   run_reset();
      "hold":    run_hold();
      "token":   run_token();
      "flip":    run_flip();
      "limit":   run_limit();
      "parity":  run_parity();
      "pending": run_pending();
      "lock":    run_lock();
      "stale":   run_stale();
      "early":   run_early();
      "mixed":   run_mixed();
      "remeasure": run_remeasure();
      "order":   run_order();
      "gri":     run_gri();
      "heldlimit": run_heldlimit();
      "clamp":   run_clamp();
      default: begin
        $error("%s: unknown test %s", NAME, TEST);
        errors++;
      end
    endcase
    drain();
    idle(20);
    // Coverage of the scenario itself, so that a test that decides nothing cannot pass
    case (TEST)
      "collide": begin
        if (seen_r6 == 0 || seen_blank < 4 || (CancelBuilt && seen_cancel < 4)) begin
          $error("%s: scenario too weak: r6 %0d blank %0d cancel %0d", NAME, seen_r6, seen_blank,
                 seen_cancel);
          errors++;
        end
      end
      "dense": begin
        if (seen_missed != 0 || seen_overlaps < 40 || seen_blank < 20
            || (CancelBuilt && (seen_cancel < 10 || seen_limit < 2))) begin
          $error("%s: missed %0d overlaps %0d blank %0d cancel %0d limited %0d", NAME, seen_missed,
                 seen_overlaps, seen_blank, seen_cancel, seen_limit);
          errors++;
        end
      end
      "second": begin
        if (seen_multi < 2 || (CancelBuilt && (seen_cancel < 3 || seen_limit != 1))) begin
          $error("%s: scenario too weak: multi %0d cancel %0d", NAME, seen_multi, seen_cancel);
          errors++;
        end
      end
      "same_id": begin
        if (seen_same_id < 20) begin
          $error("%s: same-id overlaps %0d", NAME, seen_same_id);
          errors++;
        end
      end
      "disable": begin
        if (seen_gone < 2 || (CancelBuilt && seen_cancel < 3)) begin
          $error("%s: scenario too weak: gone %0d cancel %0d", NAME, seen_gone, seen_cancel);
          errors++;
        end
      end
      "hold": begin
        if (settled_checked < 40 || seen_held < 10 || seen_unmeasured < 4
            || (CancelBuilt && seen_cancel < 8)) begin
          $error("%s: scenario too weak: settled %0d held %0d unmeasured %0d cancel %0d", NAME,
                 settled_checked, seen_held, seen_unmeasured, seen_cancel);
          errors++;
        end
      end
      "token": begin
        if (settled_checked != 18 || seen_emptied < 6 || seen_blank < 6) begin
          $error("%s: scenario too weak: checked %0d emptied %0d blank %0d", NAME, settled_checked,
                 seen_emptied, seen_blank);
          errors++;
        end
      end
      "flip": begin
        if (settled_checked != 78 || seen_r2 < 10 || seen_unmeasured < 5
            || (CancelBuilt && seen_cancel < 20)) begin
          $error("%s: scenario too weak: settled %0d r2 %0d unmeasured %0d cancel %0d", NAME,
                 settled_checked, seen_r2, seen_unmeasured, seen_cancel);
          errors++;
        end
      end
      "limit": begin
        if (settled_checked != 62 || (CancelBuilt && (seen_remeasure != 1 || seen_own_limit < 20 || seen_own_refused < 2
            || seen_plain_limit < 4))) begin
          $error("%s: scenario too weak: settled %0d held limit %0d refused %0d plain %0d",
                 NAME, settled_checked, seen_own_limit, seen_own_refused, seen_plain_limit);
          errors++;
        end
      end
      "parity": begin
        if (settled_checked != 20 || seen_latest < 4 || seen_r2 < 1 || seen_r3 < 2
            || (CancelBuilt && (seen_camp_other != 1 || seen_camp_latest < 3))) begin
          $error("%s: scenario too weak: checked %0d latest %0d r2 %0d r3 %0d other parity %0d latest amplitude %0d",
                 NAME, settled_checked, seen_latest, seen_r2, seen_r3, seen_camp_other,
                 seen_camp_latest);
          errors++;
        end
      end
      "lock": begin
        if (settled_checked != 32 || (CancelBuilt && (seen_cancel < 16 || seen_own_limit < 10))) begin
          $error("%s: scenario too weak: settled %0d cancel %0d own %0d", NAME, settled_checked,
                 seen_cancel, seen_own_limit);
          errors++;
        end
      end
      "remeasure": begin
        if (settled_checked != 160 || (CancelBuilt && seen_remeasure != 10)) begin
          $error("%s: scenario too weak: settled %0d re-measure %0d", NAME, settled_checked,
                 seen_remeasure);
          errors++;
        end
      end
      "stale": begin
        if (settled_checked != 36 || seen_blank < 16) begin
          $error("%s: scenario too weak: settled %0d blank %0d", NAME, settled_checked, seen_blank);
          errors++;
        end
      end
      "early": begin
        if (settled_checked < 30 || (CancelBuilt && (seen_own_refused < 10 || seen_cancel < 2))) begin
          $error("%s: scenario too weak: settled %0d own refused %0d cancel %0d", NAME,
                 settled_checked, seen_own_refused, seen_cancel);
          errors++;
        end
      end
      "mixed": begin
        if (settled_checked != 7) begin
          $error("%s: scenario too weak: checked %0d", NAME, settled_checked);
          errors++;
        end
      end
      "order": begin
        if (settled_checked != 44 || seen_order < 10 || seen_order_equal < 1 || seen_order_clamp < 1
            || seen_aged < 1 || seen_apart < 1) begin
          $error("%s: scenario too weak: checked %0d orders %0d equal %0d clamped %0d aged %0d apart %0d",
                 NAME, settled_checked, seen_order, seen_order_equal, seen_order_clamp, seen_aged,
                 seen_apart);
          errors++;
        end
      end
      "gri": begin
        if (settled_checked != 178 || seen_order < 5 || seen_blank < 60
            || (CancelBuilt && seen_cancel < 15)) begin
          $error("%s: scenario too weak: checked %0d orders %0d blank %0d cancel %0d", NAME,
                 settled_checked, seen_order, seen_blank, seen_cancel);
          errors++;
        end
      end
      "heldlimit": begin
        if (settled_checked != HeldlimitChecks || seen_order_removed < 1
            || (CancelBuilt && (seen_own_refused < 2 || seen_remeasure < 1 || seen_clamp_holds < 1))) begin
          $error("%s: scenario too weak: checked %0d orders removed %0d held refused %0d re-measure %0d clamp holds %0d",
                 NAME, settled_checked, seen_order_removed, seen_own_refused, seen_remeasure, seen_clamp_holds);
          errors++;
        end
      end
      "clamp": begin
        if (settled_checked != 18 || seen_clamped_beat < 5
            || (CancelBuilt && (seen_clamp_refused < 14 || seen_clamp_remeasure < 6))) begin
          $error("%s: scenario too weak: checked %0d clamped beats %0d refused %0d re-measure %0d",
                 NAME, settled_checked, seen_clamped_beat, seen_clamp_refused,
                 seen_clamp_remeasure);
          errors++;
        end
      end
      "pending": begin
        if (settled_checked != 14) begin
          $error("%s: scenario too weak: checked %0d", NAME, settled_checked);
          errors++;
        end
      end
      "ratio": begin
        if (seen_blank < 10 || seen_r2 < 1 || seen_r3 < 1) begin
          $error("%s: scenario too weak: blank %0d r2 %0d r3 %0d", NAME, seen_blank, seen_r2,
                 seen_r3);
          errors++;
        end
      end
      "random", "reset", "burst": begin
        if (seen_blank < 10 || (CancelBuilt && seen_cancel < 10 && (TEST == "random" || TEST == "reset"))) begin
          $error("%s: scenario too weak: blank %0d cancel %0d", NAME, seen_blank, seen_cancel);
          errors++;
        end
      end
      default: ;
    endcase
    if (!CancelBuilt && seen_cancel != 0) begin
      $error("%s: the reduced build cancelled", NAME);
      errors++;
    end
    // Every interval of an enabled slot has left on the gate, and the stream saw both outcomes
    if (m_gates.size() != 0) begin
      $error("%s: %0d gate beats never came out", NAME, m_gates.size());
      errors++;
    end
    if (EBuilt && (gates_checked < 5 || gates_powered == 0)) begin
      $error("%s: gate stream too weak: %0d beats, %0d with power", NAME, gates_checked,
             gates_powered);
      errors++;
    end
    if (EBuilt && (TEST == "random" || TEST == "reset") && gates_skipped == 0) begin
      $error("%s: no interval of a disabled slot", NAME);
      errors++;
    end
    if (EBuilt && CancelBuilt && seen_cancel >= 10 && seen_cancel_e == 0) begin
      $error("%s: no cancel carried an E channel amplitude", NAME);
      errors++;
    end
    $display(
        "%s: %0d jobs checked, blank %0d, cancel %0d (%0d with amp2), multi %0d, r6 %0d, clears %0d, limited %0d, missed %0d, held %0d, unmeasured %0d, settled %0d, gate %0d (%0d with power, %0d intervals not gated)",
        NAME, checked, seen_blank, seen_cancel, seen_cancel_e, seen_multi, seen_r6, seen_clear,
        seen_limit, seen_missed, seen_held, seen_unmeasured, settled_checked, gates_checked,
        gates_powered, gates_skipped);
    $display(
        "%s: orders %0d (equal %0d, by a clamped beat %0d, E clamp only %0d, other parity %0d, removed %0d), aged %0d, apart %0d, clamped power holds %0d, clamped beats %0d (refused %0d, in re-measure groups %0d), by order alone %0d, quieter windows %0d, unordered held passes %0d, order without a complete relation %0d",
        NAME, seen_order, seen_order_equal, seen_order_clamp, seen_aged,
        seen_order_eclamp, seen_order_other, seen_order_removed, seen_apart, seen_clamp_holds, seen_clamped_beat, seen_clamp_refused,
        seen_clamp_remeasure, seen_held, seen_order_quiet, seen_unordered_pass,
        seen_order_incomplete);
    $display(
        "%s: relations r2 %0d r3 %0d, held limit %0d (refused %0d, passes where the plain limit would refuse %0d, re-measure %0d), plain limit %0d, other-parity amplitude %0d, mixed parities %0d",
        NAME, seen_r2, seen_r3, seen_own_limit, seen_own_refused,
        seen_alone_refuses, seen_remeasure, seen_plain_limit, seen_camp_other, seen_latest);
    if (errors == 0 && checked > 0) $display("PASS %s", NAME);
    else $display("FAIL %s errors %0d checked %0d", NAME, errors, checked);
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $display("FAIL %s watchdog", NAME);
    $finish;
  end

endmodule

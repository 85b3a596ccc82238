// Self-test of the harness components against scripted peers, with no design in the loop.
// Each protocol check is also shown to fire on a planted violation.
#include <cstdio>
#include <deque>
#include <string>

#include "tb_adc.h"
#include "tb_axi_mem.h"
#include "tb_axil.h"

using namespace bgtb;

static int failures = 0;
static void check(bool ok, const std::string& what) {
  printf("%s %s\n", ok ? "ok  " : "BAD ", what.c_str());
  if (!ok) failures++;
}

// Scripted AXI4 write master: sends records as 4-beat bursts, W ahead of AW when asked
struct ScriptMaster {
  struct Burst {
    uint64_t addr;
    uint64_t beat[4];
  };
  std::deque<Burst> todo;
  std::deque<Burst> aw_q, w_q;
  unsigned beat = 0;
  unsigned in_flight = 0, max_in_flight = 4;
  bool w_first = false;
  Rng rng{3};
  // planted faults
  bool bad_len = false, bad_last = false, unstable = false, drop_valid = false;
  std::vector<uint8_t> resps;

  void sample(const AxiOut& o, const AxiIn& i) {
    if (o.awvalid && i.awready) aw_q.pop_front();
    if (o.wvalid && i.wready) {
      if (++beat == 4) {
        beat = 0;
        w_q.pop_front();
      }
    }
    if (i.bvalid && o.bready) {
      resps.push_back(i.bresp);
      in_flight--;
    }
  }
  void drive(AxiOut& o, const AxiIn&) {
    bool aw_waiting = o.awvalid && !aw_q.empty();
    if (!todo.empty() && in_flight < max_in_flight && aw_q.size() < 2 && w_q.size() < 2) {
      aw_q.push_back(todo.front());
      w_q.push_back(todo.front());
      todo.pop_front();
      in_flight++;
    }
    o.awid = 0;
    o.awlen = bad_len ? 7 : 3;
    o.awsize = 3;
    o.awburst = 1;
    o.awcache = 3;
    o.awprot = 0;
    o.awvalid = !aw_q.empty() && !(w_first && beat == 0 && w_q.size() >= aw_q.size() && !w_q.empty() && false);
    if (drop_valid && aw_waiting && rng.chance(0.5)) o.awvalid = false;
    if (!aw_q.empty()) o.awaddr = aw_q.front().addr + (unstable && aw_waiting ? 32 : 0);
    o.wvalid = !w_q.empty();
    if (!w_q.empty()) o.wdata = w_q.front().beat[beat];
    o.wstrb = 0xFF;
    o.wlast = bad_last ? beat == 2 : beat == 3;
    o.bready = true;
  }
};

static void run_slave(AxiMemSlave& s, ScriptMaster& m, Checker&, uint64_t cycles) {
  AxiOut o;
  AxiIn i;
  for (uint64_t c = 0; c < cycles; c++) {
    s.sample(c, o, i, false);
    m.sample(o, i);
    s.drive(c + 1, i);
    m.drive(o, i);
  }
}

static void test_mem_slave() {
  // normal traffic with random stalls and two injected errors
  {
    Checker chk;
    chk.quiet = true;
    AxiMemConfig cfg;
    cfg.aw_stall = 0.3;
    cfg.w_stall = 0.4;
    cfg.b_stall = 0.3;
    cfg.b_max_delay = 5;
    cfg.aw_windows.push_back({200, 700});
    cfg.resp_of = [](uint64_t k) -> uint8_t { return k == 7 ? 2 : k == 11 ? 3 : 0; };
    AxiMemSlave s(&chk, cfg);
    ScriptMaster m;
    for (unsigned k = 0; k < 40; k++) {
      ScriptMaster::Burst b;
      b.addr = 0x1000 + 32 * k;
      for (int j = 0; j < 4; j++) b.beat[j] = (uint64_t(k) << 32) | j;
      m.todo.push_back(b);
    }
    run_slave(s, m, chk, 5000);
    check(chk.ok(), "legal traffic raises no protocol error");
    check(s.answered().size() == 40, "every burst answered");
    bool order = true, data = true;
    for (unsigned k = 0; k < s.answered().size(); k++) {
      auto& a = s.answered()[k];
      if (a.addr != 0x1000 + 32 * k) order = false;
      bool ok_resp = a.resp == (k == 7 ? 2 : k == 11 ? 3 : 0);
      if (!ok_resp) order = false;
      if (a.resp == 0 && s.read64(a.addr + 8) != ((uint64_t(k) << 32) | 1)) data = false;
      if (a.resp != 0 && s.read64(a.addr) != 0) data = false;
    }
    check(order, "responses in order with the injected SLVERR and DECERR");
    check(data, "OKAY bursts written, error bursts not");
    check(s.max_outstanding() <= 4 && s.max_outstanding() >= 2, "outstanding count followed");
    bool stalled = true;
    for (auto& a : s.answered())
      if (a.aw_cycle >= 200 && a.aw_cycle < 700) stalled = false;
    check(stalled, "no AW accepted inside the forced stall");
  }
  // planted faults, one at a time
  struct Fault {
    const char* name;
    void (*plant)(ScriptMaster&);
    const char* expect;
  } faults[] = {
      {"burst length", [](ScriptMaster& m) { m.bad_len = true; }, "burst len"},
      {"early wlast", [](ScriptMaster& m) { m.bad_last = true; }, "WLAST"},
      {"five outstanding", [](ScriptMaster& m) { m.max_in_flight = 6; }, "outstanding"},
      {"AW payload change", [](ScriptMaster& m) { m.unstable = true; }, "AW payload changed"},
      {"AWVALID dropped", [](ScriptMaster& m) { m.drop_valid = true; }, "AWVALID dropped"},
  };
  for (auto& f : faults) {
    Checker chk;
    chk.quiet = true;
    AxiMemConfig cfg;
    cfg.aw_stall = 0.5;
    cfg.b_min_delay = 20;
    cfg.b_max_delay = 30;
    AxiMemSlave s(&chk, cfg);
    ScriptMaster m;
    f.plant(m);
    for (unsigned k = 0; k < 12; k++) m.todo.push_back({0x2000 + 32ull * k, {1, 2, 3, 4}});
    run_slave(s, m, chk, 2000);
    bool hit = false;
    for (auto& e : chk.messages())
      if (e.find(f.expect) != std::string::npos) hit = true;
    check(hit, std::string("planted fault caught: ") + f.name);
  }
  // misaligned address
  {
    Checker chk;
    chk.quiet = true;
    AxiMemSlave s(&chk, AxiMemConfig());
    ScriptMaster m;
    m.todo.push_back({0x2008, {1, 2, 3, 4}});
    run_slave(s, m, chk, 50);
    check(!chk.ok() && chk.first().find("aligned") != std::string::npos, "planted fault caught: misaligned AWADDR");
  }
}

// Scripted AXI4-Lite slave with one register file, random readies and response delays
struct ScriptSlave {
  uint32_t regs[16] = {};
  bool aw = false, w = false, ar = false;
  uint16_t awaddr = 0, araddr = 0;
  uint32_t wdata = 0;
  int b_delay = -1, r_delay = -1;
  Rng rng{5};
  bool stray_b = false, wobble_r = false;
  uint64_t reads = 0;
  AxilOut out;

  void sample(const AxilIn& in, AxilOut& o) {
    if (in.awvalid && o.awready) aw = true, awaddr = in.awaddr;
    if (in.wvalid && o.wready) w = true, wdata = in.wdata;
    if (in.arvalid && o.arready) ar = true, araddr = in.araddr;
    if (o.bvalid && in.bready) o.bvalid = false, aw = w = false;
    if (o.rvalid && in.rready) o.rvalid = false, ar = false;
  }
  void drive(AxilOut& o) {
    o.awready = !aw && rng.chance(0.6);
    o.wready = !w && rng.chance(0.6);
    o.arready = !ar && rng.chance(0.6);
    if (aw && w && !o.bvalid) {
      if (b_delay < 0) b_delay = int(rng.range(0, 4));
      if (b_delay-- == 0) {
        regs[(awaddr >> 2) & 15] = wdata;
        o.bvalid = true;
        o.bresp = awaddr >= 64 ? 2 : 0;
        b_delay = -1;
      }
    }
    if (stray_b && !aw && !w && rng.chance(0.05)) o.bvalid = true;
    if (ar && !o.rvalid) {
      if (r_delay < 0) r_delay = int(rng.range(0, 4));
      if (r_delay-- == 0) {
        o.rvalid = true;
        o.rdata = regs[(araddr >> 2) & 15];
        o.rresp = araddr >= 64 ? 2 : 0;
        r_delay = -1;
      }
    } else if (o.rvalid && wobble_r) {
      o.rdata ^= 1;
    }
  }
};

static void run_lite(AxilMaster& m, ScriptSlave& s, uint64_t cycles) {
  AxilIn in;
  AxilOut& out = s.out;
  for (uint64_t c = 0; c < cycles && !(m.idle() && c > 10); c++) {
    m.sample(c, in, out, false);
    s.sample(in, out);
    m.drive(c + 1, in);
    s.drive(out);
  }
}

static void test_axil_master() {
  {
    Checker chk;
    chk.quiet = true;
    AxilMaster m(&chk);
    ScriptSlave s;
    const WriteOrder orders[3] = {WriteOrder::kTogether, WriteOrder::kAwFirst, WriteOrder::kWFirst};
    for (unsigned k = 0; k < 30; k++) {
      AxilTxn w;
      w.write = true;
      w.addr = uint16_t(4 * (k % 16));
      w.data = 0xA000 + k;
      w.order = orders[k % 3];
      w.gap = k % 4;
      w.ready_delay = k % 3;
      w.expect_resp = 0;
      m.push(w);
      AxilTxn r;
      r.addr = uint16_t(4 * (k % 16));
      r.ready_delay = (k + 1) % 3;
      m.push(r);
    }
    AxilTxn bad;
    bad.write = true;
    bad.addr = 0x100;
    bad.expect_resp = 2;
    m.push(bad);
    run_lite(m, s, 20000);
    check(m.idle(), "AXI4-Lite transfers all finished");
    check(chk.ok(), "no protocol error on a legal slave");
    bool orders_ok = true;
    for (auto& f : m.finished())
      if (f.write && f.order == WriteOrder::kAwFirst && f.w_cycle <= f.aw_cycle) orders_ok = false;
      else if (f.write && f.order == WriteOrder::kWFirst && f.aw_cycle <= f.w_cycle) orders_ok = false;
    check(orders_ok, "AW-first and W-first orders kept");
    unsigned reads = 0;
    for (auto& f : m.finished())
      if (!f.write) reads++;
    check(reads == 30, "every read returned");
  }
  {
    Checker chk;
    chk.quiet = true;
    AxilMaster m(&chk);
    ScriptSlave s;
    AxilTxn w;
    w.write = true;
    w.addr = 0x100;
    w.expect_resp = 0;  // the slave answers SLVERR
    m.push(w);
    run_lite(m, s, 200);
    check(!chk.ok(), "planted fault caught: wrong write response");
  }
  {
    Checker chk;
    chk.quiet = true;
    AxilMaster m(&chk);
    ScriptSlave s;
    s.stray_b = true;
    run_lite(m, s, 400);
    for (int i = 0; i < 400; i++) {
      AxilIn in;
      m.sample(i, in, s.out, false);
      s.drive(s.out);
    }
    check(!chk.ok(), "planted fault caught: BVALID with no write");
  }
  {
    Checker chk;
    chk.quiet = true;
    AxilMaster m(&chk);
    ScriptSlave s;
    s.wobble_r = true;
    AxilTxn r;
    r.addr = 4;
    r.ready_delay = 5;
    m.push(r);
    run_lite(m, s, 200);
    check(!chk.ok(), "planted fault caught: RDATA changed while waiting");
  }
}

static void test_adc() {
  Checker chk;
    chk.quiet = true;
  AdcDriver adc(&chk);
  adc.source = [](uint64_t n, int16_t* a, int16_t* b, int16_t* e) {
    *a = int16_t(n);
    *b = int16_t(-int64_t(n));
    *e = int16_t(3 * n + 1);
  };
  for (unsigned lat : {0u, 7u, 75u}) {
    adc.reset();
    adc.set_latency(lat);
    adc.drop_strobe(4);
    adc.extra_valid(3000 + lat + 5);
    std::vector<uint64_t> valid_cycles;
    std::vector<int16_t> got, got_e;
    for (uint64_t c = 0; c < 4000; c++) {
      bool strobe = c % 32 == 0 && c < 3000;
      bool v;
      int16_t a, b, e;
      adc.drive(c, strobe, &v, &a, &b, &e);
      if (v) valid_cycles.push_back(c), got.push_back(a), got_e.push_back(e);
    }
    bool timing = true;
    size_t k = 0;
    for (uint64_t n = 0; n < 94; n++) {
      if (n == 4) continue;
      if (k >= valid_cycles.size() || valid_cycles[k] != 32 * n + lat || got[k] != int16_t(n) ||
          got_e[k] != int16_t(3 * n + 1))
        timing = false;
      k++;
    }
    check(timing, "converter answers each strobe after " + std::to_string(lat) + " cycles, one dropped");
    check(!valid_cycles.empty() && valid_cycles.back() == 3000 + lat + 5, "extra valid placed");
  }
  check(chk.ok(), "converter model raised no error");

  // PPS fine-code rule
  Checker p1;
  p1.quiet = true;
  PpsMonitor pps(&p1);
  for (uint64_t c = 0; c < 100; c++) pps.sample(c, c >= 20 && c < 25, c >= 18 ? 9 : 0, false);
  check(p1.ok() && pps.edges().size() == 1 && pps.edges()[0].width == 5, "PPS edge and width, legal code change");
  Checker p2;
  p2.quiet = true;
  PpsMonitor pps2(&p2);
  for (uint64_t c = 0; c < 100; c++) pps2.sample(c, c >= 20 && c < 25, c >= 19 ? 9 : 0, false);
  check(!p2.ok(), "planted fault caught: code changed one cycle before the edge");
  Checker p3;
  p3.quiet = true;
  PpsMonitor pps3(&p3);
  for (uint64_t c = 0; c < 100; c++) pps3.sample(c, c >= 20 && c < 25, c >= 26 ? 9 : 3, false);
  check(!p3.ok(), "planted fault caught: code changed in the second low cycle");
  Checker p4;
  p4.quiet = true;
  PpsMonitor pps4(&p4);
  for (uint64_t c = 0; c < 100; c++) pps4.sample(c, c >= 20 && c < 25, c >= 27 ? 9 : 3, false);
  check(p4.ok(), "code change in the third low cycle is legal");
}

int main() {
  test_mem_slave();
  test_axil_master();
  test_adc();
  if (failures) {
    printf("FAIL selftest_components: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS selftest_components\n");
  return 0;
}

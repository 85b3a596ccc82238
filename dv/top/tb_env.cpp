// Top-level harness around the Verilated bg_tb
#include "tb_env.h"

#include <cstdlib>
#include <cstring>

#include "Vbg_tb.h"
#include "bg_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace bgtb {

struct Env::Top {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vbg_tb> dut;
};

Env::Env(int argc, char** argv, const EnvOptions& opt)
    : opt_(opt), top_(new Top), axil_(&chk_), adc_(&chk_), pps_(&chk_), irq_(&chk_) {
  cfg_ = opt.build == 1 ? BgConfig::reduced() : opt.build == 2 ? BgConfig::pnr() : BgConfig::full();
  if (!opt.rtl && !opt.use_model) throw std::runtime_error("a run without the block needs the model");
  if (opt.rtl) {
    top_->ctx.reset(new VerilatedContext);
    top_->ctx->commandArgs(argc, argv);
    // assertion failures are collected and reported as a test failure, not an abort
    top_->ctx->fatalOnError(false);
    top_->dut.reset(new Vbg_tb(top_->ctx.get()));
  } else {
    printf("model only: the block is not simulated; pins, ring memory and irq_o are not checked\n");
    slave_.perform = [this](const AxilAccess& a, uint32_t* rdata) { return model_access(a, rdata); };
  }
  slave_.refuse = [this](uint64_t c, const std::string& what) {
    chk_.fail(c, opt_.rtl ? "slave timing" : "model only", what);
  };
  mem_.reset(new AxiMemSlave(&chk_, opt.mem));
  if (opt.use_model) model_.reset(new BgModel(cfg_));
  sb_.reset(new Scoreboard(&chk_, model_.get()));
  sb_->strobe_time = [this](uint64_t n, BgTime* t) { return strobe_time(n, t); };
  sb_->strobe_count = [this]() { return adc_.strobes(); };
  ts_.resize(kTsDepth);

  axil_.on_response_valid = [this](AxilTxn& t, uint8_t r, uint32_t d) { on_response_valid(t, r, d); };
  axil_.on_done = [this](AxilTxn& t) { on_done(t); };
  mem_->on_response = [this](const AxiBurst& b) { on_burst(b); };

  // rst_n starts high so that the first reset is a real falling edge
  if (opt.rtl) {
    Vbg_tb* d = top_->dut.get();
    d->clk = 0;
    d->rst_n = 1;
    d->eval();
  }
}

Env::~Env() {
  if (!opt_.rtl) return;
  top_->dut->final();
#if VM_COVERAGE
  const char* path = getenv("BG_COVERAGE_FILE");
  if (path && *path) top_->ctx->coveragep()->write(path);
#endif
}

void Env::assert_reset() {
  if (!ever_reset_) first_reset_cycle_ = first_edge_errors_ = true;
  if (ever_reset_ && !axil_.idle()) cover("reset.during_register_access");
  if (ever_reset_ && mem_->outstanding() > 0) cover("reset.during_ring_burst");
  ever_reset_ = true;
  rst_n_ = false;
  port_reset_ = true;
  sync_left_ = 0;
  model_live_ = false;
  if (opt_.rtl) {
    Vbg_tb* d = top_->dut.get();
    d->rst_n = 0;
    d->eval();
  }
  axil_.reset();
  slave_.reset();
  slot_block_busy_until_ = 0;
  mem_->reset();
  adc_.reset();
  sb_->reset();
  if (model_) model_->reset();
  ts_count_ = 0;
  axil_in_ = AxilIn();
  axi_in_ = AxiIn();
  adc_valid_ = false;
}

void Env::release_reset() {
  rst_n_ = true;
  sync_left_ = 2;
  if (!opt_.rtl) return;
  top_->dut->rst_n = 1;
  top_->dut->eval();
}

void Env::reset(unsigned low_cycles) {
  cover(ever_reset_ ? "reset.again" : "reset.first");
  assert_reset();
  run(low_cycles);
  release_reset();
  while (sync_left_ > 0) step();
}

bool Env::strobe_time(uint64_t n, BgTime* t) const {
  if (n >= ts_count_ || ts_count_ - n > kTsDepth) return false;
  *t = ts_[n % kTsDepth];
  return true;
}

void Env::sample_phase() {
  Vbg_tb* d = top_->dut.get();
  if (!ever_reset_) return;
  AxilOut lo;
  lo.awready = d->s_axil_awready;
  lo.wready = d->s_axil_wready;
  lo.bresp = d->s_axil_bresp;
  lo.bvalid = d->s_axil_bvalid;
  lo.arready = d->s_axil_arready;
  lo.rdata = d->s_axil_rdata;
  lo.rresp = d->s_axil_rresp;
  lo.rvalid = d->s_axil_rvalid;
  AxiOut mo;
  mo.awid = d->m_axi_awid;
  mo.awaddr = d->m_axi_awaddr;
  mo.awlen = d->m_axi_awlen;
  mo.awsize = d->m_axi_awsize;
  mo.awburst = d->m_axi_awburst;
  mo.awcache = d->m_axi_awcache;
  mo.awprot = d->m_axi_awprot;
  mo.awvalid = d->m_axi_awvalid;
  mo.wdata = d->m_axi_wdata;
  mo.wstrb = d->m_axi_wstrb;
  mo.wlast = d->m_axi_wlast;
  mo.wvalid = d->m_axi_wvalid;
  mo.bready = d->m_axi_bready;

  // nothing accepted and nothing valid while the block is in reset. At the very first reset a flop
  // behind the reset synchronizer may start with its reset net already low from the random initial
  // state, and event-driven simulation then clears it only at the first clock edge, so that one
  // cycle is not checked.
  if (port_reset_ && !first_reset_cycle_) {
    if (lo.awready || lo.wready || lo.arready)
      chk_.fail(cycle_, "reset", "slave ready high while the block is in reset");
    if (lo.bvalid || lo.rvalid) chk_.fail(cycle_, "reset", "slave response valid during reset");
    if (d->adc_sample_o) chk_.fail(cycle_, "reset", "adc_sample_o high during reset");
  }
  bool in_first = first_reset_cycle_;
  if (!in_first && opt_.check_slave) {
    AxilOut want = slave_.outputs(cycle_, port_reset_);
    bool same = want.awready == lo.awready && want.wready == lo.wready && want.arready == lo.arready &&
                want.bvalid == lo.bvalid && want.rvalid == lo.rvalid;
    if (!same && slave_mismatch_++ < 10) {
      char m[200];
      snprintf(m, sizeof m, "block aw/w/ar ready %d%d%d bvalid %d rvalid %d, host section timing %d%d%d %d %d",
               lo.awready, lo.wready, lo.arready, lo.bvalid, lo.rvalid, want.awready, want.wready,
               want.arready, want.bvalid, want.rvalid);
      chk_.fail(cycle_, "slave timing", m);
    }
    slave_.edge(cycle_, axil_in_, want, port_reset_);
  }
  if (!in_first) {
    axil_.sample(cycle_, axil_in_, lo, port_reset_);
    mem_->sample(cycle_, mo, axi_in_, port_reset_);
    pps_.sample(cycle_, d->pps_o, d->pps_fine_o, port_reset_);
    irq_.sample(cycle_, d->irq_o, port_reset_);
  }
  if (top_->ctx->gotError()) {
    if (first_edge_errors_) {
      // the same artefact as above: assertions on "nothing valid in reset" sample the random
      // start state at the first edge of the first reset
      printf("note: assertion reports at the first clock edge of the first reset are not counted\n");
      // The $stop of that report also set the finish flag, and while it is set the runtime
      // prints every later assertion but no longer raises the error flag, so clear both
      top_->ctx->gotError(false);
      top_->ctx->gotFinish(false);
    } else if (chk_.count() == 0) {
      chk_.fail(cycle_, "assert", "an assertion or $error fired in the design");
    }
  }
  if (!in_first) first_edge_errors_ = false;
  first_reset_cycle_ = false;

  if (model_ && model_live_) {
    BgCycleIn in;
    in.adc_valid = adc_valid_;
    in.adc_a = adc_a_;
    in.adc_b = adc_b_;
    in.adc_e = adc_e_;
    BgCycleOut o = model_->cycle(in);
    if (o.adc_sample) {
      ts_[ts_count_ % kTsDepth] = o.now;
      ts_count_++;
    }
    if (opt_.compare_pins) {
      bool bad = o.adc_sample != bool(d->adc_sample_o) || o.pps != bool(d->pps_o) ||
                 o.pps_fine != d->pps_fine_o;
      if (bad && pin_mismatch_++ < 10) {
        char m[160];
        snprintf(m, sizeof m, "adc_sample_o %d pps_o %d pps_fine_o %u, model %d %d %u",
                 d->adc_sample_o, d->pps_o, d->pps_fine_o, o.adc_sample, o.pps, o.pps_fine);
        chk_.fail(cycle_, "pins", m);
      }
    }
  }
  if (on_cycle) on_cycle(cycle_);
}

void Env::drive_phase() {
  Vbg_tb* d = top_->dut.get();
  if (rst_n_) {
    axil_.drive(cycle_, axil_in_);
    mem_->drive(cycle_, axi_in_);
  } else {
    axil_in_ = AxilIn();
    axi_in_ = AxiIn();
  }
  adc_.drive(cycle_, !port_reset_ && d->adc_sample_o, &adc_valid_, &adc_a_, &adc_b_, &adc_e_);
  d->s_axil_awaddr = axil_in_.awaddr;
  d->s_axil_awprot = axil_in_.awprot;
  d->s_axil_awvalid = axil_in_.awvalid;
  d->s_axil_wdata = axil_in_.wdata;
  d->s_axil_wstrb = axil_in_.wstrb;
  d->s_axil_wvalid = axil_in_.wvalid;
  d->s_axil_bready = axil_in_.bready;
  d->s_axil_araddr = axil_in_.araddr;
  d->s_axil_arprot = axil_in_.arprot;
  d->s_axil_arvalid = axil_in_.arvalid;
  d->s_axil_rready = axil_in_.rready;
  d->m_axi_awready = axi_in_.awready;
  d->m_axi_wready = axi_in_.wready;
  d->m_axi_bid = axi_in_.bid;
  d->m_axi_bresp = axi_in_.bresp;
  d->m_axi_bvalid = axi_in_.bvalid;
  d->adc_valid_i = adc_valid_;
  d->adc_a_i = uint16_t(adc_a_);
  d->adc_b_i = uint16_t(adc_b_);
  d->adc_e_i = uint16_t(adc_e_);
}

// A cycle without the block. The strobe of this cycle is the model's; it is taken after the
// register accesses of the cycle, because a write performed at this cycle's edge can change it.
void Env::model_phase() {
  if (!ever_reset_) return;
  bool in_first = first_reset_cycle_;
  first_reset_cycle_ = first_edge_errors_ = false;
  if (!in_first) {
    slave_out_ = slave_.outputs(cycle_, port_reset_);
    axil_.sample(cycle_, axil_in_, slave_out_, port_reset_);
    slave_.edge(cycle_, axil_in_, slave_out_, port_reset_);
  }
  bool strobe = model_live_ && model_->strobe_due();
  adc_.drive(cycle_, !port_reset_ && strobe, &adc_valid_, &adc_a_, &adc_b_, &adc_e_);
  if (model_live_) {
    BgCycleIn in;
    in.adc_valid = adc_valid_;
    in.adc_a = adc_a_;
    in.adc_b = adc_b_;
    in.adc_e = adc_e_;
    BgCycleOut o = model_->cycle(in);
    if (o.adc_sample != strobe) chk_.fail(cycle_, "model only", "strobe differs from the one announced");
    if (o.adc_sample) {
      ts_[ts_count_ % kTsDepth] = o.now;
      ts_count_++;
    }
    model_records();
  }
  if (on_cycle) on_cycle(cycle_);
}

// Records as the model makes them, taken off its expected list in the order the ring would get
// them (a group's data-pulse records first)
void Env::model_records() {
  std::string why;
  auto take = [&](std::deque<BgRecord>& q) {
    while (!q.empty()) {
      BgRecord r = q.front();
      if (!model_->match_record(r, &why)) {
        chk_.fail(cycle_, "model only", why);
        q.pop_front();
      }
      sb_->model_record(r, cycle_);
    }
  };
  take(model_->pulse_records());
  take(model_->records());
}

void Env::model_only_refuse(const std::string& what) { chk_.fail(cycle_, "model only", what); }

// Registers whose read the model accepts with more than one value near some event, because the
// block shows the change a few cycles apart from the model: the sample index, the counters, the
// interrupt, event and commit registers, time-base status, the acquisition status and peak table,
// the handoff status and the notch bank's status and delays. Without the block nothing chooses.
static bool read_open(uint16_t addr, bool notch) {
  if ((addr >= BG_SAMPLE_LO && addr <= BG_LATE_COUNT) || addr == BG_TB_STATUS || addr == BG_PPS_SKIP_COUNT)
    return true;
  if (addr == BG_IRQ_STATUS || addr == BG_LOCK_EVENT || addr == BG_SLIP_EVENT || addr == BG_COMMIT_ERR ||
      addr == BG_LOCK_STATE)
    return true;
  if (addr == BG_ACQ_STATUS || (addr >= BG_PEAK_OFFSET(0) && addr < BG_PEAK_ORIGIN_HI + 4) ||
      addr == BG_HANDOFF_STATUS)
    return true;
  bool notch_freq = addr >= BG_NOTCH_FREQ(0, 0) && addr < BG_NOTCH_FREQ(1, 7) + 4 && (addr & 7) == 4;
  if (notch && (addr == BG_NOTCH_CLIP || notch_freq)) return true;
  if (notch && addr >= BG_NOTCH_PHASE_DLY0 && addr < BG_PPM_CTRL) return true;
  return addr == BG_SLOT_COMMIT || addr == BG_SLOT_ENABLED ||
         (addr >= BG_SLOT_STATE(0) && addr < BG_SLOT_STATE(BG_SLOTS));
}

uint8_t Env::model_access(const AxilAccess& a, uint32_t* rdata) {
  if (!model_live_) {
    model_only_refuse("register access before the model runs");
    return 0;
  }
  // The slot blocks answer later while the commit engine or the window loader holds their RAMs,
  // by an amount the host section does not fix.
  if (AxilSlave::slot_block(a.addr)) {
    bool running = false;
    for (unsigned s = 0; s < cfg_.num_slots; s++) running = running || model_->slot_enabled(s);
    if (running || cycle_ < slot_block_busy_until_)
      model_only_refuse("slot block access while slots run or a commit is answered");
  }
  if (a.write) {
    size_t before = model_->errors().size();
    int resp = model_->reg_write(a.addr, a.data, -1, a.strb);
    if (model_->errors().size() > before) chk_.fail(cycle_, "register", model_->errors().back());
    if (resp < 0) {
      char m[96];
      snprintf(m, sizeof m, "write of 0x%04x whose response the specification leaves open", a.addr);
      model_only_refuse(m);
      resp = 0;
    }
    if (resp == 0 && a.addr == BG_SLOT_COMMIT)
      slot_block_busy_until_ = cycle_ + 40ull * (__builtin_popcount(a.data) + 1);
    if (resp == 0 && a.addr == BG_HANDOFF) slot_block_busy_until_ = cycle_ + 200;
    return uint8_t(resp);
  }
  if (!model_->reg_known(a.addr)) model_only_refuse("read of a register the model does not compute");
  if (read_open(a.addr, cfg_.notch_en) && !(model_value_ok && model_value_ok(a.addr))) {
    char m[96];
    snprintf(m, sizeof m, "read of 0x%04x, whose value the block may show cycles apart from the model", a.addr);
    model_only_refuse(m);
  }
  return uint8_t(model_->reg_read(a.addr, rdata));
}

void Env::step() {
  if (!opt_.rtl) {
    model_phase();
    cycle_++;
    if (rst_n_ && sync_left_ > 0 && --sync_left_ == 0) {
      port_reset_ = false;
      model_live_ = true;
    }
    if (rst_n_) {
      axil_.drive(cycle_, axil_in_);
    } else {
      axil_in_ = AxilIn();
    }
    if (cycle_ > opt_.watchdog) {
      chk_.fail(cycle_, "watchdog", "cycle limit reached");
      fprintf(stderr, "watchdog: %llu cycles\n", (unsigned long long)opt_.watchdog);
      opt_.watchdog = ~0ull;
      throw std::runtime_error("watchdog");
    }
    return;
  }
  Vbg_tb* d = top_->dut.get();
  sample_phase();
  d->clk = 1;
  d->eval();
  top_->ctx->timeInc(1);
  cycle_++;
  if (rst_n_ && sync_left_ > 0 && --sync_left_ == 0) {
    port_reset_ = false;
    model_live_ = model_ != nullptr;
  }
  drive_phase();
  d->clk = 0;
  d->eval();
  top_->ctx->timeInc(1);
  if (cycle_ > opt_.watchdog) {
    chk_.fail(cycle_, "watchdog", "cycle limit reached");
    fprintf(stderr, "watchdog: %llu cycles\n", (unsigned long long)opt_.watchdog);
    opt_.watchdog = ~0ull;
    throw std::runtime_error("watchdog");
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Env::run_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what) {
  for (uint64_t i = 0; i < max_cycles; i++) {
    if (pred()) return true;
    step();
  }
  if (pred()) return true;
  chk_.fail(cycle_, "wait", std::string("timed out waiting for ") + what);
  return false;
}

bool Env::wait_idle(uint64_t max_cycles) {
  return run_until([this]() { return axil_.idle(); }, max_cycles, "register accesses");
}

uint8_t Env::write(uint16_t addr, uint32_t data, int expect_resp) {
  AxilTxn t;
  t.write = true;
  t.addr = addr;
  t.data = data;
  t.expect_resp = expect_resp;
  unsigned id = axil_.push(t);
  wait_idle(200000);
  for (auto it = axil_.finished().rbegin(); it != axil_.finished().rend(); ++it)
    if (it->id == id) return it->resp;
  return 0xFF;
}

uint32_t Env::read(uint16_t addr, uint8_t* resp, int expect_resp) {
  AxilTxn t;
  t.write = false;
  t.addr = addr;
  t.expect_resp = expect_resp;
  unsigned id = axil_.push(t);
  wait_idle(200000);
  for (auto it = axil_.finished().rbegin(); it != axil_.finished().rend(); ++it)
    if (it->id == id) {
      if (resp) *resp = it->resp;
      return it->rdata;
    }
  if (resp) *resp = 0xFF;
  return 0;
}

// The model performs an access just before the cycle in which the response is first valid
void Env::on_response_valid(AxilTxn& t, uint8_t resp, uint32_t rdata) {
  // without the block the slave has performed the access against the model already
  if (!opt_.rtl || !model_ || !model_live_) return;
  if (t.write) {
    size_t before = model_->errors().size();
    model_->reg_write(t.addr, t.data, resp, t.strb);
    if (model_->errors().size() > before) chk_.fail(cycle_, "register", model_->errors().back());
    return;
  }
  std::string why;
  if (!model_->reg_check(t.addr, rdata, resp, &why)) chk_.fail(cycle_, "register", why);
}

void Env::on_done(AxilTxn& t) {
  if (trace_axil)
    printf("axil %llu %s 0x%04x data 0x%08x strb %x resp %u\n", (unsigned long long)cycle_,
           t.write ? "W" : "R", t.addr, t.write ? t.data : t.rdata, t.strb, t.resp);
  // ring settings and re-arm, as the scoreboard must know them
  if (!t.write || t.resp != 0) return;
  if (t.addr == 0x300) sb_->ring_base = (sb_->ring_base & ~0xFFFFFFFFull) | (t.data & ~31u);
  if (t.addr == 0x304) sb_->ring_base = (sb_->ring_base & 0xFFFFFFFFull) | (uint64_t(t.data) << 32);
  if (t.addr == 0x308) sb_->ring_size = t.data & 31;
  if (t.addr == 0x30C && (t.data & 1) && sb_->stopped()) sb_->rearm(mem_->bursts());
}

void Env::on_burst(const AxiBurst& b) { sb_->burst(b); }

void Env::check_irq(const char* where) {
  if (!opt_.rtl) {
    model_only_refuse(std::string("irq_o check at ") + where);
    return;
  }
  if (!model_ || !model_live_) return;
  bool want = model_->irq();
  if (irq_.level() != want) {
    char m[160];
    snprintf(m, sizeof m, "irq_o %d, model %d (IRQ_STATUS 0x%03x) at %s", irq_.level(), want,
             model_->irq_status(), where);
    chk_.fail(cycle_, "irq", m);
  }
  cover(want ? "irq.high_checked" : "irq.low_checked");
}

int Env::finish(const std::string& name) {
  if (model_) {
    if (chk_.ok())
      for (auto& e : model_->errors()) chk_.fail(cycle_, "model", e);
    for (auto& w : model_->warnings()) fprintf(stderr, "model warning: %s\n", w.c_str());
    // an outcome the model assumed is one the block may not have taken
    if (!opt_.rtl && !model_->warnings().empty())
      model_only_refuse("the model assumed an open outcome: " + model_->warnings().front());
  }
  if (sb_ && !sb_->excused_slots().empty()) {
    printf("excused: %llu records of %zu slots after an open cross-rate decision (at most %u slots), slots",
           (unsigned long long)sb_->excused_records(), sb_->excused_slots().size(), sb_->max_excused_slots);
    for (unsigned s : sb_->excused_slots()) printf(" %u", s);
    printf("\n");
  }
  if (!opt_.rtl) {
    const AxiMemConfig& m = mem_->config();
    if (m.aw_stall > 0 || m.w_stall > 0 || m.b_stall > 0 || m.b_min_delay || m.b_max_delay ||
        !m.aw_windows.empty() || !m.w_windows.empty() || !m.b_windows.empty() || m.resp_of)
      model_only_refuse("ring memory stalls or responses, which need the block");
    printf("model only: %llu cycles of the model alone\n", (unsigned long long)cycle_);
  }
  if (opt_.rtl && top_->ctx->gotError() && chk_.ok()) chk_.fail(cycle_, "assert", "assertion failed");
  for (auto& c : cover_points()) printf("COVER %s %llu\n", c.first.c_str(), (unsigned long long)c.second);
  printf("cycles: %llu\n", (unsigned long long)cycle_);
  if (chk_.ok()) {
    printf("PASS %s\n", name.c_str());
    fflush(stdout);
    return 0;
  }
  printf("FAIL %s: %llu errors, first: %s\n", name.c_str(), (unsigned long long)chk_.count(),
         chk_.first().c_str());
  fflush(stdout);
  return 1;
}

}  // namespace bgtb

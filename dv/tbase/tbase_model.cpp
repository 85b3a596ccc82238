// Cycle model of bg_tbase, written from the time-base section of the specification.
// The testbench calls tbm_out() for the outputs of the current cycle and tbm_clock() with the
// inputs of the current cycle to advance to the next one.
#include <cstdint>
#include <deque>
#include <map>

namespace {

constexpr int64_t kNsPerSec = 1000000000LL;
constexpr uint64_t kIncReset = 0x000320000000ULL;
constexpr uint64_t kSecMask = (1ULL << 48) - 1;
constexpr int kLead = 8;
constexpr int kSampleLat = 2;

struct Time {
  uint64_t sec = 0;
  int64_t ns = 0;
  uint32_t frac = 0;  // 2^-32 ns, upper 16 bits visible
};

struct View {
  Time t;
  uint64_t inc = kIncReset;
  bool slew = false;
  bool stepped = false;
};

struct Sample {
  bool valid = false;
  uint64_t n = 0;
  int phase = 0;
  int a = 0;
  int b = 0;
  bool inserted = false;
  Time ts;
  bool frame = false;
};

struct Pending {
  Time ts;
  int64_t cycle;
};

struct Model {
  // accumulator state of the current cycle y
  Time acc;
  uint64_t inc = kIncReset;
  uint64_t slew_inc = 0;
  uint32_t slew_left = 0;
  int64_t step = 0;  // 2^-16 ns, applied in this cycle
  bool load = false;
  Time load_time;
  bool event = false;
  std::deque<View> history;  // views of the last kLead cycles, oldest first

  // divider and pairing
  int cnt = 0;
  bool strobe = false;
  int64_t cycle = 0;
  std::deque<Pending> pending;
  std::deque<Sample> out_pipe;  // events waiting for their output cycle
  uint64_t n = 0;
  int phase = 0;

  // PPS
  uint64_t off_prev = 0;  // offset of the previous cycle, 2^-32 ns
  std::map<int64_t, int> candidates;  // rise cycle -> code
  std::map<int64_t, int> accepted;    // rise cycle -> code
  bool pps = false;
  bool pps_prev = false;  // pps in the previous cycle (reset counts as low)
  int64_t pps_until = -1;
  int fine = 0;

  // PPS skip: next edge index K = sec + (offset < time within the second) of the previous
  // cycle, whether that cycle had a candidate, and updates that passed an edge without one
  uint64_t k_prev = 0;
  bool cand_prev = false;
  uint64_t o_test_prev = 0;  // offset of the previous candidate test
  std::map<int64_t, bool> jumps;  // rise cycle of the skipped slot
  int skip = 0;                   // output: 0 none, bit 0 jump, bit 1 dropped candidate

  void reset() { *this = Model(); init(); }

  void init() {
    history.clear();
    for (int i = 0; i < kLead; ++i) history.push_back(View());
    out_pipe.clear();
    for (int i = 0; i < kSampleLat; ++i) out_pipe.push_back(Sample());
  }

  uint64_t cur_inc() const { return slew_left > 0 ? slew_inc : inc; }

  static Time advance(const Time& t, int64_t addend) {
    // addend in 2^-32 ns, signed
    int64_t add_ns = addend >> 32;  // floor
    uint64_t add_frac = static_cast<uint64_t>(addend) & 0xffffffffULL;
    uint64_t fs = static_cast<uint64_t>(t.frac) + add_frac;
    int64_t c = fs >> 32;
    int64_t r = t.ns + add_ns + c;
    int w = r >= 2 * kNsPerSec ? 2 : r >= kNsPerSec ? 1 : r >= 0 ? 0 : -1;
    Time out;
    out.ns = r - w * kNsPerSec;
    out.sec = (t.sec + static_cast<uint64_t>(static_cast<int64_t>(w))) & kSecMask;
    out.frac = static_cast<uint32_t>(fs & 0xffffffffULL);
    return out;
  }

  static Time visible(const Time& t) {
    Time v = t;
    v.frac &= 0xffff0000U;
    return v;
  }
};

Model model;
bool initialized = false;

Model& m() {
  if (!initialized) {
    model.init();
    initialized = true;
  }
  return model;
}

}  // namespace

extern "C" void tbm_reset() {
  model.reset();
  initialized = true;
}

extern "C" void tbm_out(int* adc_sample, int* sample_valid, long long* n, int* phase, int* a, int* b,
                        int* inserted, long long* ts_sec, int* ts_ns, int* ts_frac,
                        long long* stat_inc, long long* now_sec, int* now_ns, int* now_frac,
                        int* slew_active, int* stepped, int* pps, int* fine, int* frame,
                        int* skip) {
  Model& s = m();
  const View& v = s.history.front();
  const Sample& o = s.out_pipe.front();
  *adc_sample = s.strobe;
  *sample_valid = o.valid;
  *n = static_cast<long long>(o.n);
  *phase = o.phase;
  *a = o.a;
  *b = o.b;
  *inserted = o.inserted;
  *ts_sec = static_cast<long long>(o.ts.sec);
  *ts_ns = static_cast<int>(static_cast<uint32_t>(o.ts.ns));
  *ts_frac = static_cast<int>(o.ts.frac >> 16);
  *stat_inc = static_cast<long long>(v.inc);
  *now_sec = static_cast<long long>(v.t.sec);
  *now_ns = static_cast<int>(static_cast<uint32_t>(v.t.ns));
  *now_frac = static_cast<int>(v.t.frac >> 16);
  *slew_active = v.slew;
  *stepped = v.stepped;
  *pps = s.pps;
  *fine = s.fine;
  *frame = o.frame;
  *skip = s.skip;
}

extern "C" void tbm_clock(int adc_en, int div, int adc_lat, int pps_en, int off_ns, int off_frac,
                          int width, int load, long long load_sec, int load_ns, int load_frac,
                          int step, long long step_val, int inc_set, long long inc, int slew,
                          long long slew_inc, int slew_cycles, int slew_stop, int valid, int a,
                          int b) {
  Model& s = m();
  const int64_t c = s.cycle;

  // PPS: candidate test on the accumulator of this cycle
  {
    uint64_t t = (static_cast<uint64_t>(s.acc.ns) << 32) | s.acc.frac;
    uint64_t o = s.off_prev;
    unsigned __int128 d = o >= t ? (unsigned __int128)(o - t)
                                 : (unsigned __int128)o + ((unsigned __int128)kNsPerSec << 32) - t;
    uint64_t inc_y = s.cur_inc();
    bool cand = inc_y != 0 && d < inc_y;
    if (cand) {
      int code = static_cast<int>((d * 32) / inc_y);
      s.candidates[c + kLead] = code;
    }
    // edges passed between the previous cycle and this one, beyond the previous candidate
    uint64_t k = (s.acc.sec + (o < t ? 1 : 0)) & kSecMask;
    // an offset change moves the edge by the difference taken into (-0.5 s, 0.5 s]
    const int64_t half = int64_t(kNsPerSec / 2) << 32;
    int64_t step = int64_t(o) - int64_t(s.o_test_prev);
    int64_t wrap = step > half ? 1 : (step <= -half ? -1 : 0);
    s.o_test_prev = o;
    uint64_t e = (k - s.k_prev - (s.cand_prev ? 1 : 0) + uint64_t(wrap)) & kSecMask;
    if (e != 0 && (e >> 47) == 0) s.jumps[c - 1 + kLead] = true;
    s.k_prev = k;
    s.cand_prev = cand;
  }

  // PPS: acceptance of the candidate rising in c + 3
  bool pps_next;
  {
    int skip_next = 0;
    auto ji = s.jumps.find(c + 3);
    if (ji != s.jumps.end()) {
      if (pps_en) skip_next |= 1;
      s.jumps.erase(ji);
    }
    auto it = s.candidates.find(c + 3);
    if (it != s.candidates.end()) {
      bool rise1 = s.accepted.count(c + 1) > 0;
      bool rise2 = s.accepted.count(c + 2) > 0;
      if (pps_en && !s.pps_prev && !s.pps && !rise1 && !rise2) {
        s.accepted[c + 3] = it->second;
      } else if (pps_en) {
        skip_next |= 2;
      }
      s.candidates.erase(it);
    }
    s.skip = skip_next;
    // fine code from two cycles before the rise
    auto fi = s.accepted.find(c + 3);
    int fine_next = s.fine;
    if (fi != s.accepted.end()) fine_next = fi->second;
    // output of cycle c + 1
    auto ri = s.accepted.find(c + 1);
    if (ri != s.accepted.end()) {
      int64_t w = static_cast<uint32_t>(width) & 0xffffff;
      if (w == 0) w = 1;
      s.pps_until = c + 1 + w - 1;
      s.accepted.erase(ri);
    }
    pps_next = (c + 1) <= s.pps_until;
    s.pps_prev = s.pps;
    s.pps = pps_next;
    s.fine = fine_next;
    s.off_prev = (static_cast<uint64_t>(static_cast<uint32_t>(off_ns)) << 32) |
                 (static_cast<uint64_t>(off_frac & 0xffff) << 16);
  }

  // Pairing for cycle c
  Sample ev;
  {
    if (s.strobe) s.pending.push_back(Pending{Model::visible(s.history.front().t), c});
    bool have = !s.pending.empty();
    if (valid && have) {
      ev.valid = true;
      ev.a = a & 0xffff;
      ev.b = b & 0xffff;
      ev.inserted = false;
      ev.ts = s.pending.front().ts;
      s.pending.pop_front();
    } else if (valid) {
      ev.frame = true;
    } else if (have && c - s.pending.front().cycle >= (adc_lat & 0xfff)) {
      ev.valid = true;
      ev.inserted = true;
      ev.frame = true;
      ev.ts = s.pending.front().ts;
      s.pending.pop_front();
    }
    if (ev.valid) {
      ev.n = s.n;
      ev.phase = s.phase;
      s.n += 1;
      s.phase = s.phase == 9 ? 0 : s.phase + 1;
    }
    s.out_pipe.pop_front();
    s.out_pipe.push_back(ev);
  }

  // Divider: runs on while adc_en is clear, rests at zero
  s.strobe = adc_en && s.cnt == 0;
  if (s.cnt != 0)
    s.cnt = s.cnt - 1;
  else if (adc_en)
    s.cnt = ((div & 0x3ff) + 1023) % 1024;

  // Visible history gets this cycle's accumulator
  View v;
  v.t = Model::visible(s.acc);
  v.inc = s.cur_inc();
  v.slew = s.slew_left > 0;
  v.stepped = s.event;
  s.history.pop_front();
  s.history.push_back(v);

  // Accumulator update at the end of cycle c
  if (s.load) {
    s.acc = s.load_time;
  } else {
    int64_t addend = static_cast<int64_t>(s.cur_inc()) + s.step * 65536;
    s.acc = Model::advance(s.acc, addend);
  }

  // Commands of cycle c, for cycle c + 1
  bool stop = slew_stop || (slew && slew_cycles == 0);
  if (inc_set) s.inc = static_cast<uint64_t>(inc) & ((1ULL << 48) - 1);
  if (stop) {
    s.slew_left = 0;
  } else if (slew) {
    s.slew_left = static_cast<uint32_t>(slew_cycles);
    s.slew_inc = static_cast<uint64_t>(slew_inc) & ((1ULL << 48) - 1);
  } else if (s.slew_left > 0) {
    s.slew_left -= 1;
  }
  s.step = (step && !load) ? step_val : 0;
  s.load = load;
  if (load) {
    s.load_time.sec = static_cast<uint64_t>(load_sec) & kSecMask;
    s.load_time.ns = static_cast<uint32_t>(load_ns);
    s.load_time.frac = static_cast<uint32_t>(load_frac & 0xffff) << 16;
  }
  s.event = load || step || (slew && !stop);

  s.cycle += 1;
}

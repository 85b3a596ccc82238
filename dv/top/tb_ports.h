// Port bundles of bg_top as plain values, shared by the drivers and the Verilated top
#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace bgtb {

// AXI4-Lite slave port, driven by the harness
struct AxilIn {
  uint16_t awaddr = 0;
  uint8_t awprot = 0;
  bool awvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool wvalid = false;
  bool bready = false;
  uint16_t araddr = 0;
  uint8_t arprot = 0;
  bool arvalid = false;
  bool rready = false;
};

// AXI4-Lite slave port, driven by the block
struct AxilOut {
  bool awready = false;
  bool wready = false;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool arready = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
  bool rvalid = false;
};

// AXI4 write master, driven by the block
struct AxiOut {
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool awvalid = false;
  uint64_t wdata = 0;
  uint8_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool bready = false;
};

// AXI4 write master, driven by the harness
struct AxiIn {
  bool awready = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
};

// Failure log shared by every component; the test fails if it is not empty
class Checker {
 public:
  bool quiet = false;
  void fail(uint64_t cycle, const std::string& who, const std::string& what) {
    if (messages_.size() < 200) {
      char head[64];
      snprintf(head, sizeof head, "[cycle %llu] ", (unsigned long long)cycle);
      messages_.push_back(head + who + ": " + what);
      if (!quiet && messages_.size() <= 20) fprintf(stderr, "ERROR %s\n", messages_.back().c_str());
    }
    count_++;
  }
  bool ok() const { return count_ == 0; }
  uint64_t count() const { return count_; }
  const std::vector<std::string>& messages() const { return messages_; }
  std::string first() const { return messages_.empty() ? std::string() : messages_.front(); }

 private:
  std::vector<std::string> messages_;
  uint64_t count_ = 0;
};

// Cover points of the test plan, counted per run and printed at the end
inline std::map<std::string, uint64_t>& cover_points() {
  static std::map<std::string, uint64_t> m;
  return m;
}
inline void cover(const std::string& name) { cover_points()[name]++; }

// Seeded generator; draws use the raw engine output so results do not depend on the C++ library
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t s) { engine_.seed(s); }
  uint64_t next() { return engine_(); }
  // uniform integer in [lo, hi]
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + next() % (hi - lo + 1); }
  // uniform in [0, 1)
  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double p) { return p > 0 && uniform() < p; }

 private:
  std::mt19937_64 engine_;
};

}  // namespace bgtb

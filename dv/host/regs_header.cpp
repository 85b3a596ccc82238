// Shipped register header against the register map of the interface specification: every
// register row of the map must have a macro of the same offset, and every macro listed here a row
#include <cctype>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <regex>
#include <sstream>
#include <string>

#include "../../include/bg_regs.h"

namespace {

struct Vars {
  unsigned i = 0, j = 0, l = 0, s = 0;
  unsigned get(char c) const { return c == 'i' ? i : c == 'j' ? j : c == 'l' ? l : s; }
};

// Offset expression of the map, such as 0x640 + 8(8l+i) or 0x4000 + 256s + 4j
class Expr {
 public:
  Expr(const std::string& text, const Vars& v) : t_(text), v_(v) {}
  bool eval(unsigned* out) {
    *out = sum();
    skip();
    return ok_ && p_ == t_.size();
  }

 private:
  void skip() {
    while (p_ < t_.size() && t_[p_] == ' ') p_++;
  }
  unsigned sum() {
    unsigned value = product();
    for (skip(); p_ < t_.size() && t_[p_] == '+'; skip()) {
      p_++;
      value += product();
    }
    return value;
  }
  unsigned product() {
    skip();
    unsigned value = 1;
    bool any = false;
    while (p_ < t_.size()) {
      char c = t_[p_];
      if (std::isdigit(static_cast<unsigned char>(c))) {
        size_t used = 0;
        value *= unsigned(std::stoul(t_.substr(p_), &used, 0));
        p_ += used;
      } else if (c == 'i' || c == 'j' || c == 'l' || c == 's') {
        value *= v_.get(c);
        p_++;
      } else if (c == '(') {
        p_++;
        value *= sum();
        skip();
        if (p_ >= t_.size() || t_[p_] != ')') ok_ = false;
        p_++;
      } else {
        break;
      }
      any = true;
    }
    if (!any) ok_ = false;
    return value;
  }
  std::string t_;
  Vars v_;
  size_t p_ = 0;
  bool ok_ = true;
};

#define REG(name) {#name, [](const Vars&) { return unsigned(BG_##name); }}

const std::map<std::string, std::function<unsigned(const Vars&)>> kHeader = {
    REG(ID), REG(VERSION), REG(BUILD), REG(CTRL), REG(DIV), REG(ADC_LAT), REG(FE_CTRL),
    REG(SAMPLE_LO), REG(SAMPLE_HI), REG(LOST_COUNT), REG(ADC_ERR_COUNT), REG(LATE_COUNT),
    REG(START_LEAD), REG(XRATE_CTRL),
    REG(TB_CMD), REG(TB_INC_FRAC), REG(TB_INC_NS), REG(TB_LOAD_SEC_LO), REG(TB_LOAD_SEC_HI),
    REG(TB_LOAD_NS), REG(TB_LOAD_FRAC), REG(TB_STEP_NS), REG(TB_STEP_FRAC), REG(TB_SLEW_FRAC),
    REG(TB_SLEW_NS), REG(TB_SLEW_CYCLES), REG(TB_STATUS), REG(TB_SNAP_SEC_LO),
    REG(TB_SNAP_SEC_HI), REG(TB_SNAP_NS), REG(TB_SNAP_FRAC), REG(PPS_CTRL), REG(PPS_OFFSET_NS),
    REG(PPS_OFFSET_FRAC), REG(PPS_WIDTH), REG(PPS_SKIP_COUNT),
    REG(IRQ_STATUS), REG(IRQ_ENABLE), REG(LOCK_EVENT), REG(LOCK_MASK), REG(SLIP_EVENT),
    REG(SLIP_MASK), REG(COMMIT_ERR), REG(LOCK_STATE),
    REG(RING_BASE_LO), REG(RING_BASE_HI), REG(RING_SIZE), REG(RING_CTRL), REG(RING_WR),
    REG(RING_RD), REG(RING_THRESH), REG(RING_FULL_DROP), REG(RING_OVF_DROP), REG(RING_ERR_DROP),
    REG(RING_STATUS),
    REG(ACQ_CTRL), REG(ACQ_GRI), REG(ACQ_GRI_FRAC), REG(ACQ_FOLDS), REG(ACQ_CODE_M),
    REG(ACQ_CODE_S), REG(ACQ_STATUS), REG(ACQ_PULSES),
    {"ACQ_TAP[j]", [](const Vars& v) { return unsigned(BG_ACQ_TAP(v.j)); }},
    {"PEAK[i]", [](const Vars& v) { return unsigned(BG_PEAK_OFFSET(v.i)); }},
    REG(PEAK_PASS), REG(PEAK_GRI), REG(PEAK_GRI_FRAC), REG(PEAK_ORIGIN_LO), REG(PEAK_ORIGIN_HI),
    REG(HANDOFF), REG(HANDOFF_LEAD), REG(HANDOFF_STATUS),
    REG(NOTCH_CTRL), REG(NOTCH_CLIP),
    {"NOTCH_CFG[l][i]", [](const Vars& v) { return unsigned(BG_NOTCH_CFG(v.l, v.i)); }},
    {"NOTCH_FREQ[l][i]", [](const Vars& v) { return unsigned(BG_NOTCH_FREQ(v.l, v.i)); }},
    REG(NOTCH_PHASE_DLY0), REG(NOTCH_PHASE_DLY1), REG(NOTCH_GROUP_DLY0), REG(NOTCH_GROUP_DLY1),
    REG(PPM_CTRL),
    {"PPM_OFFSET[i]", [](const Vars& v) { return unsigned(BG_PPM_OFFSET(v.i)); }},
    {"ECD_W0[j]", [](const Vars& v) { return unsigned(BG_ECD_W0(v.j)); }},
    {"ECD_W1[j]", [](const Vars& v) { return unsigned(BG_ECD_W1(v.j)); }},
    REG(SLOT_COMMIT), REG(SLOT_ENABLED),
    {"SLOT_STATE", [](const Vars& v) { return unsigned(BG_SLOT_STATE(v.s)); }},
    {"SLOT_SNR", [](const Vars& v) { return unsigned(BG_SLOT_SNR(v.s)); }},
    {"SLOT_ECD", [](const Vars& v) { return unsigned(BG_SLOT_ECD(v.s)); }},
    {"SLOT_CTOA", [](const Vars& v) { return unsigned(BG_SLOT_CTOA(v.s)); }},
    {"SLOT_ETOA", [](const Vars& v) { return unsigned(BG_SLOT_ETOA(v.s)); }},
    {"SLOT_TIME_NS", [](const Vars& v) { return unsigned(BG_SLOT_TIME_NS(v.s)); }},
    {"TEMPLATE[s][j]", [](const Vars& v) { return unsigned(BG_TEMPLATE(v.s, v.j)); }},
    REG(NOTCH_LINK), REG(NOTCH_CLIP2), REG(NOTCH_PHASE_DLY2), REG(NOTCH_GROUP_DLY2),
    {"NOTCH_CFG[2][i]", [](const Vars& v) { return unsigned(BG_NOTCH_CFG2(v.i)); }},
    {"NOTCH_FREQ[2][i]", [](const Vars& v) { return unsigned(BG_NOTCH_FREQ2(v.i)); }},
    REG(NULL_MODE), REG(NULL_BLOCK), REG(NULL_LOAD), REG(NULL_AVG), REG(NULL_MIN), REG(NULL_GATE),
    REG(NULL_STATUS), REG(NULL_LAST), REG(NULL_SAT_COUNT), REG(NULL_SKIP_COUNT),
    REG(NULL_FALLBACK_COUNT), REG(NULL_PUB_COUNT), REG(NULL_SNAP),
    {"NULL_R[i]", [](const Vars& v) { return unsigned(BG_NULL_R(v.i)); }},
    REG(NULL_M_DIAG01), REG(NULL_M_DIAG2),
    {"NULL_M_OFF[i]", [](const Vars& v) { return unsigned(BG_NULL_M_OFF(v.i)); }},
    REG(NULL_M_LAST),
    {"WEIGHT2", [](const Vars& v) { return unsigned(BG_WEIGHT2(v.s)); }},
    {"SLOT_U_RE[l]", [](const Vars& v) { return unsigned(BG_SLOT_U_RE(v.s, v.l)); }},
    {"SLOT_U_IM[l]", [](const Vars& v) { return unsigned(BG_SLOT_U_IM(v.s, v.l)); }},
    {"SLOT_NULL", [](const Vars& v) { return unsigned(BG_SLOT_NULL(v.s)); }},
};

}  // namespace

int main() {
  std::ifstream file("doc/interface.rst");
  if (!file) {
    printf("FAIL regs_header: doc/interface.rst not found\n");
    return 1;
  }
  std::stringstream text;
  text << file.rdbuf();
  const std::string doc = text.str();

  // Register rows: the offset cell, then the name cell on the next line
  const std::regex row(R"(\* - (0x[0-9A-Fa-f]+[^\n]*)\n\s+- ``([^`]+)``)");
  const unsigned samples[] = {0, 1, 2, 7, 31};
  unsigned rows = 0, errors = 0;
  std::map<std::string, bool> seen;
  for (auto it = std::sregex_iterator(doc.begin(), doc.end(), row); it != std::sregex_iterator(); ++it) {
    const std::string offset = (*it)[1], name = (*it)[2];
    rows++;
    auto h = kHeader.find(name);
    if (h == kHeader.end()) {
      printf("ERROR %s (%s): no macro in the header\n", name.c_str(), offset.c_str());
      errors++;
      continue;
    }
    seen[name] = true;
    bool going = true;  // first difference of a row only
    for (unsigned a : samples)
      for (unsigned b : samples) {
        if (!going) break;
        Vars v;
        v.i = v.j = v.s = a;
        v.l = b & 1;
        if (name.find("[s][j]") != std::string::npos) v.j = b;
        unsigned want = 0;
        if (!Expr(offset, v).eval(&want)) {
          printf("ERROR %s: offset %s not understood\n", name.c_str(), offset.c_str());
          errors++;
          going = false;
          continue;
        }
        unsigned got = h->second(v);
        if (got != want) {
          printf("ERROR %s: header 0x%04x, map 0x%04x (i=%u j=%u l=%u s=%u)\n", name.c_str(), got, want,
                 v.i, v.j, v.l, v.s);
          errors++;
          going = false;
        }
      }
  }
  for (auto& h : kHeader)
    if (!seen.count(h.first)) {
      printf("ERROR %s: in the header list but no row of the map\n", h.first.c_str());
      errors++;
    }
  printf("regs_header: %u rows of the register map, %zu header offsets\n", rows, kHeader.size());
  if (rows == 0 || errors) {
    printf("FAIL regs_header: %u errors\n", errors);
    return 1;
  }
  printf("PASS regs_header\n");
  return 0;
}

// Reference model of bg_host's software-visible behaviour for the unit tests, written from the
// interface specification and the bg_host unit section. The testbench calls it through DPI-C.
#include <cstdint>
#include <cstring>
#include <map>
#include <string>
#include <vector>

namespace {

enum class Kind { kRw, kConst, kHw, kWo, kW1c, kCounter };

struct Reg {
  uint32_t mask;   // writable (RW) or readable bits
  uint32_t reset;  // reset value
  Kind kind;
  int unit;        // 0 always built, 1 notch bank, 2 data pulses, 3 E channel, 4 E notches
  uint32_t value;
};

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;
constexpr uint64_t kNsPerSecond = 1000000000ull;

struct Model {
  bool notch_en = true;
  bool cancel_en = true;
  bool ppm_en = true;
  bool e_en = true;
  int num_slots = 32;
  int fold_log2 = 14;
  std::map<uint32_t, Reg> regs;

  // Hardware-side state
  uint64_t sample = 0;
  uint32_t sample_hi = 0;
  uint64_t now_sec = 0;
  uint32_t now_ns = 0, now_frac = 0;
  uint32_t snap_sec_lo = 0, snap_sec_hi = 0, snap_ns = 0, snap_frac = 0;
  bool slew_active = false;
  bool stepped = false;
  uint32_t notch_freq[3][8] = {};
  uint32_t notch_dly[6] = {};
  uint32_t notch_clip = 0;
  uint32_t notch_clip2 = 0;

  // Nulling status as driven on the status port, the last publication and the snapshot
  uint32_t null_r[9] = {};
  uint32_t null_m[6] = {};  // DIAG01, DIAG2 with ident and sat, M_OFF 0 to 2, m_last
  uint32_t null_exp = 0;    // NULL_STATUS [19:8] as driven: sm and sr
  uint32_t null_last_flags = 0, null_last_m = 0;
  uint32_t snap_r[9] = {}, snap_m[6] = {};

  // E channel weights and the weights of each slot's last group
  uint32_t weight2[32] = {};
  bool wgt_seen[32] = {};
  uint32_t wgt_words[32][7] = {};
  int last_tb_cmd = -1;

  // Interrupts and slots
  uint32_t irq_sticky = 0;
  uint32_t lock_event = 0, slip_event = 0, commit_err = 0, lock_state = 0;
  uint32_t pending = 0, enabled = 0;
  uint32_t shadow[32][16] = {};
  bool status_seen[32] = {};
  uint32_t status_words[32][6] = {};
  bool ring_stopped = false;
  uint32_t ring_wr = 0;

  // Acquisition status as driven by the testbench, and the handoff
  uint32_t acq_status = 0;
  uint32_t peak_words[8][4] = {};
  uint32_t peak_info[5] = {};
  uint32_t configured = 0;
  bool ho_busy = false;
  int ho_slot = 0;
  uint32_t ho_request = 0;
  uint32_t ho_status = 0;  // HANDOFF_STATUS without the busy bit

  // RING_THRESH is set in every cycle the fill is at or above a non-zero threshold
  void update_thresh() {
    uint32_t thresh = regs.at(0x318).value;
    if (thresh != 0 && ring_wr - regs.at(0x314).value >= thresh) irq_sticky |= 1u << 2;
  }

  void add(uint32_t addr, uint32_t mask, uint32_t reset, Kind kind, int unit = 0) {
    regs[addr] = Reg{mask, reset, kind, unit, reset};
  }

  void build() {
    regs.clear();
    add(0x000, 0xFFFFFFFF, 0x42474C4E, Kind::kConst);
    add(0x004, 0xFFFFFFFF, 0x00010001, Kind::kConst);
    uint32_t build_word = (notch_en ? 1u : 0u) | (cancel_en ? 2u : 0u) | (ppm_en ? 4u : 0u) |
                          (e_en ? 8u : 0u) | (uint32_t(num_slots) << 8) |
                          (uint32_t(fold_log2) << 16);
    add(0x008, 0xFFFFFFFF, build_word, Kind::kConst);
    add(0x010, 0x3, 0, Kind::kRw);
    add(0x014, 0x3FF, 320, Kind::kRw);
    add(0x018, 0xFFF, 0, Kind::kRw);
    add(0x01C, 0xF, 10, Kind::kRw);
    add(0x020, 0, 0, Kind::kHw);
    add(0x024, 0, 0, Kind::kHw);
    add(0x028, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x02C, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x030, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x034, 0xFFFFFF, 2000, Kind::kRw);
    add(0x038, cancel_en ? 0x1FFFF : 0xFFFF, 0, Kind::kRw);
    // Time base and PPS
    add(0x100, 0, 0, Kind::kWo);
    add(0x104, 0xFFFFFFFF, 0x20000000, Kind::kRw);
    add(0x108, 0xFFFF, 3, Kind::kRw);
    add(0x110, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x114, 0xFFFF, 0, Kind::kRw);
    add(0x118, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x11C, 0xFFFF, 0, Kind::kRw);
    add(0x120, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x124, 0xFFFF, 0, Kind::kRw);
    add(0x128, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x12C, 0xFFFF, 0, Kind::kRw);
    add(0x130, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x134, 0, 0, Kind::kHw);
    for (uint32_t a = 0x140; a <= 0x14C; a += 4) add(a, 0, 0, Kind::kHw);
    add(0x150, 0x1, 0, Kind::kRw);
    add(0x154, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x158, 0xFFFF, 0, Kind::kRw);
    add(0x15C, 0xFFFFFF, 3200000, Kind::kRw);
    add(0x160, 0xFFFFFFFF, 0, Kind::kCounter);
    // Interrupts
    add(0x200, 0, 0, Kind::kHw);
    add(0x204, 0x1FFF, 0, Kind::kRw);
    add(0x208, 0, 0, Kind::kHw);
    add(0x20C, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x210, 0, 0, Kind::kHw);
    add(0x214, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x218, 0, 0, Kind::kHw);
    add(0x21C, 0, 0, Kind::kHw);
    // Ring writer registers that software owns; the others are checked by the ring test
    add(0x300, 0xFFFFFFE0, 0, Kind::kRw);
    add(0x304, 0xFF, 0, Kind::kRw);
    add(0x308, 0x1F, 1, Kind::kRw);
    add(0x30C, 0x1, 0, Kind::kRw);
    add(0x310, 0, 0, Kind::kHw);
    add(0x314, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x318, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x31C, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x320, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x324, 0xFFFFFFFF, 0, Kind::kCounter);
    add(0x328, 0, 0, Kind::kHw);
    // Acquisition: START, STOP and REARM read 0
    add(0x400, 0x300, 0, Kind::kRw);
    add(0x404, 0xFFFFFF, 0, Kind::kRw);
    add(0x408, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x40C, 0x7F, 0, Kind::kRw);
    add(0x410, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x414, 0xFFFFFFFF, 0, Kind::kRw);
    add(0x418, 0, 0, Kind::kHw);
    add(0x41C, 0xFFFF001F, 0, Kind::kRw);
    for (uint32_t j = 0; j < 16; ++j) add(0x440 + 4 * j, 0xFFFFFFFF, 0, Kind::kRw);
    for (uint32_t a = 0x480; a < 0x500; a += 4) add(a, 0, 0, Kind::kHw);
    for (uint32_t a = 0x500; a <= 0x510; a += 4) add(a, 0, 0, Kind::kHw);
    add(0x520, 0, 0, Kind::kWo);
    add(0x524, 0xFFFFFF, 2200, Kind::kRw);
    add(0x528, 0, 0, Kind::kHw);
    // Notch bank
    add(0x600, 0xF1, 0, Kind::kRw, 1);
    add(0x604, 0, 0, Kind::kHw, 1);
    for (uint32_t k = 0; k < 16; ++k) {
      add(0x640 + 8 * k, 0xFFFFFF73, 0, Kind::kRw, 1);
      add(0x644 + 8 * k, 0, 0, Kind::kHw, 1);
    }
    for (uint32_t a = 0x6F0; a <= 0x6FC; a += 4) add(a, 0, 0, Kind::kHw, 1);
    add(0x608, 0x1, 0, Kind::kRw, 4);
    // E channel notches
    add(0xA04, 0, 0, Kind::kHw, 4);
    for (uint32_t i = 0; i < 8; ++i) {
      add(0xA40 + 8 * i, 0xFFFFFF73, 0, Kind::kRw, 4);
      add(0xA44 + 8 * i, 0, 0, Kind::kHw, 4);
    }
    add(0xAF0, 0, 0, Kind::kHw, 4);
    add(0xAF8, 0, 0, Kind::kHw, 4);
    // Adaptive nulling, with the reset values of the interface table
    add(0x900, 0x3, 0, Kind::kRw, 3);
    add(0x904, 0xF1F, (2u << 8) | 12u, Kind::kRw, 3);
    add(0x908, 0x3F0F, (16u << 8) | 8u, Kind::kRw, 3);
    add(0x90C, 0xF, 4, Kind::kRw, 3);
    add(0x910, 0x1FFFF, 128, Kind::kRw, 3);
    add(0x914, 0x8FFFFFFF, (1u << 31) | (400u << 16), Kind::kRw, 3);
    add(0x918, 0, 0, Kind::kHw, 3);
    add(0x91C, 0, 0, Kind::kHw, 3);
    for (uint32_t a = 0x920; a <= 0x92C; a += 4) add(a, 0xFFFFFFFF, 0, Kind::kCounter, 3);
    add(0x930, 0, 0, Kind::kWo, 3);
    for (uint32_t a = 0x940; a <= 0x960; a += 4) add(a, 0, 0, Kind::kHw, 3);
    for (uint32_t a = 0x970; a <= 0x984; a += 4) add(a, 0, 0, Kind::kHw, 3);
    // Data pulses and ECD weights
    add(0x700, 0xF, 0, Kind::kRw, 2);
    for (uint32_t i = 0; i < 8; ++i) add(0x720 + 4 * i, 0xFFFF, 0, Kind::kRw, 2);
    for (uint32_t j = 0; j < 32; ++j) add(0x800 + 4 * j, 0xFFFF, 0, Kind::kRw);
  }

  void reset() {
    build();
    sample_hi = 0;
    snap_sec_lo = snap_sec_hi = snap_ns = snap_frac = 0;
    stepped = false;
    irq_sticky = 0;
    lock_event = slip_event = commit_err = lock_state = 0;
    pending = enabled = 0;
    std::memset(status_seen, 0, sizeof(status_seen));
    ring_stopped = false;
    ring_wr = 0;
    sample = 0;
    last_tb_cmd = -1;
    configured = 0;
    ho_busy = false;
    ho_slot = 0;
    ho_status = 0;
    null_last_flags = null_last_m = 0;
    std::memset(snap_r, 0, sizeof(snap_r));
    std::memset(snap_m, 0, sizeof(snap_m));
    std::memset(weight2, 0, sizeof(weight2));
    std::memset(wgt_seen, 0, sizeof(wgt_seen));
  }

  bool unit_built(int unit) const {
    return unit == 0 || (unit == 1 && notch_en) || (unit == 2 && ppm_en) || (unit == 3 && e_en) ||
           (unit == 4 && notch_en && e_en);
  }

  uint32_t& val(uint32_t addr) { return regs.at(addr).value; }

  uint32_t irq_status() const {
    uint32_t s = irq_sticky & ~3u;
    if (lock_event & regs.at(0x20C).value) s |= 1;
    if (slip_event & regs.at(0x214).value) s |= 2;
    return s;
  }

  // Time-base command check, from the TB_CMD row
  bool tb_cmd_ok(uint32_t data, int* which) {
    uint32_t bits = data & 0x1F;
    int count = 0;
    for (int b = 0; b < 5; ++b) {
      if (bits >> b & 1) {
        ++count;
        *which = b;
      }
    }
    if (count != 1) return false;
    if (*which == 0 && val(0x118) >= kNsPerSecond) return false;
    if (*which == 1) {
      // step in 2^-16 ns as a signed 48-bit number
      int64_t step = int64_t(int32_t(val(0x120))) * 65536 + int64_t(val(0x124) & 0xFFFF);
      int64_t limit = int64_t(kNsPerSecond) * 65536;
      if (step >= limit || step <= -limit) return false;
    }
    return true;
  }

  uint32_t write(uint32_t addr, uint32_t data, uint32_t strb) {
    uint32_t resp = write_reg(addr, data, strb);
    update_thresh();
    return resp;
  }

  uint32_t write_reg(uint32_t addr, uint32_t data, uint32_t strb) {
    if ((addr & 3) != 0 || strb != 0xF) return kSlvErr;
    // Slots
    if (addr >= 0x1000 && addr < 0x1800) {
      uint32_t slot = (addr - 0x1000) / 64, word = (addr / 4) % 16;
      if (int(slot) >= num_slots) return kSlvErr;
      if (pending >> slot & 1) return kSlvErr;
      if (ho_busy && int(slot) == ho_slot) return kSlvErr;
      // word 15 keeps its canceller fields only in a build with the canceller
      if (word == 15 && !cancel_en) data &= 0x0000FEFFu;
      shadow[slot][word] = data;
      configured |= 1u << slot;
      return kOkay;
    }
    if (addr >= 0x3000 && addr < 0x3100) {
      uint32_t slot = (addr - 0x3000) / 4;
      if (addr >= 0x3080 || int(slot) >= num_slots) return kSlvErr;
      if (pending >> slot & 1) return kSlvErr;
      if (ho_busy && int(slot) == ho_slot) return kSlvErr;
      // without the E channel the write is ignored and does not configure the slot
      if (e_en) {
        weight2[slot] = data;
        configured |= 1u << slot;
      }
      return kOkay;
    }
    if (addr >= 0x2400 && addr < 0x2800) {
      uint32_t slot = (addr - 0x2400) / 32, word = (addr % 32) / 4;
      if (int(slot) >= num_slots || word > 6) return kSlvErr;
      return kOkay;
    }
    if (addr == 0x1800) {
      uint32_t bits = data & slot_mask();
      if (ho_busy && (bits >> ho_slot & 1)) return kSlvErr;
      pending |= bits;
      return kOkay;
    }
    if (addr == 0x1804) return kOkay;
    if (addr >= 0x2000 && addr < 0x2400) {
      uint32_t slot = (addr - 0x2000) / 32, word = (addr % 32) / 4;
      if (int(slot) >= num_slots || word > 5) return kSlvErr;
      return kOkay;
    }
    if (addr >= 0x4000 && addr < 0x6000) return kSlvErr;  // template: handled by the testbench
    auto it = regs.find(addr);
    if (it == regs.end()) return kSlvErr;
    Reg& r = it->second;
    if (!unit_built(r.unit)) return kOkay;
    // Refusals
    if (addr == 0x014 && (data < 32 || data > 1023)) return kSlvErr;
    if (addr == 0x018 && (val(0x010) & 1)) return kSlvErr;
    if (addr == 0x154 && data >= kNsPerSecond) return kSlvErr;
    if (addr == 0x15C && (data & 0xFFFFFF) == 0) return kSlvErr;
    if ((addr == 0x300 || addr == 0x304 || addr == 0x308) && (val(0x30C) & 1)) return kSlvErr;
    if (addr == 0x308 && (data == 0 || data > 20)) return kSlvErr;
    if (addr == 0x520) {
      handoff_write(data);
      return kOkay;
    }
    if (addr == 0x100) {
      int which = -1;
      if (!tb_cmd_ok(data, &which)) return kSlvErr;
      last_tb_cmd = which;
      return kOkay;
    }
    if (addr == 0x900 && (data & 3) == 3) return kSlvErr;
    if (addr == 0x904 && ((data & 0x1F) < 8 || (data & 0x1F) > 16)) return kSlvErr;
    if (addr == 0x930) {
      std::memcpy(snap_r, null_r, sizeof(snap_r));
      std::memcpy(snap_m, null_m, sizeof(snap_m));
      return kOkay;
    }
    switch (r.kind) {
      case Kind::kRw: r.value = data & r.mask; break;
      case Kind::kCounter: r.value = 0; break;
      default: break;
    }
    if (addr == 0x200) irq_sticky &= ~(data & ~3u);
    if (addr == 0x208) lock_event &= ~data;
    if (addr == 0x210) slip_event &= ~data;
    if (addr == 0x218) commit_err &= ~data;
    if (addr == 0x30C && (data & 1)) ring_stopped = false;
    return kOkay;
  }

  // Host checks of a HANDOFF write, from the handoff sequence
  void handoff_write(uint32_t data) {
    int slot = int(data >> 24 & 0x1F);
    bool ok = !ho_busy && slot < num_slots && !(enabled >> slot & 1) && !(pending >> slot & 1) &&
              (configured >> slot & 1);
    ho_status = uint32_t(slot) << 8 | (ok ? 0u : 2u);
    if (ok) {
      ho_busy = true;
      ho_slot = slot;
      ho_request = data;
    } else {
      irq_sticky |= 1u << 10;
    }
  }

  // Answer of the acquisition unit; returns the slot's CTRL word after an accepted handoff
  void handoff_answer(bool ok, uint64_t start, uint32_t frac, uint32_t code) {
    ho_busy = false;
    if (!ok) {
      ho_status = uint32_t(ho_slot) << 8 | 2u | (1u << 3);
      irq_sticky |= 1u << 10;
      return;
    }
    uint32_t* w = shadow[ho_slot];
    w[0] |= 1;
    w[1] = uint32_t(start);
    w[2] = uint32_t(start >> 32);
    w[3] = frac;
    w[7] = code;
    pending |= 1u << ho_slot;
    ho_status = uint32_t(ho_slot) << 8 | 4u;
  }

  uint32_t slot_mask() const {
    return num_slots >= 32 ? 0xFFFFFFFFu : ((1u << num_slots) - 1);
  }

  uint32_t read(uint32_t addr, uint32_t* data) {
    update_thresh();
    *data = 0;
    if ((addr & 3) != 0) return kSlvErr;
    if (addr >= 0x1000 && addr < 0x1800) {
      uint32_t slot = (addr - 0x1000) / 64, word = (addr / 4) % 16;
      if (int(slot) >= num_slots) return kSlvErr;
      *data = shadow[slot][word];
      return kOkay;
    }
    if (addr == 0x1800) {
      *data = pending;
      return kOkay;
    }
    if (addr == 0x1804) {
      *data = enabled;
      return kOkay;
    }
    if (addr >= 0x2000 && addr < 0x2400) {
      uint32_t slot = (addr - 0x2000) / 32, word = (addr % 32) / 4;
      if (int(slot) >= num_slots || word > 5) return kSlvErr;
      uint32_t v = status_seen[slot] ? status_words[slot][word] : 0;
      if (word == 0) v = (v & ~3u) | (enabled >> slot & 1) | ((lock_state >> slot & 1) << 1);
      *data = v;
      return kOkay;
    }
    if (addr >= 0x2400 && addr < 0x2800) {
      uint32_t slot = (addr - 0x2400) / 32, word = (addr % 32) / 4;
      if (int(slot) >= num_slots || word > 6) return kSlvErr;
      *data = (e_en && wgt_seen[slot]) ? wgt_words[slot][word] : 0;
      return kOkay;
    }
    if (addr >= 0x3000 && addr < 0x3100) {
      uint32_t slot = (addr - 0x3000) / 4;
      if (addr >= 0x3080 || int(slot) >= num_slots) return kSlvErr;
      *data = e_en ? weight2[slot] : 0;
      return kOkay;
    }
    if (addr >= 0x4000 && addr < 0x6000) return kSlvErr;
    auto it = regs.find(addr);
    if (it == regs.end()) return kSlvErr;
    const Reg& r = it->second;
    if (!unit_built(r.unit)) return kOkay;
    switch (r.kind) {
      case Kind::kRw:
      case Kind::kConst:
      case Kind::kCounter: *data = r.value; break;
      case Kind::kWo: *data = 0; break;
      case Kind::kW1c:
      case Kind::kHw: *data = hw_read(addr); break;
    }
    return kOkay;
  }

  uint32_t hw_read(uint32_t addr) {
    switch (addr) {
      case 0x020:
        sample_hi = uint32_t(sample >> 32);
        return uint32_t(sample);
      case 0x024: return sample_hi;
      case 0x134: {
        uint32_t v = (slew_active ? 1u : 0u) | (stepped ? 2u : 0u);
        stepped = false;
        return v;
      }
      case 0x140:
        snap_sec_lo = uint32_t(now_sec);
        snap_sec_hi = uint32_t(now_sec >> 32) & 0xFFFF;
        snap_ns = now_ns;
        snap_frac = now_frac & 0xFFFF;
        return snap_sec_lo;
      case 0x144: return snap_sec_hi;
      case 0x148: return snap_ns;
      case 0x14C: return snap_frac;
      case 0x200: return irq_status();
      case 0x208: return lock_event;
      case 0x210: return slip_event;
      case 0x218: return commit_err;
      case 0x21C: return lock_state;
      case 0x310: return 0;
      case 0x328: return (val(0x30C) & 1) && !ring_stopped ? 1u : (ring_stopped ? 2u : 0u);
      case 0x418: return acq_status;
      case 0x500: return peak_info[0];
      case 0x504: return peak_info[1];
      case 0x508: return peak_info[2];
      case 0x50C: return peak_info[3];
      case 0x510: return peak_info[4];
      case 0x528: return ho_status | (ho_busy ? 1u : 0u);
      case 0x604: return notch_clip;
      case 0x6F0: return notch_dly[0];
      case 0x6F4: return notch_dly[1];
      case 0x6F8: return notch_dly[2];
      case 0x6FC: return notch_dly[3];
      case 0xA04: return notch_clip2;
      case 0xAF0: return notch_dly[4];
      case 0xAF8: return notch_dly[5];
      case 0x918: return null_exp | null_last_flags;
      case 0x91C: return null_last_m;
      default:
        if (addr >= 0x940 && addr <= 0x960) return snap_r[(addr - 0x940) / 4];
        if (addr >= 0x970 && addr <= 0x984) return snap_m[(addr - 0x970) / 4];
        if (addr >= 0xA44 && addr < 0xA80) return notch_freq[2][(addr - 0xA44) / 8] & 0x3FFFF;
        if (addr >= 0x480 && addr < 0x500) return peak_words[(addr - 0x480) / 16][(addr / 4) % 4];
        if (addr >= 0x644 && addr < 0x6C0 && (addr % 8) == 4) {
          uint32_t k = (addr - 0x644) / 8;
          return notch_freq[k / 8][k % 8] & 0x3FFFF;
        }
        return 0;
    }
  }

  static uint32_t sat_add(uint32_t a, uint32_t b) {
    uint64_t s = uint64_t(a) + b;
    return s > 0xFFFFFFFFull ? 0xFFFFFFFFu : uint32_t(s);
  }

  // Commit check, from the Commit rules
  int commit(int slot, uint64_t n) {
    if (!(pending >> slot & 1)) return -1;
    const uint32_t* w = shadow[slot];
    uint32_t p = (w[0] >> 16) & 0x1F;
    uint32_t s = w[6] & 0xFFFF;
    uint32_t g = w[4] & 0xFFFFFF;
    uint32_t t = (w[8] >> 8) & 0x7F;
    bool ok = p >= 1 && p <= 16 && s >= 320 && (s % 4) == 0 && t <= 64;
    if (ok && uint64_t(g) < uint64_t(p - 1) * s + 2000) ok = false;
    bool enabling = (w[0] & 1) && (!(enabled >> slot & 1) || (w[0] & 2));
    if (enabling) {
      uint64_t start = (uint64_t(w[2]) << 32) | w[1];
      int64_t d = int64_t(start - n);
      int64_t lead = int64_t(val(0x034));
      if (d < lead || d > (int64_t(1) << 30)) ok = false;
    }
    pending &= ~(1u << slot);
    if (ok) {
      enabled = (enabled & ~(1u << slot)) | ((w[0] & 1u) << slot);
      return 1;
    }
    commit_err |= 1u << slot;
    irq_sticky |= 1u << 9;
    return 0;
  }

  void group_record(int slot, int lock, int slip, uint32_t seq, uint32_t cycle, uint32_t snr,
                    uint32_t ecd, uint32_t ctoa, uint32_t etoa, uint32_t time_ns) {
    if (slot >= num_slots) return;
    status_seen[slot] = true;
    status_words[slot][0] = ((seq & 0xFFFF) << 16) | ((cycle & 0xFF) << 8);
    status_words[slot][1] = snr & 0xFFFF;
    status_words[slot][2] = ecd & 0xFFFF;
    status_words[slot][3] = ctoa;
    status_words[slot][4] = etoa;
    status_words[slot][5] = time_ns;
    if (((lock_state >> slot) & 1) != uint32_t(lock & 1)) {
      lock_event |= 1u << slot;
      lock_state ^= 1u << slot;
    }
    if (slip) slip_event |= 1u << slot;
  }
};

Model g_model;

}  // namespace

extern "C" {

void hm_config(int notch_en, int cancel_en, int ppm_en, int e_en, int num_slots, int fold_log2) {
  g_model.notch_en = notch_en;
  g_model.e_en = e_en;
  g_model.cancel_en = cancel_en;
  g_model.ppm_en = ppm_en;
  g_model.num_slots = num_slots;
  g_model.fold_log2 = fold_log2;
  g_model.reset();
}

void hm_reset() { g_model.reset(); }

int hm_write(int addr, int data, int strb) {
  return int(g_model.write(uint32_t(addr) & 0xFFFF, uint32_t(data), uint32_t(strb)));
}

int hm_read(int addr, int* data) {
  uint32_t d = 0;
  int resp = int(g_model.read(uint32_t(addr) & 0xFFFF, &d));
  *data = int(d);
  return resp;
}

// Which time-base strobe the last accepted TB_CMD write makes (-1 none), cleared by the call
int hm_take_tb_cmd() {
  int w = g_model.last_tb_cmd;
  g_model.last_tb_cmd = -1;
  return w;
}

void hm_set_sample(long long n) { g_model.sample = uint64_t(n); }

void hm_set_time(long long sec, int ns, int frac, int slew_active) {
  g_model.now_sec = uint64_t(sec) & 0xFFFFFFFFFFFFull;
  g_model.now_ns = uint32_t(ns);
  g_model.now_frac = uint32_t(frac) & 0xFFFF;
  g_model.slew_active = slew_active != 0;
}

void hm_stepped() { g_model.stepped = true; }

// Adapted frequency in [15:0], the limit flag in bit 16 and the guard flag in bit 17
void hm_set_notch(int loop, int index, int freq) {  // loop 2 is the E channel
  g_model.notch_freq[loop][index] = uint32_t(freq) & 0x3FFFF;
}

void hm_set_notch_clip(int loop0, int loop1) {
  g_model.notch_clip = (uint32_t(loop0) & 0xFFFF) | (uint32_t(loop1) & 0xFFFF) << 16;
}

// 0 to 5: phase delay of loops 0, 1, group delay of loops 0, 1, phase and group delay of channel 2
void hm_set_notch_dly(int which, int value) { g_model.notch_dly[which] = uint32_t(value); }

void hm_set_notch_clip2(int clip) { g_model.notch_clip2 = uint32_t(clip) & 0xFFFF; }

// Nulling status port: R words as in NULL_R, the matrix words as in NULL_M_DIAG01 to NULL_M_LAST,
// and sm and sr
void hm_null_r(int index, int value) { g_model.null_r[index] = uint32_t(value); }

void hm_null_m(int index, int value) { g_model.null_m[index] = uint32_t(value); }

void hm_null_exp(int sm, int sr) {
  g_model.null_exp = (uint32_t(sm) & 0x3F) << 8 | (uint32_t(sr) & 0xF) << 16;
}

// One cycle of nulling events: a publication (with the matrix driven at that time), a saturated
// block, a skipped block and a fallback beat
void hm_null_events(int pub, int sat, int skip, int fallback) {
  auto& m = g_model;
  if (!m.e_en) return;
  if (pub) {
    m.null_last_flags = (m.null_m[1] >> 16) & 3;
    m.null_last_m = m.null_m[5];
  }
  m.val(0x920) = Model::sat_add(m.val(0x920), sat ? 1u : 0u);
  m.val(0x924) = Model::sat_add(m.val(0x924), skip ? 1u : 0u);
  m.val(0x928) = Model::sat_add(m.val(0x928), fallback ? 1u : 0u);
  m.val(0x92C) = Model::sat_add(m.val(0x92C), pub ? 1u : 0u);
}

// A weight beat: the six Q3.15 components (re and im of channels 0 to 2) and the flags
void hm_nullu(int slot, int adaptive, int fallback, int re0, int im0, int re1, int im1, int re2,
              int im2) {
  auto& m = g_model;
  if (slot >= m.num_slots) return;
  const int parts[6] = {re0, im0, re1, im1, re2, im2};
  m.wgt_seen[slot] = true;
  for (int k = 0; k < 6; ++k) {
    // 18-bit signed, sign-extended
    int32_t v = int32_t(uint32_t(parts[k]) << 14) >> 14;
    m.wgt_words[slot][k] = uint32_t(v);
  }
  m.wgt_words[slot][6] = uint32_t(adaptive & 1) | uint32_t(fallback & 1) << 1;
}

int hm_weight2(int slot) { return int(g_model.weight2[slot]); }

// One cycle of error pulses: counts of lost, adc and late bits, and whether any queue_full bit
void hm_errors(int lost, int adc, int late, int queue_full) {
  auto& m = g_model;
  m.val(0x028) = Model::sat_add(m.val(0x028), uint32_t(lost));
  m.val(0x02C) = Model::sat_add(m.val(0x02C), uint32_t(adc));
  m.val(0x030) = Model::sat_add(m.val(0x030), uint32_t(late));
  if (adc) m.irq_sticky |= 1u << 6;
  if (lost || queue_full) m.irq_sticky |= 1u << 7;
  if (late) m.irq_sticky |= 1u << 8;
}

void hm_set_counter(int addr, int value) { g_model.val(uint32_t(addr)) = uint32_t(value); }

void hm_irq_set(int bits) { g_model.irq_sticky |= uint32_t(bits) & ~3u; }

int hm_commit(int slot, long long n) { return g_model.commit(slot, uint64_t(n)); }

int hm_shadow(int slot, int word) { return int(g_model.shadow[slot][word]); }

int hm_pending() { return int(g_model.pending); }

int hm_enabled() { return int(g_model.enabled); }

void hm_group_record(int slot, int lock, int slip, int seq, int cycle, int snr, int ecd, int ctoa,
                     int etoa, int time_ns) {
  g_model.group_record(slot, lock, slip, uint32_t(seq), uint32_t(cycle), uint32_t(snr),
                       uint32_t(ecd), uint32_t(ctoa), uint32_t(etoa), uint32_t(time_ns));
}

int hm_irq_status() { return int(g_model.irq_status()); }

int hm_irq_enable() { return int(g_model.val(0x204)); }

void hm_ring_stopped(int stopped) { g_model.ring_stopped = stopped != 0; }

void hm_ring_wr(int wr) { g_model.ring_wr = uint32_t(wr); }

// One cycle with this many PPS skip bits set
void hm_pps_skip(int count) {
  auto& m = g_model;
  m.val(0x160) = Model::sat_add(m.val(0x160), uint32_t(count));
  if (count) m.irq_sticky |= 1u << 11;
}

// Acquisition status fields as driven on acq_stat_i; the register words follow the acquisition
// register table
void hm_acq_status(int busy, int done, int err_depth, int pass) {
  g_model.acq_status = uint32_t(busy & 1) | uint32_t(done & 1) << 1 | uint32_t(err_depth & 1) << 2 |
                       uint32_t(pass & 0xFFFF) << 16;
}

void hm_acq_peak(int index, int valid, int code_set, int offset, long long energy) {
  uint32_t* w = g_model.peak_words[index];
  w[0] = uint32_t(offset) & 0x3FFFF;
  w[1] = uint32_t(code_set & 1) | uint32_t(valid & 1) << 1;
  w[2] = uint32_t(uint64_t(energy));
  w[3] = uint32_t(uint64_t(energy) >> 32);
}

void hm_acq_table(int pass, int gri, int gri_frac, long long origin) {
  uint32_t* p = g_model.peak_info;
  p[0] = uint32_t(pass) & 0xFFFF;
  p[1] = uint32_t(gri) & 0xFFFFFF;
  p[2] = uint32_t(gri_frac);
  p[3] = uint32_t(uint64_t(origin));
  p[4] = uint32_t(uint64_t(origin) >> 32);
}

void hm_acq_event(int done, int refused) {
  if (done) g_model.irq_sticky |= 1u << 5;
  if (refused) g_model.irq_sticky |= 1u << 12;
}

int hm_handoff_busy() { return g_model.ho_busy ? 1 : 0; }

int hm_handoff_request() { return int(g_model.ho_request); }

void hm_handoff_answer(int ok, long long start, int frac, int code) {
  g_model.handoff_answer(ok != 0, uint64_t(start), uint32_t(frac), uint32_t(code));
}

int hm_configured() { return int(g_model.configured); }

}  // extern "C"

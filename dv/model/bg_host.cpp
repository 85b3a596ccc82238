// Register file of the reference model (interface specification, register map)

#include <cstdio>

#include "bg_model_impl.h"

using namespace bgm;

uint32_t BgModel::Impl::irq_status_view() const {
  uint32_t s = irq_status & ~(kIrqLock | kIrqSlip);
  if (lock_event & lock_mask) s |= kIrqLock;
  if (slip_event & slip_mask) s |= kIrqSlip;
  return s;
}

static uint32_t slot_mask(unsigned n) { return n >= 32 ? 0xFFFFFFFFu : ((1u << n) - 1); }

bool BgModel::Impl::known(uint16_t addr) const {
  // ring writer state follows the memory's timing; the testbench's ring scoreboard checks it
  if (addr == 0x310 || addr == 0x31C || addr == 0x320 || addr == 0x324 || addr == 0x328) return false;
  return true;
}

int BgModel::Impl::read(uint16_t addr, uint32_t* data) {
  *data = 0;
  if (addr & 3) return kSlverr;
  const uint32_t smask = slot_mask(cfg.num_slots);

  // time base
  if (addr == 0x160) {
    *data = pps_skip_count;
    return kOkay;
  }
  if (addr >= 0x100 && addr < 0x200) return tb.reg_read(addr, data);
  if ((addr >= 0x6F0 && addr < 0x700) || (addr >= 0xAF0 && addr < 0xB00)) notch_advance();
  if (addr >= 0x900 && addr < 0xA00) return null_read(addr, data);

  switch (addr) {
    case 0x000: *data = 0x42474C4E; return kOkay;
    case 0x004: *data = 0x00010001; return kOkay;
    case 0x008: {
      unsigned lg = 0;
      while ((1u << lg) < cfg.fold_depth) lg++;
      *data = (cfg.notch_en ? 1u : 0u) | (cfg.cancel_en ? 2u : 0u) | (cfg.ppm_en ? 4u : 0u) | (cfg.e_en ? 8u : 0u) |
              ((cfg.num_slots & 0x7F) << 8) | ((lg & 0x1F) << 16);
      return kOkay;
    }
    case 0x010: *data = ctrl & 3; return kOkay;
    case 0x014: *data = div & 0x3FF; return kOkay;
    case 0x018: *data = adc_lat & 0xFFF; return kOkay;
    case 0x01C: *data = fe_ctrl & 0xF; return kOkay;
    case 0x020: {
      uint64_t last = strobes == 0 ? 0 : strobes - 1;
      sample_hi_latch = uint32_t(last >> 32);
      *data = uint32_t(last);
      return kOkay;
    }
    case 0x024: *data = sample_hi_latch; return kOkay;
    case 0x028: *data = lost_count; return kOkay;
    case 0x02C: *data = adc_err_count; return kOkay;
    case 0x030: *data = late_count; return kOkay;
    case 0x034: *data = start_lead & 0xFFFFFF; return kOkay;
    case 0x038: *data = xrate_ctrl & (cfg.cancel_en ? 0x1FFFFu : 0xFFFFu); return kOkay;

    // interrupts
    case 0x200: *data = irq_status_view(); return kOkay;
    case 0x204: *data = irq_enable; return kOkay;
    case 0x208: *data = lock_event & smask; return kOkay;
    case 0x20C: *data = lock_mask & smask; return kOkay;
    case 0x210: *data = slip_event & smask; return kOkay;
    case 0x214: *data = slip_mask & smask; return kOkay;
    case 0x218: *data = commit_err & smask; return kOkay;
    case 0x21C: *data = lock_state & smask; return kOkay;

    // ring
    case 0x300: *data = ring_base_lo & ~31u; return kOkay;
    case 0x304: *data = ring_base_hi; return kOkay;
    case 0x308: *data = ring_size; return kOkay;
    case 0x30C: *data = ring_ctrl & 1; return kOkay;
    case 0x310: *data = ring_wr; return kOkay;
    case 0x314: *data = ring_rd; return kOkay;
    case 0x318: *data = ring_thresh; return kOkay;
    case 0x31C: *data = ring_full_drop; return kOkay;
    case 0x320: *data = ring_ovf_drop; return kOkay;
    case 0x324: *data = ring_err_drop; return kOkay;
    case 0x328: *data = ((ring_ctrl & 1) && !ring_stopped ? 1u : 0u) | (ring_stopped ? 2u : 0u);
      return kOkay;

    // acquisition
    case 0x400: *data = acq_ctrl & 0x300; return kOkay;
    case 0x404: *data = acq_gri & 0xFFFFFF; return kOkay;
    case 0x408: *data = acq_gri_frac; return kOkay;
    case 0x40C: *data = acq_folds & 0x7F; return kOkay;
    case 0x410: *data = acq_code_m; return kOkay;
    case 0x414: *data = acq_code_s; return kOkay;
    case 0x418: *data = acq_status_word(); return kOkay;
    case 0x41C: *data = acq_pulses & 0xFFFF001Fu; return kOkay;
    case 0x500: *data = acq.table().pass; return kOkay;
    case 0x504: *data = acq.table().gri & 0xFFFFFF; return kOkay;
    case 0x508: *data = acq.table().gri_frac; return kOkay;
    case 0x50C: *data = uint32_t(acq.table().origin); return kOkay;
    case 0x510: *data = uint32_t(acq.table().origin >> 32); return kOkay;
    case 0x520: return kOkay;
    case 0x528: *data = handoff_status | (ho.active ? 1u : 0u); return kOkay;
    case 0x524: *data = handoff_lead & 0xFFFFFF; return kOkay;

    // notch
    case 0x600: *data = cfg.notch_en ? (notch_ctrl & 0xF1) : 0; return kOkay;
    case 0x604: *data = cfg.notch_en && !notch_stat.empty() ? notch_stat.back().clip : 0; return kOkay;
    case 0x6F0: *data = cfg.notch_en ? uint32_t(notch_pub.phase[0]) : 0; return kOkay;
    case 0x6F4: *data = cfg.notch_en ? uint32_t(notch_pub.phase[1]) : 0; return kOkay;
    case 0x6F8: *data = cfg.notch_en ? uint32_t(notch_pub.group[0]) : 0; return kOkay;
    case 0x6FC: *data = cfg.notch_en ? uint32_t(notch_pub.group[1]) : 0; return kOkay;
    case 0x608: *data = e_notch() && notch_link ? 1u : 0u; return kOkay;

    // E channel notches
    case 0xA04: *data = e_notch() && !notch_stat.empty() ? notch_stat.back().clip2 : 0; return kOkay;
    case 0xAF0: *data = e_notch() ? uint32_t(notch_pub.phase[2]) : 0; return kOkay;
    case 0xAF8: *data = e_notch() ? uint32_t(notch_pub.group[2]) : 0; return kOkay;

    // data pulses
    case 0x700: *data = cfg.ppm_en ? (ppm_ctrl & 0xF) : 0; return kOkay;

    // slots
    case 0x1800: {
      uint32_t p = 0;
      for (unsigned s = 0; s < cfg.num_slots; s++)
        if (slot[s].pending || pend_exact_now(s)) p |= 1u << s;
      *data = p;
      return kOkay;
    }
    case 0x1804: {
      uint32_t p = 0;
      for (unsigned s = 0; s < cfg.num_slots; s++)
        if (slot[s].enabled) p |= 1u << s;
      *data = p;
      return kOkay;
    }
    default: break;
  }

  if (addr >= 0x440 && addr < 0x480) {
    *data = acq_tap[(addr - 0x440) >> 2];
    return kOkay;
  }
  if (addr >= 0x480 && addr < 0x500) {
    const BgAcqPeak& p = acq.table().peaks[(addr - 0x480) >> 4];
    switch ((addr >> 2) & 3) {
      case 0: *data = p.valid ? p.offset : 0; break;
      case 1: *data = p.valid ? ((p.code_set ? 1u : 0u) | 2u) : 0; break;
      case 2: *data = p.valid ? uint32_t(p.energy) : 0; break;
      default: *data = p.valid ? uint32_t(p.energy >> 32) : 0; break;
    }
    return kOkay;
  }
  if (addr >= 0x640 && addr < 0x6C0) {
    unsigned k = (addr - 0x640) >> 3;
    if (!cfg.notch_en) return kOkay;
    if (addr & 4) {
      *data = notch_stat.empty() ? 0 : notch_stat.back().freq[k >> 3][k & 7];
      return kOkay;
    }
    *data = notch_cfg[k >> 3][k & 7] & 0xFFFFFF73u;
    return kOkay;
  }
  if (addr >= 0xA40 && addr < 0xA80) {
    const unsigned i = (addr - 0xA40) >> 3;
    if (!e_notch()) return kOkay;
    *data = (addr & 4) ? (notch_stat.empty() ? 0 : notch_stat.back().freq[2][i]) : (notch_cfg[2][i] & 0xFFFFFF73u);
    return kOkay;
  }
  if (addr >= 0x720 && addr < 0x740) {
    *data = cfg.ppm_en ? (ppm_offset[(addr - 0x720) >> 2] & 0xFFFF) : 0;
    return kOkay;
  }
  if (addr >= 0x3000 && addr < 0x3080) {
    const unsigned s = (addr - 0x3000) >> 2;
    if (s >= cfg.num_slots) return kSlverr;
    *data = cfg.e_en ? slot[s].shadow.weight2 : 0;
    return kOkay;
  }
  if (addr >= 0x2400 && addr < 0x2800) {
    const unsigned s = (addr - 0x2400) >> 5, w = (addr >> 2) & 7;
    if (s >= cfg.num_slots || w == 7) return kSlverr;
    const WeightStatus& ws = weight_status[s];
    if (!cfg.e_en || !ws.valid) return kOkay;
    if (w == 6) {
      *data = (ws.u.adaptive ? 1u : 0u) | (ws.u.fallback ? 2u : 0u);
    } else {
      const int32_t v = (w & 1) ? ws.u.u_im[w >> 1] : ws.u.u_re[w >> 1];
      *data = uint32_t(int32_t(uint32_t(v) << 14) >> 14);
    }
    return kOkay;
  }
  if (addr >= 0x800 && addr < 0x880) {
    unsigned k = (addr - 0x800) >> 2;
    *data = ecd_w[k >> 4][k & 15] & 0xFFFF;
    return kOkay;
  }
  if (addr >= 0x1000 && addr < 0x1800) {
    unsigned s = (addr - 0x1000) >> 6, w = (addr >> 2) & 15;
    if (s >= cfg.num_slots) return kSlverr;
    *data = slot[s].shadow.w[w];
    // the cancel fields of XRATE read 0 without the canceller
    if (w == 15 && !cfg.cancel_en) *data &= 0xFEFFu;
    return kOkay;
  }
  if (addr >= 0x2000 && addr < 0x2400) {
    unsigned s = (addr - 0x2000) >> 5, w = (addr >> 2) & 7;
    if (s >= cfg.num_slots) return kSlverr;
    const Slot& sl = slot[s];
    switch (w) {
      case 0:
        *data = (sl.st_valid ? (sl.st_state & 0xFFFFFF00u) : 0) | (sl.enabled ? 1u : 0u) |
                (((lock_state >> s) & 1) << 1);
        return kOkay;
      case 1: *data = sl.st_valid ? (sl.st_snr & 0xFFFF) : 0; return kOkay;
      case 2: *data = sl.st_valid ? (sl.st_ecd & 0xFFFF) : 0; return kOkay;
      case 3: *data = sl.st_valid ? sl.st_ctoa : 0; return kOkay;
      case 4: *data = sl.st_valid ? sl.st_etoa : 0; return kOkay;
      case 5: *data = sl.st_valid ? sl.st_time_ns : 0; return kOkay;
      default: return kSlverr;
    }
  }
  if (addr >= 0x4000 && addr < 0x6000) {
    unsigned s = (addr - 0x4000) >> 8, j = (addr >> 2) & 63;
    if (s >= cfg.num_slots) return kSlverr;
    *data = (uint32_t(uint16_t(slot[s].tmpl[j].im)) << 16) | uint16_t(slot[s].tmpl[j].re);
    return kOkay;
  }
  return kSlverr;
}

int BgModel::Impl::write(uint16_t addr, uint32_t data) {
  if (addr & 3) return kSlverr;
  const uint32_t smask = slot_mask(cfg.num_slots);

  if (addr == 0x160) {
    pps_skip_count = 0;
    return kOkay;
  }
  if (addr >= 0x100 && addr < 0x200) return tb.reg_write(addr, data);

  switch (addr) {
    case 0x000: case 0x004: case 0x008: return kOkay;
    case 0x010: ctrl = data & 3; return kOkay;
    case 0x014: {
      uint32_t v = data & 0x3FF;
      if (data > 1023 || v < 32) return kSlverr;
      div = v;
      return kOkay;
    }
    case 0x018:
      if (ctrl & 1) return kSlverr;
      adc_lat = data & 0xFFF;
      return kOkay;
    case 0x01C:
      fe_ctrl = data & 0xF;
      dc_changes.push_back({notch_now(), fe_ctrl});
      if (dc_changes.size() > 64) dc_changes.pop_front();
      return kOkay;
    case 0x020: case 0x024: return kOkay;
    case 0x028: lost_count = 0; return kOkay;
    case 0x02C: adc_err_count = 0; return kOkay;
    case 0x030: late_count = 0; return kOkay;
    case 0x034: start_lead = data & 0xFFFFFF; return kOkay;
    case 0x038: xrate_ctrl = data & (cfg.cancel_en ? 0x1FFFFu : 0xFFFFu); return kOkay;

    case 0x200: irq_status &= ~(data & kIrqAll & ~(kIrqLock | kIrqSlip)); return kOkay;
    case 0x204: irq_enable = data & kIrqAll; return kOkay;
    case 0x208: lock_event &= ~(data & smask); return kOkay;
    case 0x20C: lock_mask = data & smask; return kOkay;
    case 0x210: slip_event &= ~(data & smask); return kOkay;
    case 0x214: slip_mask = data & smask; return kOkay;
    case 0x218: commit_err &= ~(data & smask); return kOkay;
    case 0x21C: return kOkay;

    case 0x300:
      if (ring_ctrl & 1) return kSlverr;
      ring_base_lo = data & ~31u;
      return kOkay;
    case 0x304:
      if (ring_ctrl & 1) return kSlverr;
      ring_base_hi = cfg.axi_addr_w > 32 ? (data & ((1u << (cfg.axi_addr_w - 32)) - 1)) : 0;
      return kOkay;
    case 0x308:
      if ((ring_ctrl & 1) || data == 0 || data > 20) return kSlverr;
      ring_size = data;
      return kOkay;
    case 0x30C:
      if (data & 1) ring_stopped = false;
      ring_ctrl = data & 1;
      return kOkay;
    case 0x310: return kOkay;
    case 0x314:
      ring_rd = data;
      return kOkay;
    case 0x318: ring_thresh = data; return kOkay;
    case 0x31C: ring_full_drop = 0; return kOkay;
    case 0x320: ring_ovf_drop = 0; return kOkay;
    case 0x324: ring_err_drop = 0; return kOkay;
    case 0x328: return kOkay;

    case 0x400: acq_ctrl = data & 0x300; return kOkay;
    case 0x41C: acq_pulses = data & 0xFFFF001Fu; return kOkay;
    case 0x528: return kOkay;
    case 0x404: acq_gri = data & 0xFFFFFF; return kOkay;
    case 0x408: acq_gri_frac = data; return kOkay;
    case 0x40C: acq_folds = data & 0x7F; return kOkay;
    case 0x410: acq_code_m = data; return kOkay;
    case 0x414: acq_code_s = data; return kOkay;
    case 0x418: return kOkay;
    case 0x500: case 0x504: case 0x508: case 0x50C: case 0x510: return kOkay;
    case 0x520: return handoff(data);
    case 0x524: handoff_lead = data & 0xFFFFFF; return kOkay;

    case 0x600:
      if (cfg.notch_en) {
        notch_ctrl = data & 0xF1;
      }
      return kOkay;
    case 0x604: case 0x6F0: case 0x6F4: case 0x6F8: case 0x6FC: return kOkay;
    case 0x608:
      if (e_notch()) notch_link = data & 1;
      return kOkay;
    case 0xA04: case 0xAF0: case 0xAF8: return kOkay;
    case 0x700:
      if (cfg.ppm_en) ppm_ctrl = data & 0xF;
      return kOkay;

    case 0x1800: {
      for (unsigned s = 0; s < cfg.num_slots; s++)
        if (((data >> s) & 1) && !pend_exact_now(s)) slot[s].pending = true;
      return kOkay;
    }
    case 0x1804: return kOkay;
    default: break;
  }

  if (addr >= 0x440 && addr < 0x480) {
    acq_tap[(addr - 0x440) >> 2] = data;
    return kOkay;
  }
  if (addr >= 0x480 && addr < 0x500) return kOkay;
  if (addr >= 0x640 && addr < 0x6C0) {
    unsigned k = (addr - 0x640) >> 3;
    if (cfg.notch_en && !(addr & 4)) notch_cfg[k >> 3][k & 7] = data & 0xFFFFFF73u;
    return kOkay;
  }
  if (addr >= 0xA40 && addr < 0xA80) {
    if (e_notch() && !(addr & 4)) notch_cfg[2][(addr - 0xA40) >> 3] = data & 0xFFFFFF73u;
    return kOkay;
  }
  if (addr >= 0x900 && addr < 0xA00) return null_write(addr, data);
  if (addr >= 0x3000 && addr < 0x3080) {
    const unsigned s = (addr - 0x3000) >> 2;
    if (s >= cfg.num_slots) return kSlverr;
    if (slot[s].pending) return kSlverr;
    if (!cfg.e_en) return kOkay;
    slot[s].shadow.weight2 = data;
    return kOkay;
  }
  if (addr >= 0x2400 && addr < 0x2800) {
    const unsigned s = (addr - 0x2400) >> 5, w = (addr >> 2) & 7;
    return s >= cfg.num_slots || w == 7 ? kSlverr : kOkay;
  }
  if (addr >= 0x720 && addr < 0x740) {
    if (cfg.ppm_en) ppm_offset[(addr - 0x720) >> 2] = data & 0xFFFF;
    return kOkay;
  }
  if (addr >= 0x800 && addr < 0x880) {
    unsigned k = (addr - 0x800) >> 2;
    ecd_w[k >> 4][k & 15] = data & 0xFFFF;
    return kOkay;
  }
  if (addr >= 0x1000 && addr < 0x1800) {
    unsigned s = (addr - 0x1000) >> 6, w = (addr >> 2) & 15;
    if (s >= cfg.num_slots) return kSlverr;
    if (slot[s].pending) return kSlverr;
    slot[s].shadow.w[w] = data;
    return kOkay;
  }
  if (addr >= 0x2000 && addr < 0x2400) {
    unsigned s = (addr - 0x2000) >> 5, w = (addr >> 2) & 7;
    if (s >= cfg.num_slots || w > 5) return kSlverr;
    return kOkay;
  }
  if (addr >= 0x4000 && addr < 0x6000) {
    unsigned s = (addr - 0x4000) >> 8, j = (addr >> 2) & 63;
    if (s >= cfg.num_slots) return kSlverr;
    if (slot[s].enabled) return kSlverr;
    int16_t re = int16_t(uint16_t(data)), im = int16_t(uint16_t(data >> 16));
    if (re == -32768) re = -32767;
    if (im == -32768) im = -32767;
    slot[s].tmpl[j].re = re;
    slot[s].tmpl[j].im = im;
    return kOkay;
  }
  return kSlverr;
}

// Offsets of the nulling block that the interface lists; the others are unmapped in both builds
static bool null_mapped(uint16_t addr) {
  return (addr >= 0x900 && addr <= 0x930) || (addr >= 0x940 && addr <= 0x960) ||
         (addr >= 0x970 && addr <= 0x984);
}

// Adaptive nulling block (interface section "Adaptive nulling", host section "Nulling")
int BgModel::Impl::null_read(uint16_t addr, uint32_t* data) {
  *data = 0;
  if (!null_mapped(addr)) return kSlverr;
  if (!cfg.e_en) return kOkay;
  const BgNullCfg& c = null_cfg;
  const BgNullStat& p = null_snap;
  auto off = [](const BgCplx16& z) { return (uint32_t(uint16_t(z.im)) << 16) | uint16_t(z.re); };
  switch (addr) {
    case 0x900: *data = c.mode & 3; return kOkay;
    case 0x904: *data = (c.b & 0x1F) | ((c.shift & 15) << 8); return kOkay;
    case 0x908: *data = (c.l & 15) | ((c.den_e & 63) << 8); return kOkay;
    case 0x90C: *data = c.k & 15; return kOkay;
    case 0x910: *data = c.min & 0x1FFFF; return kOkay;
    case 0x914:
      *data = (c.thresh & 0xFFFF) | ((c.tail & 0xFFF) << 16) | (c.gate_en ? 0x80000000u : 0u);
      return kOkay;
    case 0x918:
      *data = null_status | ((uint32_t(null_stat.m_exp) & 63) << 8) | ((null_stat.r_exp & 15) << 16);
      return kOkay;
    case 0x91C: *data = null_last; return kOkay;
    case 0x920: *data = null_sat_count; return kOkay;
    case 0x924: *data = null_skip_count; return kOkay;
    case 0x928: *data = null_fallback_count; return kOkay;
    case 0x92C: *data = null_pub_count; return kOkay;
    case 0x930: return kOkay;
    case 0x970: *data = null_snap_valid ? (p.mat.diag[0] | (uint32_t(p.mat.diag[1]) << 16)) : 0; return kOkay;
    case 0x974:
      *data = null_snap_valid ? (p.mat.diag[2] | (p.mat.ident ? 0x10000u : 0u) | (p.mat.sat ? 0x20000u : 0u)) : 0;
      return kOkay;
    case 0x978: case 0x97C: case 0x980:
      *data = null_snap_valid ? off(p.mat.off[(addr - 0x978) >> 2]) : 0;
      return kOkay;
    case 0x984: *data = null_snap_valid ? p.mat.m_last : 0; return kOkay;
    default: break;
  }
  if (addr >= 0x940 && addr <= 0x960) {
    const unsigned i = (addr - 0x940) >> 2;
    if (!null_snap_valid) return kOkay;
    if (i < 3) *data = uint32_t(p.r_diag[i]);
    else *data = uint32_t((i & 1) ? p.r_off_re[(i - 3) >> 1] : p.r_off_im[(i - 3) >> 1]);
    return kOkay;
  }
  return kSlverr;
}

int BgModel::Impl::null_write(uint16_t addr, uint32_t data) {
  if (!null_mapped(addr)) return kSlverr;
  if (!cfg.e_en) return kOkay;
  BgNullCfg& c = null_cfg;
  switch (addr) {
    case 0x900:
      if ((data & 3) == 3) return kSlverr;
      c.mode = data & 3;
      break;
    case 0x904:
      if ((data & 0x1F) < 8 || (data & 0x1F) > 16) return kSlverr;
      c.b = data & 0x1F;
      c.shift = (data >> 8) & 15;
      break;
    case 0x908:
      c.l = data & 15;
      c.den_e = (data >> 8) & 63;
      break;
    case 0x90C: c.k = data & 15; break;
    case 0x910: c.min = data & 0x1FFFF; break;
    case 0x914:
      c.thresh = data & 0xFFFF;
      c.tail = (data >> 16) & 0xFFF;
      c.gate_en = (data >> 31) & 1;
      break;
    case 0x918: case 0x91C: return kOkay;
    case 0x920: null_sat_count = 0; return kOkay;
    case 0x924: null_skip_count = 0; return kOkay;
    case 0x928: null_fallback_count = 0; return kOkay;
    case 0x92C: null_pub_count = 0; return kOkay;
    case 0x930:
      null_snap = null_stat;
      null_snap_valid = true;
      return kOkay;
    case 0x970: case 0x974: case 0x978: case 0x97C: case 0x980: case 0x984: return kOkay;
    default:
      if (addr >= 0x940 && addr <= 0x960) return kOkay;
      return kSlverr;
  }
  null_settings();
  return kOkay;
}

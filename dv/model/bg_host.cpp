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
  if (addr >= 0x6F0 && addr < 0x700) notch_advance();

  switch (addr) {
    case 0x000: *data = 0x42474C4E; return kOkay;
    case 0x004: *data = 0x00010000; return kOkay;
    case 0x008: {
      unsigned lg = 0;
      while ((1u << lg) < cfg.fold_depth) lg++;
      *data = (cfg.notch_en ? 1u : 0u) | (cfg.cancel_en ? 2u : 0u) | (cfg.ppm_en ? 4u : 0u) |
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
  if (addr >= 0x720 && addr < 0x740) {
    *data = cfg.ppm_en ? (ppm_offset[(addr - 0x720) >> 2] & 0xFFFF) : 0;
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

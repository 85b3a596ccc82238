// Transaction model of the slot scheduler, written from its specification section
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace {

typedef unsigned __int128 u128;

const u128 kMod96 = (u128)1 << 96;
const u128 kOne = (u128)1 << 32;
const uint32_t kIntervalLead = 384;
const uint32_t kWindowLast = 78;

struct Settings {
  uint32_t npulses = 1;
  uint32_t gri_int = 0;
  uint32_t gri_frac = 0;
  uint32_t spacing = 0;
  uint32_t data_mask = 0;
  uint32_t code_a = 0;
  uint32_t code_b = 0;
  uint32_t track_pt = 0;
  uint32_t ntaps = 64;
};

struct Group {
  uint16_t seq;
  int parity;
  int start;
  int late;
  u128 g;
  Settings s;
};

struct Update {
  uint16_t take_at;
  int64_t step;
  int64_t rate;
  int cycle;
  int late;
};

struct Commit {
  bool valid = false;
  bool accepted = false;
  bool enable = false;
  bool restart = false;
  u128 start = 0;
  Settings s;
};

struct Slot {
  bool enabled = false;
  bool need_start = false;
  u128 start = 0;
  uint16_t seq_next = 0;
  uint16_t start_seq = 0;
  int64_t rate = 0;
  Settings act;
  Commit pending;
  std::vector<Update> updates;
  std::deque<Group> groups;
  size_t job_group = 0;
  uint32_t job_item = 0;
  size_t interval_group = 0;
  uint32_t interval_pulse = 0;
};

int fe_q4 = 0;
Slot slots[32];

u128 wrap(u128 v) { return v % kMod96; }

// Signed value as a 96-bit two's complement number
u128 sval(int64_t v) {
  if (v >= 0) return (u128)v;
  return wrap(kMod96 - (u128)(-(__int128)v));
}

Settings decode(uint32_t ctrl, uint32_t gri, uint32_t gri_frac, uint32_t pulses, uint32_t code,
                uint32_t track) {
  Settings s;
  s.npulses = (ctrl >> 16) & 0x1f;
  s.gri_int = gri & 0xffffff;
  s.gri_frac = gri_frac;
  s.spacing = pulses & 0xffff;
  s.data_mask = pulses >> 16;
  s.code_a = code & 0xffff;
  s.code_b = code >> 16;
  s.track_pt = track & 0xff;
  s.ntaps = (track >> 8) & 0x7f;
  if (s.ntaps == 0) s.ntaps = 64;
  return s;
}

void clear_updates(Slot& sl) { sl.updates.clear(); }

// Creates the slot's next group, or returns false when the slot has none
bool create_group(Slot& sl) {
  if (!sl.enabled) return false;
  Group grp;
  if (sl.need_start) {
    sl.need_start = false;
    grp.seq = sl.seq_next;
    grp.parity = 0;
    grp.start = 1;
    grp.late = 0;
    grp.g = sl.start;
    grp.s = sl.act;
    sl.groups.push_back(grp);
    return true;
  }
  if (sl.groups.empty()) return false;
  const Group& prev = sl.groups.back();
  // Advance of group prev.seq
  int64_t step = 0;
  int64_t cycles = 0;
  int late = 0;
  std::vector<Update> keep;
  for (const Update& u : sl.updates) {
    if (u.take_at == prev.seq) {
      step += u.step;
      cycles += u.cycle;
      sl.rate = u.rate;
      late |= u.late;
    } else {
      keep.push_back(u);
    }
  }
  sl.updates = keep;
  u128 gri = (u128)prev.s.gri_int * kOne + prev.s.gri_frac;
  u128 g = wrap(prev.g + gri + sval(sl.rate) + sval(step) + sval(cycles * 10) * kOne);
  grp.seq = (uint16_t)(prev.seq + 1);
  sl.seq_next = grp.seq;
  grp.parity = !prev.parity;
  grp.start = 0;
  grp.late = late;
  grp.g = g;
  grp.s = sl.act;
  if (sl.pending.valid) {
    Commit c = sl.pending;
    sl.pending.valid = false;
    if (c.accepted) {
      sl.act = c.s;
      grp.s = c.s;
      if (!c.enable) {
        sl.enabled = false;
        clear_updates(sl);
        return false;
      }
      if (c.restart) {
        grp.g = c.start;
        grp.parity = 0;
        grp.start = 1;
        grp.late = 0;
        sl.rate = 0;
        sl.start_seq = grp.seq;
        clear_updates(sl);
      }
    }
  }
  sl.groups.push_back(grp);
  return true;
}

void trim(Slot& sl) {
  while (sl.groups.size() > 1 && sl.job_group > 0 && sl.interval_group > 0) {
    sl.groups.pop_front();
    sl.job_group--;
    sl.interval_group--;
  }
}

struct Pulse {
  uint32_t m0;
  uint32_t sub;
  uint32_t first;
  uint32_t last;
};

// Pulse times from the window placement formulas, with exact integer division
Pulse pulse_times(const Group& grp, uint32_t p) {
  Pulse r;
  u128 t0 = wrap(grp.g + (u128)p * grp.s.spacing * kOne + kMod96 - (u128)grp.s.track_pt * kOne);
  u128 unum = wrap(t0 + (u128)fe_q4 * ((u128)1 << 28));
  u128 quarter = (u128)4 * kOne;
  u128 whole = unum / quarter;
  u128 rest = unum % quarter;
  r.m0 = (uint32_t)((whole + ((u128)1 << 64) - 8) & 0xffffffffu);
  r.sub = (uint32_t)(rest / 4);
  r.first = (uint32_t)((t0 / kOne) & 0xffffffffu);
  r.last = r.first + 4 * grp.s.ntaps - 1;
  return r;
}

}  // namespace

extern "C" {

void sm_reset(int fe) {
  fe_q4 = fe;
  for (auto& sl : slots) sl = Slot();
}

void sm_commit(int slot, int grant_enabled, int accepted, int ctrl, int start_lo, int start_hi,
               int start_frac, int gri, int gri_frac, int pulses, int code, int track) {
  Slot& sl = slots[slot & 31];
  Commit c;
  c.valid = true;
  c.accepted = accepted != 0;
  c.enable = (ctrl & 1) != 0;
  c.restart = (ctrl & 2) != 0;
  c.start = ((u128)(((uint64_t)(uint32_t)start_hi << 32) | (uint32_t)start_lo) << 32) |
            (uint32_t)start_frac;
  c.s = decode(ctrl, gri, gri_frac, pulses, code, track);
  // A boundary commit follows the advance the slot has just made, so the next group is known
  if (grant_enabled) {
    sl.pending = c;
    create_group(sl);
    return;
  }
  if (!c.accepted) return;
  sl.act = c.s;
  clear_updates(sl);
  if (c.enable) {
    sl.enabled = true;
    sl.need_start = true;
    sl.start = c.start;
    sl.rate = 0;
    sl.start_seq = sl.seq_next;
  }
}

// Returns 0 for an update in time, 1 for a late one, 2 for a discarded one
int sm_update(int slot, int take_at, int seq, long long step, long long rate, int cycle) {
  Slot& sl = slots[slot & 31];
  uint16_t age = (uint16_t)(take_at - seq);
  uint16_t span = (uint16_t)(take_at - sl.start_seq);
  if (!sl.enabled || age > span) return 2;
  Update u;
  u.take_at = (uint16_t)take_at;
  u.step = step;
  u.rate = rate;
  u.cycle = cycle;
  u.late = age != 0;
  sl.updates.push_back(u);
  return u.late;
}

int sm_enabled(int slot) { return slots[slot & 31].enabled; }

int sm_next_job(int slot, int* token, int* seq, int* parity, int* start, int* late, int* pulse,
                int* last, int* data, int* code_neg, int* m0, int* sub, int* ntaps, int* npulses,
                long long* g_n, int* g_frac, int* due) {
  Slot& sl = slots[slot & 31];
  if (sl.job_group >= sl.groups.size() && !create_group(sl)) return 0;
  if (sl.job_group >= sl.groups.size()) return 0;
  const Group& grp = sl.groups[sl.job_group];
  *seq = grp.seq;
  *parity = grp.parity;
  *npulses = grp.s.npulses;
  *g_n = (long long)(uint64_t)(grp.g >> 32);
  *g_frac = (int)(uint32_t)grp.g;
  *start = 0;
  *late = 0;
  *pulse = 0;
  *last = 0;
  *data = 0;
  *code_neg = 0;
  *m0 = 0;
  *sub = 0;
  *ntaps = 0;
  if (sl.job_item == 0) {
    *token = 1;
    *start = grp.start;
    *late = grp.late;
    *due = (int)(uint32_t)(grp.g >> 32);
    sl.job_item = 1;
  } else {
    uint32_t p = sl.job_item - 1;
    Pulse t = pulse_times(grp, p);
    uint32_t code = grp.parity ? grp.s.code_b : grp.s.code_a;
    *token = 0;
    *pulse = p;
    *last = p == grp.s.npulses - 1;
    *data = (grp.s.data_mask >> p) & 1;
    *code_neg = (code >> p) & 1;
    *m0 = t.m0;
    *sub = t.sub;
    *ntaps = grp.s.ntaps;
    *due = t.m0 + kWindowLast;
    sl.job_item++;
    if (p == grp.s.npulses - 1) {
      sl.job_group++;
      sl.job_item = 0;
    }
  }
  trim(sl);
  return 1;
}

int sm_next_interval(int slot, int* seq, int* pulse, int* last_pulse, int* first, int* last,
                     int* due) {
  Slot& sl = slots[slot & 31];
  if (sl.interval_group >= sl.groups.size() && !create_group(sl)) return 0;
  if (sl.interval_group >= sl.groups.size()) return 0;
  const Group& grp = sl.groups[sl.interval_group];
  uint32_t p = sl.interval_pulse;
  Pulse t = pulse_times(grp, p);
  *seq = grp.seq;
  *pulse = p;
  *last_pulse = p == grp.s.npulses - 1;
  *first = t.first;
  *last = t.last;
  *due = t.first - kIntervalLead;
  sl.interval_pulse++;
  if (p == grp.s.npulses - 1) {
    sl.interval_group++;
    sl.interval_pulse = 0;
  }
  trim(sl);
  return 1;
}

// Due index of the advance of the group with the given sequence number
int sm_advance_due(int slot, int seq, int* due) {
  Slot& sl = slots[slot & 31];
  for (const Group& grp : sl.groups) {
    if (grp.seq == (uint16_t)seq) {
      *due = (int)((uint32_t)(grp.g >> 32) + grp.s.gri_int - 768u);
      return 1;
    }
  }
  return 0;
}

int sm_peek_job(int slot, int* token, int* due) {
  Slot& sl = slots[slot & 31];
  if (sl.job_group >= sl.groups.size() && !create_group(sl)) return 0;
  if (sl.job_group >= sl.groups.size()) return 0;
  const Group& grp = sl.groups[sl.job_group];
  if (sl.job_item == 0) {
    *token = 1;
    *due = (int)(uint32_t)(grp.g >> 32);
  } else {
    *token = 0;
    *due = pulse_times(grp, sl.job_item - 1).m0 + kWindowLast;
  }
  return 1;
}

int sm_peek_interval(int slot, int* due) {
  Slot& sl = slots[slot & 31];
  if (sl.interval_group >= sl.groups.size() && !create_group(sl)) return 0;
  if (sl.interval_group >= sl.groups.size()) return 0;
  *due = pulse_times(sl.groups[sl.interval_group], sl.interval_pulse).first - kIntervalLead;
  return 1;
}

}  // extern "C"

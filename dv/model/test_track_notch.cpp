// Tracking model: the notch set is latched per slot at the group's first window and goes into the header

#include <random>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

std::mt19937_64 rng(7);

BgCorrRsp token(unsigned slot, uint16_t seq, uint64_t g) {
  BgCorrRsp r;
  r.res = BgRes::kToken;
  r.job.token = true;
  r.job.slot = slot;
  r.job.seq = seq;
  r.job.g_int = g;
  r.job.g_frac = 0x12345678;
  r.job.start = seq == 0;
  return r;
}

BgCorrRsp window(unsigned slot, uint16_t seq, unsigned p, unsigned n, BgRes res) {
  BgCorrRsp r;
  r.res = res;
  r.job.slot = slot;
  r.job.seq = seq;
  r.job.pulse = p;
  r.job.last = p + 1 == n;
  r.job.sub = 0x40000000;
  std::uniform_int_distribution<int64_t> d(-(int64_t(1) << 30), int64_t(1) << 30);
  for (int k = 0; k < 16; k++) {
    r.c0[k] = {d(rng), d(rng)};
    r.c1[k] = {d(rng), d(rng)};
  }
  return r;
}

void setup(BgTrack& t, unsigned slot) {
  t.cfg_word(slot, 6, 1000);
  t.cfg_word(slot, 9, 0x10007000);
  t.cfg_word(slot, 10, 0xF0005000);
  t.cfg_word(slot, 11, 0x7C9E0140);
  t.cfg_word(slot, 12, 0x0044060C);
}

BgNotchDly report(int32_t p0, int32_t p1, int32_t g0, int32_t g1) {
  BgNotchDly d;
  d.phase[0] = p0;
  d.phase[1] = p1;
  d.group[0] = g0;
  d.group[1] = g1;
  return d;
}

bool same(const BgGroup& a, const BgGroup& b) {
  for (int k = 0; k < 16; k++)
    if (!(a.p[k] == b.p[k])) return false;
  return a.hdr.carrier_phase == b.hdr.carrier_phase && a.hdr.phase_err == b.hdr.phase_err &&
         a.hdr.notch == b.hdr.notch;
}

}  // namespace

int main() {
  Checker ck("model_track_notch");
  const BgNotchDly n1 = report(30000, -12000, 45000, 9000), n2 = report(-70000, 5000, 1000, 2000);
  const unsigned np = 6;

  // results of two groups, the first starting with a blanked window
  std::vector<BgCorrRsp> g0, g1;
  g0.push_back(token(3, 0, 5000));
  g0.push_back(window(3, 0, 0, np, BgRes::kBlank));
  for (unsigned p = 1; p < np; p++) g0.push_back(window(3, 0, p, np, BgRes::kOk));
  g1.push_back(token(3, 1, 15000));
  for (unsigned p = 0; p < np; p++) g1.push_back(window(3, 1, p, np, BgRes::kOk));

  // reference: the report held still over each group
  BgTrack ref;
  setup(ref, 3);
  BgGroup r0, r1, out;
  ref.set_notch(n1);
  for (auto& r : g0)
    if (ref.result(r, &out)) r0 = out;
  ref.set_notch(n2);
  for (auto& r : g1)
    if (ref.result(r, &out)) r1 = out;
  ck.expect(r0.hdr.notch == n1 && r1.hdr.notch == n2, "header carries the report of its group");

  // the report changes after the token, after the blanked first window and inside the groups
  BgTrack dut;
  setup(dut, 3);
  BgGroup d0, d1;
  dut.set_notch(report(0, 0, 0, 0));
  dut.result(g0[0], &out);
  dut.set_notch(n1);  // between the token and the first window: taken
  dut.result(g0[1], &out);
  dut.set_notch(n2);  // after the blanked first window: not taken
  for (size_t k = 2; k < g0.size(); k++)
    if (dut.result(g0[k], &out)) d0 = out;
  ck.expect(same(d0, r0), "group 0 keeps the set latched by its blanked first window");
  // group 1 latches n2 at its first window; a change back to n1 later is ignored
  for (size_t k = 0; k < g1.size(); k++) {
    if (k == 3) dut.set_notch(n1);
    if (dut.result(g1[k], &out)) d1 = out;
  }
  ck.expect(same(d1, r1), "group 1 keeps the set of its first window through a change");

  // the notch rotation does change the points (the check above can fail)
  {
    BgTrack other;
    setup(other, 3);
    other.set_notch(n2);
    BgGroup o0;
    for (auto& r : g0)
      if (other.result(r, &out)) o0 = out;
    ck.expect(!same(o0, r0), "a different notch set gives different points");
  }
  return ck.finish();
}

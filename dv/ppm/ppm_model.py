#!/usr/bin/env python3
"""Bit-accurate model of the data-pulse demodulator, written from its specification, and the
stimulus generator of its unit tests. Writes the stimulus and the expected records of one test."""
import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "track"))
from track_model import cordic, interp, wrap, clamp  # noqa: E402  library CORDIC model

OFFSETS = 8
FIFO_DEPTH = 2


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


# Projection tables, straight from their definition
COS = [math.floor(32767 * math.cos(2 * math.pi * n / 1024) + 0.5) for n in range(1024)]
SIN = [math.floor(32767 * math.sin(2 * math.pi * n / 1024) + 0.5) for n in range(1024)]


def measure(points, sub, ref_phase, noff, offsets):
    """The measurement section: returns (e, b, E, metrics, dt)."""
    ref16 = ((ref_phase + (1 << 15)) >> 16) & 0xFFFF
    s16 = sub >> 16
    z = interp(points[8], points[9], s16)
    _, _, theta = cordic(z[0], z[1], 0, False, 32, angle_w=16, iters=14)
    e = wrap(ref16 - theta, 16)
    full, oq = [], []
    for i in range(OFFSETS):
        o = offsets[i]
        q = (o * 6710886 + (1 << 17)) >> 18
        oq.append(q)
        angle = (ref16 - q) & 0xFFFF
        pos = clamp(8 * 65536 + s16 + 64 * o, 0, 15 * 65536 - 1)
        k, u = pos >> 16, pos & 0xFFFF
        zi = interp(points[k], points[k + 1], u)
        n = ((angle + 32) >> 6) & 1023
        full.append(rnd(zi[0] * COS[n] + zi[1] * SIN[n], 15))
    used = full[:noff + 1]
    b = used.index(max(used))
    largest = max(abs(m) for m in used)
    exp = max(0, largest.bit_length() - 11)
    metrics = [clamp(rnd(m, exp), -2048, 2047) if i <= noff else 0 for i, m in enumerate(full)]
    r = wrap(e - oq[b], 16)
    dt = rnd(10 * r, 4)
    return e, b, exp, metrics, dt


def pack_record(p, meas, noff, drops):
    e, b, exp, metrics, dt = meas
    rec = 0x02
    rec |= p['slot'] << 8
    rec |= p['parity'] << 13
    rec |= p['seq'] << 16
    rec |= int(drops != 0) << 41
    rec |= drops << 42
    rec |= b << 48
    rec |= noff << 51
    rec |= exp << 54
    rec |= p['pulse'] << 60
    rec |= p['ts_ns'] << 64
    rec |= (p['ts_sec'] & 0xFFFFFFFF) << 96
    rec |= (e & 0xFFFF) << 128
    for i, m in enumerate(metrics):
        rec |= (m & 0xFFF) << (144 + 12 * i)
    rec |= (dt & 0xFFFF) << 240
    return rec


class Gen:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.items = []
        self.records = []
        self.glb = dict(en=1, noff=7, offsets=[0] * OFFSETS)
        self.hold = 0          # 0: random record backpressure, 1: held off, 2: always ready
        self.held = 0          # records waiting in the FIFO while held off
        self.drops = 0
        self.collect = None    # expected point, None when not collecting
        self.best_hits = 0
        self.best_total = 0

    # settings, mode and flow items
    def settings(self, en, noff, offsets):
        self.glb = dict(en=en, noff=noff, offsets=list(offsets))
        self.items.append("G {:x} {:x} ".format(en, noff) + " ".join(f"{o & 0xFFFF:x}" for o in offsets))

    def record_mode(self, hold):
        """Switch record backpressure. Records still in the pipeline leave before a hold-off."""
        if hold == 1:
            self.idle(60)
        if self.hold == 1 and hold != 1:
            self.held = 0
        self.hold = hold
        self.items.append(f"H {hold:x}")

    def gaps(self, on):
        self.items.append(f"M {int(on):x}")

    def idle(self, cycles):
        self.items.append(f"I {cycles:x}")

    def latency_check(self):
        self.items.append("L")

    def reset(self, wait, lost=0):
        """Reset once every record but the last `lost` ones is out, `wait` cycles later."""
        expected = len(self.records) - lost
        del self.records[expected:]
        self.items.append(f"R {expected:x} {wait:x}")
        self.collect = None
        self.drops = 0
        self.held = 0

    # beats
    def beat(self, p, point, c):
        self.items.append("B {slot:x} {seq:x} {parity:x} {ts_sec:x} {ts_ns:x} {ts_frac:x} {pulse:x} {sub:x} "
                          "{ref:x} ".format(**p) + f"{point:x} {int(point == 15):x} "
                          f"{c[0] & 0xFFFFFFFF:x} {c[1] & 0xFFFFFFFF:x}")
        if point == 0:
            self.collect = (1, {0: c})
        elif self.collect is not None and point == self.collect[0]:
            self.collect[1][point] = c
            self.collect = (point + 1, self.collect[1]) if point < 15 else None
        else:
            self.collect = None

    def pulse(self, p, points, order=None):
        """Sends the beats of one pulse (points in `order`) and models the record."""
        order = list(range(16)) if order is None else order
        complete = None
        for d in order:
            before = self.collect
            self.beat(p, d, points[d])
            if d == 15 and before is not None and before[0] == 15:
                complete = dict(before[1])
                complete[15] = points[15]
        if complete is None or not self.glb['en']:
            return None
        meas = measure([complete[d] for d in range(16)], p['sub'], p['ref'], self.glb['noff'],
                       self.glb['offsets'])
        if self.hold == 1 and self.held >= FIFO_DEPTH:
            self.drops = min(63, self.drops + 1)
            return meas
        self.records.append(pack_record(p, meas, self.glb['noff'], self.drops))
        self.drops = 0
        if self.hold == 1:
            self.held += 1
        return meas

    # pulse shapes
    def header(self):
        r = self.rng
        return dict(slot=r.randrange(32), seq=r.getrandbits(16), parity=r.getrandbits(1),
                    ts_sec=r.getrandbits(48), ts_ns=r.randrange(10 ** 9), ts_frac=r.getrandbits(16),
                    pulse=r.randrange(16), sub=r.getrandbits(32), ref=r.getrandbits(32))

    def shaped(self, p, delay, amp, snr_db, phase_err=0.0):
        """16 correlation points of a pulse `delay` samples late, referred to ref_phase."""
        r = self.rng
        centre = 8 + (p['sub'] >> 16) / 65536 + delay / 4
        phase = p['ref'] / 2 ** 32 - delay / 10 + phase_err
        noise = amp / (10 ** (snr_db / 20)) if snr_db is not None else 0
        pts = []
        for d in range(16):
            env = math.exp(-((d - centre) / 3.0) ** 2)
            re = amp * env * math.cos(2 * math.pi * phase) + r.gauss(0, noise)
            im = amp * env * math.sin(2 * math.pi * phase) + r.gauss(0, noise)
            pts.append((clamp(int(re), -(1 << 31), (1 << 31) - 1), clamp(int(im), -(1 << 31), (1 << 31) - 1)))
        return pts

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "stim.txt"), "w") as f:
            f.write("\n".join(self.items) + "\nE\n")
        with open(os.path.join(out_dir, "rec.txt"), "w") as f:
            for rec in self.records:
                f.write(f"{rec:064x}\n")


NOMINAL = [0, 256, -256, 512, -512, 1024, -1024, 2560]


def offset_pulses(gen, count, snr_db, check_best):
    r = gen.rng
    for _ in range(count):
        noff = r.randrange(8)
        offsets = [o + r.randint(-20, 20) for o in NOMINAL]
        r.shuffle(offsets)
        if r.random() < 0.2:
            offsets = [r.randint(-12000, 12000) for _ in range(8)]
        gen.settings(1, noff, offsets)
        truth = r.randrange(noff + 1)
        p = gen.header()
        amp = r.choice([1 << 18, 1 << 22, 1 << 25, 3 << 24])
        meas = gen.pulse(p, gen.shaped(p, offsets[truth] / 256, amp, snr_db))
        if check_best and meas is not None and noff > 0 and abs(offsets[truth]) < 7000:
            gen.best_total += 1
            gen.best_hits += int(offsets[meas[1]] == offsets[truth])


def test_offsets(gen):
    r = gen.rng
    gen.record_mode(0)
    gen.gaps(True)
    offset_pulses(gen, 150, 20, True)
    # beats back to back, pulses every 16 cycles
    gen.gaps(False)
    offset_pulses(gen, 60, 10, False)
    gen.gaps(True)
    # extreme point values over the whole 32-bit range, and all-zero points
    gen.settings(1, 7, [r.randint(-32768, 32767) for _ in range(8)])
    for _ in range(20):
        p = gen.header()
        gen.pulse(p, [(r.randint(-(1 << 31), (1 << 31) - 1), r.randint(-(1 << 31), (1 << 31) - 1))
                      for _ in range(16)])
    p = gen.header()
    gen.pulse(p, [(0, 0)] * 16)
    # settings changed in the middle of a pulse count at its last point; disabled pulses give nothing
    for _ in range(10):
        p = gen.header()
        pts = gen.shaped(p, 1.0, 1 << 24, 15)
        order = list(range(16))
        for d in order[:9]:
            gen.beat(p, d, pts[d])
        gen.settings(r.randint(0, 1), r.randrange(8), [r.randint(-2000, 2000) for _ in range(8)])
        before = gen.collect
        for d in order[9:]:
            gen.beat(p, d, pts[d])
        if gen.glb['en']:
            meas = measure(pts, p['sub'], p['ref'], gen.glb['noff'], gen.glb['offsets'])
            assert before is not None
            gen.records.append(pack_record(p, meas, gen.glb['noff'], gen.drops))
    # broken pulses: a missing point, a repeated point, a restart at point 0
    gen.settings(1, 3, NOMINAL)
    p = gen.header()
    pts = gen.shaped(p, 0, 1 << 24, 20)
    gen.pulse(p, pts, [d for d in range(16) if d != 5])
    gen.pulse(p, pts, list(range(8)) + [7] + list(range(8, 16)))
    gen.pulse(p, pts, list(range(6)) + list(range(16)))
    # offsets past the window's end are measured between its last two points
    gen.settings(1, 7, [r.randint(7168, 32767) for _ in range(8)])
    for _ in range(40):
        p = gen.header()
        pts = [(r.randint(-300, 300), r.randint(-300, 300)) for _ in range(16)]
        pts[15] = (pts[14][0] + r.choice([-1, 1]) * r.randint(32768, 65535),
                   pts[14][1] + r.choice([-1, 1]) * r.randint(32768, 65535))
        gen.pulse(p, pts)
    # a lone pulse: the record leaves a fixed latency after the last point
    gen.record_mode(2)
    gen.idle(100)
    gen.latency_check()
    p = gen.header()
    gen.pulse(p, gen.shaped(p, 0, 1 << 24, 20))
    gen.idle(100)
    gen.record_mode(0)


def test_drop(gen):
    r = gen.rng
    gen.settings(1, 2, [0, 256, -256, 0, 0, 0, 0, 0])
    gen.gaps(True)
    for n in (5, 70, 3):
        gen.record_mode(1)
        for _ in range(n):
            p = gen.header()
            gen.pulse(p, gen.shaped(p, r.choice([0, 1, -1]), 1 << 24, 15))
        gen.idle(60)
        gen.record_mode(2)
        gen.idle(20)
        for _ in range(3):
            p = gen.header()
            gen.pulse(p, gen.shaped(p, 0, 1 << 24, 15))
    # a drop while records flow at random
    gen.record_mode(0)
    for _ in range(10):
        p = gen.header()
        gen.pulse(p, gen.shaped(p, 1, 1 << 23, 15))


def test_reset(gen):
    r = gen.rng
    gen.settings(1, 4, [0, 256, -256, 512, -512, 0, 0, 0])
    gen.record_mode(0)
    gen.gaps(True)
    for _ in range(5):
        p = gen.header()
        gen.pulse(p, gen.shaped(p, r.choice([0, 1, -1]), 1 << 24, 15))
    # reset in the middle of a pulse; its remaining points are ignored after reset
    p = gen.header()
    pts = gen.shaped(p, 0, 1 << 24, 15)
    for d in range(7):
        gen.beat(p, d, pts[d])
    gen.reset(0)
    gen.settings(1, 4, [0, 256, -256, 512, -512, 0, 0, 0])
    for d in range(7, 16):
        gen.beat(p, d, pts[d])
    for _ in range(3):
        p = gen.header()
        gen.pulse(p, gen.shaped(p, 1, 1 << 24, 15))
    # reset while two records wait in the FIFO and a third pulse is in the pipeline
    gen.record_mode(1)
    for _ in range(3):
        p = gen.header()
        gen.pulse(p, gen.shaped(p, 0, 1 << 24, 15))
    gen.reset(8, lost=2)
    gen.record_mode(0)
    # a pulse whose first beat is presented in the first cycle after reset
    gen.gaps(False)
    gen.reset(0)
    gen.settings(1, 1, [256, -256, 0, 0, 0, 0, 0, 0])
    for _ in range(4):
        p = gen.header()
        gen.pulse(p, gen.shaped(p, -1, 1 << 24, 15))


TESTS = dict(offsets=test_offsets, drop=test_drop, reset=test_reset)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    gen = Gen(args.seed)
    TESTS[args.test](gen)
    gen.write(args.out)
    print(f"{args.test}: {len(gen.records)} records")
    if gen.best_total:
        print(f"{args.test}: best offset right in {gen.best_hits} of {gen.best_total} pulses at 20 dB")
        if gen.best_hits < 0.95 * gen.best_total:
            raise SystemExit(f"FAIL {args.test}: the best offset is wrong too often")


if __name__ == "__main__":
    main()

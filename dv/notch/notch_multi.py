#!/usr/bin/env python3
"""Hold of tones against a stronger eLoran signal, from the bit-accurate model (unit section "Adaptation")."""

import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import notch_model as nm  # noqa: E402

# eLoran signal as in the top-level tests: 8 pulses 320 samples apart every 4,240 samples,
# 6,000 LSB peak at 45 degrees (4,243 on the loop), phase codes alternating between groups
GRI = 4240
SPACING = 320
TAIL = 500
CODES = (0b11001010, 0b10011111)
PEAK = 6000 * math.cos(math.pi / 4)
SIGMA = 150
TONES = (84000, 86000, 88000, 90000, 110000, 112000, 114000, 116000)


def envelope(t):
    if t <= 0 or t >= TAIL:
        return 0.0
    r = t / 65.0
    return r * r * math.exp(2 - 2 * r)


def station_groups():
    rows = []
    for code in CODES:
        row = []
        for u in range(GRI):
            v = 0.0
            for p in range(8):
                t = u - p * SPACING
                if 0 < t < TAIL:
                    sign = -1 if (code >> p) & 1 else 1
                    v += sign * PEAK * envelope(t) * math.cos(2 * math.pi * t / 10)
            row.append(v)
        rows.append(row)
    return rows


STATION = station_groups()
STATION_POWER = sum(v * v for row in STATION for v in row) / (2 * GRI)


def run(tones, amps, inits, width, step, n, seed):
    """One loop: tones (Hz) with amplitudes, notches started at inits (Hz) in cascade order.
    Returns the adapted frequencies (Hz) sampled at 20 points over the second half."""
    rnd = random.Random(seed)
    ctrls = []
    for f0 in inits:
        word = 1 | (width << 4) | (255 << 8) | (round(f0 / 1e6 * 65536) << 16)
        ctrls.append(nm.Ctrl(1, step, word))
    sections = [nm.Section() for _ in inits]
    for sec, ctrl in zip(sections, ctrls):
        sec.run(0, nm.Ctrl(), ctrl)
    omegas = [2 * math.pi * f / 1e6 for f in tones]
    phases = [0.7 * i for i in range(len(tones))]
    trace = []
    for s in range(n):
        group, u = divmod(s, GRI)
        x = STATION[group & 1][u] + rnd.gauss(0, SIGMA)
        for a, w, ph in zip(amps, omegas, phases):
            x += a * math.cos(w * s + ph)
        x = max(-32768, min(32767, int(math.floor(x + 0.5))))
        for sec, ctrl in zip(sections, ctrls):
            x = sec.run(x, ctrl, ctrl)
        if s >= n // 2 and (s - n // 2) % (n // 40) == 0:
            trace.append([(sec.f >> 16) * 1e6 / 65536 for sec in sections])
    return trace


def worst_miss(trace, tones):
    return max(min(abs(f - t) for f in fr) for fr in trace for t in tones)


def main():
    errors = 0

    def check(ok, text):
        nonlocal errors
        print(("ok   " if ok else "FAIL ") + text, flush=True)
        errors += not ok

    print(f"eLoran signal power per loop {STATION_POWER:.4g} LSB^2")
    check(abs(STATION_POWER - 1.41e6) < 0.01e6, "eLoran power as in the unit section (1.41e6)")

    # Single notch started on the tone: held and lost ratios of the table
    table = [(4, 16000, 0.01, 0.001), (5, 16000, 0.003, 0.0003), (6, 16000, 0.003, 0.0003),
             (7, 16000, 0.001, 0.0001), (5, 10000, 0.003, 0.0003), (6, 10000, 0.003, 0.0003),
             (7, 10000, 0.001, 0.0001)]
    edge_lo = (nm.BAND_LO >> 16) * 1e6 / 65536
    edge_hi = (nm.BAND_HI >> 16) * 1e6 / 65536
    for width, dist, held, lost in table:
        tone = 100000 + dist
        # A tone within 1 kHz of a band edge keeps its notch, since the edge stops the pull there
        on_edge = min(abs(tone - edge_lo), abs(tone - edge_hi)) < 1000
        for ratio, want in ((held, True), (lost, on_edge)):
            amp = math.sqrt(2 * ratio * STATION_POWER)
            miss = worst_miss(run([tone], [amp], [tone], width, 14, 100000, 5), [tone])
            check((miss < 1000) == want,
                  f"width {width}, tone {dist // 1000} kHz from 100 kHz, P_t/P_s {ratio}: "
                  f"{'held' if want else 'lost'}, worst {miss:.0f} Hz off")

    # One setting for every amplitude: width 6, step 9, started 300 Hz off, tones of 300 to 8,000 LSB
    # on both sides of the band next to the eLoran signal, each held within 300 Hz
    for tone in (84000, 88000, 112000, 116000):
        misses = [worst_miss(run([tone], [amp], [tone + 300], 6, 9, 60000, 7), [tone])
                  for amp in (300, 887, 2866, 8000)]
        check(max(misses) < 300, f"tone {tone // 1000} kHz of 300, 887, 2,866 and 8,000 LSB, width 6 "
              f"step 9: worst offsets {', '.join(f'{v:.0f}' for v in misses)} Hz")

    # Eight tones 2 kHz apart with bearings 0.35 + 0.12 i, width 7, step 14, started on the tones,
    # strongest first in each loop: every tone held within the 300 Hz of the top-level test
    bearings = [0.35 + 0.12 * i for i in range(8)]
    for loop in range(2):
        gains = [math.cos(b) if loop == 0 else math.sin(b) for b in bearings]
        amps = [1200 * g for g in gains]
        order = sorted(range(8), key=lambda i: -gains[i])
        trace = run(TONES, amps, [TONES[i] for i in order], 7, 14, 204000, 1 + loop)
        miss = worst_miss(trace, TONES)
        check(miss < 300, f"eight tones, loop {loop}, width 7 step 14: worst tone to notch {miss:.0f} Hz")

    # No interferer: idle notches of the top-level case (width 4, step 9) around the eLoran signal
    # stay out of the band, at or beyond its edges
    inits = (84600, 88600, 112600, 116600)
    trace = run([], [], inits, 4, 9, 50000, 3)
    inside = [f for fr in trace for f in fr if edge_lo < f < edge_hi]
    closest = min(abs(f - 100000) for fr in trace for f in fr)
    check(not inside and len(trace) == 20,
          f"no interferer, notches from 84.6 to 116.6 kHz, width 4 step 9: "
          f"{len(inside)} readings inside the band, closest {closest:.0f} Hz from 100 kHz")

    print("PASS notch_multi" if errors == 0 else f"FAIL notch_multi: {errors} checks failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

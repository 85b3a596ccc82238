#!/usr/bin/env python3
"""Write stimulus and expected outputs of the bg_fe benches from the bit-exact model.

Usage: fe_gen.py OUT_FILE SEED
Each segment: 'seg NSAMP SHIFT CUT NBB NACQ', NSAMP lines 'a b e', NBB lines
'm reA imA reB imB reE imE', NACQ lines 'k reA imA reB imB reE imE', all hex; the file ends with
'end'. CUT > 0 asks the bench to reset the unit after that many samples. The E channel's stimulus
comes from a second generator, so the loops' stimulus of a seed is the same as without it.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fe_model  # noqa: E402

FS = 1.0e6


def tone(n, freq, amp, phase=0.0):
    t = np.arange(n)
    return amp * np.cos(2 * np.pi * freq / FS * t + phase)


def to_int16(x):
    return np.clip(np.round(x), -32768, 32767).astype(np.int64)


def segments(rng):
    segs = []
    # eLoran band tones with noise and a DC offset
    n = 4000
    x = tone(n, 100e3, 9000) + tone(n, 103e3, 4000, 1.0) + tone(n, 92e3, 2000, 2.0)
    x += rng.normal(0, 300, n) + 1200
    y = tone(n, 97e3, 7000, 0.3) + tone(n, 108e3, 3000) + rng.normal(0, 300, n) - 800
    segs.append((to_int16(x), to_int16(y), 10, 0))
    # full-scale random, first difference, saturating DC output
    n = 1600
    segs.append((rng.integers(-32768, 32768, n), rng.integers(-32768, 32768, n), 0, 0))
    # square wave at the extremes, image and out-of-band tones
    n = 2000
    sq = np.where((np.arange(n) // 3) % 2 == 0, 32767, -32768)
    img = tone(n, 300e3, 12000) + tone(n, 100e3, 12000) + tone(n, 250e3, 6000)
    segs.append((sq, to_int16(img), 3, 0))
    # 100 kHz square waves of opposite sign, whose fundamental saturates the output both ways
    n = 1200
    sq10 = np.where(np.arange(n) % 10 < 5, 32767, -32768)
    segs.append((sq10, -1 - sq10, 15, 0))
    # steps and impulses, slow DC removal
    n = 2400
    st = np.zeros(n, dtype=np.int64)
    st[200:] = 32767
    st[1200:] = -32768
    imp = np.zeros(n, dtype=np.int64)
    imp[::97] = 32767
    imp[50::89] = -32768
    segs.append((st, imp, 15, 0))
    # random segments, some cut by a reset in mid-stream
    for i in range(6):
        n = int(rng.integers(300, 2500))
        shift = int(rng.integers(0, 16))
        a = to_int16(tone(n, rng.uniform(85e3, 115e3), rng.uniform(100, 30000)) +
                     rng.normal(0, rng.uniform(1, 5000), n))
        b = to_int16(rng.normal(0, rng.uniform(1, 20000), n))
        cut = int(rng.integers(50, n)) if i % 2 == 0 else 0
        segs.append((a, b, shift, cut))
    return segs


def e_channel(rng, segs):
    """An E-channel stream per segment, unlike both loops: a 100 kHz tone with a DC offset, full-scale
    random samples, a phase-shifted 100 kHz square wave, an impulse train and random tones."""
    streams = []
    for i, (a, _, _, _) in enumerate(segs):
        n = len(a)
        if i == 0:
            x = tone(n, 100e3, 11000, 2.1) + tone(n, 96e3, 3000) + rng.normal(0, 500, n) - 2500
        elif i == 1:
            x = rng.integers(-32768, 32768, n)
        elif i == 2:
            x = np.where((np.arange(n) + 3) % 10 < 5, -32768, 32767)
        elif i == 3:
            x = np.zeros(n)
            x[::41] = -32768
            x[7::53] = 32767
        else:
            x = tone(n, rng.uniform(85e3, 115e3), rng.uniform(100, 30000), rng.uniform(0, 6.3))
            x += rng.normal(0, rng.uniform(1, 5000), n)
        streams.append(to_int16(x))
    return streams


def main():
    out = Path(sys.argv[1])
    out.parent.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(int(sys.argv[2]))
    e_rng = np.random.default_rng(int(sys.argv[2]) + 1000)
    lines = []
    segs = segments(rng)
    for (a, b, shift, cut), e in zip(segs, e_channel(e_rng, segs)):
        bb = fe_model.front_end(a, b, shift, e)
        acq = fe_model.acquisition(bb)
        lines.append(f"seg {len(a)} {shift} {cut} {len(bb)} {len(acq)}")
        lines += [f"{int(x) & 0xffff:04x} {int(y) & 0xffff:04x} {int(z) & 0xffff:04x}"
                  for x, y, z in zip(a, b, e)]
        for m, row in enumerate(bb):
            lines.append(f"{m:x} " + " ".join(f"{int(v) & 0xffff:04x}" for v in row))
        for k, row in enumerate(acq):
            lines.append(f"{k:x} " + " ".join(f"{int(v) & 0xffff:04x}" for v in row))
    lines.append("end")
    out.write_text("\n".join(lines) + "\n")
    print(f"wrote {out}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Guard band of each notch width, where the phase delay report stops describing the pulse.

For one full notch of each width at every frequency from 2,048 to 12,288 (2^-16 of the sample
rate) and every eighth one beyond, at depths 0, 63, 127, 191 and 255, we compare the carrier phase
that the tracking point sees through the notch with the float value of the report's rule (phase
at 100 kHz plus 133/8 of the curvature). The tracking point's phase comes from the steady state of
the pulse train of the top-level tests (an A and a B group with their codes) through the notch,
the front end and the 64-tap template, computed per DFT bin of the 8,480-sample period, so the
ringing of a narrow notch from one pulse into the next is included. The worst case over 10
carrier phases and 4 sub-sample delays counts. The guard band of a width runs from the lowest
frequency below the split (6,554) to the highest above it whose error exceeds LIMIT_NS, and the
script fails unless the band matches the table of the notch bank's unit section ("Guard band").
Needs numpy and scipy.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
import notch_bias as nb  # noqa: E402

NAME = "notch_band"
LIMIT_NS = 1.0
SPLIT = 6554
F_MIN = 256
F_MAX = 32512
DENSE = (2048, 12288)
SPARSE_STEP = 8
DEPTHS = (0, 63, 127, 191, 255)
PHASES = 10
DELAYS = (0.0, 0.25, 0.5, 0.75)
CURVE_STEP = 2.0**-11
CURVE_WEIGHT = 133 / 8
PERIOD = 2 * nb.GRI
CHUNK = 2000
# Guard band edges of the unit section per width: a notch lies at or below LOW or at or above HIGH
EXPECTED = {0: (3856, 9208), 1: (4763, 8337), 2: (5376, 7729), 3: (5740, 7366),
            4: (5923, 7182), 5: (6034, 7071), 6: (6080, 7026), 7: (6105, 7002)}


def period_kernels(delay):
    """Per-bin weights K of the correlation at the tracking point for the in-phase and the
    quadrature carrier, so that the steady-state correlation through a filter H is sum(H K)."""
    n = np.arange(PERIOD, dtype=float)
    train = np.zeros(PERIOD, complex)
    kernel = np.zeros(PERIOD, complex)
    taps = np.arange(len(nb.FE))
    for group in range(2):
        code = nb.CODES[group]
        for pulse in range(nb.PULSES):
            tp = 2000 + group * nb.GRI + pulse * nb.SPACING + delay
            t = (n - tp + PERIOD / 2) % PERIOD - PERIOD / 2
            sign = -1.0 if (code >> pulse) & 1 else 1.0
            train += sign * nb.envelope(t + nb.TRACK_OFFSET) * np.exp(2j * np.pi * t / nb.CARRIER)
            start = int(round(tp - nb.TRACK_OFFSET))
            for j in range(64):
                np.add.at(kernel, (start + 4 * j + nb.FE_HALF - taps) % PERIOD, sign * nb.TEMPLATE[j] * nb.FE)
    kernel *= np.exp(-2j * np.pi * n / nb.CARRIER)
    mirrored = np.fft.fft(kernel)[(-np.arange(PERIOD)) % PERIOD]
    return [np.fft.fft(x) * mirrored / PERIOD for x in (train.real, train.imag)]


def response(cf, k, depth, f):
    rho = 1.0 - 2.0**-k
    g = (depth + 1) / 256.0
    z = np.exp(-2j * np.pi * f)[None, :]
    cf = cf[:, None]
    den = 1 - 2 * rho * cf * z + rho * rho * z * z
    num = 1 - 2 * cf * z + z * z
    return (den + g * (num - den)) / den


def main():
    cases = []
    for delay in DELAYS:
        in_phase, quadrature = period_kernels(delay)
        for i in range(PHASES):
            phase = 2 * np.pi * i / PHASES
            cases.append(math.cos(phase) * in_phase - math.sin(phase) * quadrature)
    weights = np.stack(cases, 1)
    size = np.abs(weights).max(1)
    keep = size > size.max() * 1e-9
    bins = np.fft.fftfreq(PERIOD)[keep]
    weights = weights[keep]
    reference = weights.sum(0)
    cos_table = np.array([nb.cos_q15(t) for t in range(32769)])
    points = np.array([0.1, 0.1 + CURVE_STEP, 0.1 - CURVE_STEP])

    def worst_error(thetas, k, depth):
        cf = cos_table[thetas] / 32768.0
        angle = np.angle(response(cf, k, depth, points)) / (2 * np.pi)
        reported = angle[:, 0] + CURVE_WEIGHT * (angle[:, 1] + angle[:, 2] - 2 * angle[:, 0])
        seen = (response(cf, k, depth, bins) @ weights) / reference[None, :]
        error = -np.angle(seen * np.exp(-2j * np.pi * reported)[:, None]) / (2 * np.pi) * nb.NS_PER_TURN
        return np.abs(error).max(1)

    thetas = np.concatenate([np.arange(F_MIN, DENSE[0], SPARSE_STEP), np.arange(*DENSE),
                             np.arange(DENSE[1], F_MAX + 1, SPARSE_STEP)])
    failures = 0
    print(f"{NAME}: {keep.sum()} bins, {len(thetas)} frequencies, depths {DEPTHS}, limit {LIMIT_NS} ns")
    print(" w  low  (kHz)     high (kHz)    error at low, high (ns)  outside the band (ns)  at 98 kHz (ns)")
    for width in range(8):
        k = width + 3
        worst = np.zeros(len(thetas))
        for depth in DEPTHS:
            part = np.concatenate([worst_error(thetas[i:i + CHUNK], k, depth) for i in range(0, len(thetas), CHUNK)])
            worst = np.maximum(worst, part)
        bad = worst > LIMIT_NS
        below = thetas[bad & (thetas < SPLIT)]
        above = thetas[bad & (thetas >= SPLIT)]
        if len(below) == 0 or len(above) == 0 or below.min() < DENSE[0] or above.max() >= DENSE[1]:
            print(f"FAIL {NAME}: width {width}: the band reaches beyond the densely computed range")
            failures += 1
            continue
        low, high = int(below.min()) - 1, int(above.max()) + 1
        outside = worst[(thetas <= low) | (thetas >= high)].max()
        at_low = worst[thetas == low][0]
        at_high = worst[thetas == high][0]
        at_98k = worst[thetas == 6423][0]
        print(f" {width}  {low}  ({low * 1e3 / 65536:6.2f})  {high}  ({high * 1e3 / 65536:6.2f})  "
              f"{at_low:5.3f}, {at_high:5.3f}               {outside:5.3f}                  {at_98k:7.1f}")
        if (low, high) != EXPECTED[width]:
            print(f"FAIL {NAME}: width {width}: band {low} to {high}, the unit section has "
                  f"{EXPECTED[width][0]} to {EXPECTED[width][1]}")
            failures += 1
    print(f"PASS {NAME}" if failures == 0 else f"FAIL {NAME}: {failures} widths")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

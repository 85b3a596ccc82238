#!/usr/bin/env python3
"""Floating-point checks of the notch bank (SciPy) on the bit-accurate model.

Four checks, each with the tolerance stated in the notch bank's unit section:
1. section response: tones through frozen notches against freqz of the section coefficients,
   and the attenuation at the adapted frequency against the depth setting;
2. delay report: reported phase and group delay against freqz and group_delay of the cascade;
3. tracking: a CW tone stepped across frequencies, the adapted frequency's convergence time;
4. the bound on the phase of one notch that the delay report relies on.
Needs numpy and scipy (the python3-scipy package).
"""

import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
import notch_model as nm  # noqa: E402
from notch_gen import GUARD_HI, GUARD_LO  # noqa: E402

NAME = "notch_scipy"
failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 20:
        print(f"FAIL {NAME}: {text}")


def word(en=1, frz=0, width=0, depth=255, freq=0.0):
    return ((en & 1) | (frz & 1) << 1 | (width & 7) << 4 | (depth & 255) << 8 |
            (int(round(freq * 65536)) & 0xFFFF) << 16)


def section_ba(c, k, d):
    """Float numerator and denominator of one notch from its fixed-point settings."""
    rho = 1.0 - 2.0**-k
    cf = c / 32768.0
    g = (d + 1) / 256.0
    den = np.array([1.0, -2 * rho * cf, rho * rho])
    num = den + g * (np.array([1.0, -2 * cf, 1.0]) - den)
    return num, den


def tone_amplitude(y, f):
    """Least-squares amplitude of a tone of frequency f (cycles per sample) in y."""
    t = np.arange(len(y))
    basis = np.stack([np.cos(2 * np.pi * f * t), np.sin(2 * np.pi * f * t), np.ones(len(y))], 1)
    coef, *_ = np.linalg.lstsq(basis, y, rcond=None)
    return float(np.hypot(coef[0], coef[1]))


def check_response(rng):
    """Frozen notch, tones at and around its frequency: measured gain against freqz."""
    amp = 8000.0
    cases = 0
    for _ in range(24):
        width = int(rng.integers(0, 8))
        depth = int(rng.choice([255, 254, 200, 127, 63, 0]))
        # a frozen notch inside the guard band of its width would run on the band's edge
        theta = GUARD_LO[width] + 1
        while GUARD_LO[width] < theta < GUARD_HI[width]:
            freq = float(rng.uniform(0.02, 0.48))
            theta = int(round(freq * 65536))
        c = nm.cos_q15(theta)
        k = width + 3
        num, den = section_ba(c, k, depth)
        centre = np.arccos(c / 32768.0) / (2 * np.pi)
        settle = int(40 * 2**k)
        for offset in (0.0, 2.0**-k / 8, 2.0**-k / 2, 2.0**-k * 2, 0.05):
            f = centre + offset
            if not 0.005 < f < 0.495:
                continue
            n = settle + 4096
            x = np.round(amp * np.cos(2 * np.pi * f * np.arange(n))).astype(int)
            bank = nm.Bank()
            words = [[word(frz=1, width=width, depth=depth, freq=theta / 65536)] + [0] * 7, [0] * 8]
            y = np.array([bank.sample(int(v), 0, 1, 0, words)[0] for v in x], dtype=float)
            measured = tone_amplitude(y[settle:], f)
            _, h = signal.freqz(num, den, worN=[2 * np.pi * f])
            expected = amp * abs(h[0])
            # Rounding of the state and the output adds a few LSB
            if abs(measured - expected) > 0.002 * amp + 4.0:
                fail(f"response w {width} d {depth} f {f:.5f}: gain {measured / amp:.5f}, "
                     f"freqz {expected / amp:.5f}")
            if offset == 0.0:
                # At the centre the numerator vanishes, so the gain is 1 - (d + 1)/256
                depth_gain = 1.0 - (depth + 1) / 256.0
                if abs(abs(h[0]) - depth_gain) > 1e-6:
                    fail(f"depth w {width} d {depth}: centre gain {abs(h[0]):.6f}, "
                         f"expected {depth_gain:.6f}")
            cases += 1
    return cases


def check_adapted(rng):
    """Adapt onto a tone, then the adapted section's response at the tone and at its centre."""
    cases = 0
    for _ in range(8):
        width = int(rng.integers(0, 4))
        # Tone and start 10 kHz above it on one side of the eLoran band and of the guard band, which
        # an adapting notch never enters
        below = min(nm.BAND_LO >> 16, GUARD_LO[width]) / 65536 - 0.01 - 2.0**-11
        above = max(nm.BAND_HI >> 16, GUARD_HI[width]) / 65536 + 2.0**-11
        f_tone = float(rng.uniform(0.05, 0.05 + max(below - 0.05, 0) + 0.45 - above))
        if f_tone > below:
            f_tone += above - max(below, 0.05)
        depth = int(rng.choice([255, 191, 127]))
        n = 6000
        x = np.round(4000 * np.cos(2 * np.pi * f_tone * np.arange(n) + 1.0) +
                     rng.normal(0, 50, n)).astype(int)
        bank = nm.Bank()
        words = [[word(width=width, depth=depth, freq=f_tone + 0.01)] + [0] * 7, [0] * 8]
        y = np.array([bank.sample(int(v), 0, 1, 6, words)[0] for v in x], dtype=float)
        theta = bank.sections[0][0].f >> 16
        if abs(theta / 65536 - f_tone) > 2.0**-11:
            fail(f"adapted frequency {theta / 65536:.5f} for a tone at {f_tone:.5f}")
        num, den = section_ba(nm.cos_q15(theta), width + 3, depth)
        _, h = signal.freqz(num, den, worN=[2 * np.pi * f_tone])
        depth_gain = 1.0 - (depth + 1) / 256.0
        # A notch within 2^-11 of the tone removes the tone to its depth within 3 dB, or -40 dB
        limit = max(depth_gain * 10**(3 / 20), 0.01)
        if abs(h[0]) > limit:
            fail(f"adapted notch leaves {20 * np.log10(abs(h[0])):.1f} dB of the tone, "
                 f"limit {20 * np.log10(limit):.1f} dB")
        measured = tone_amplitude(y[-2048:], f_tone) / 4000
        if measured > limit + 0.01:
            fail(f"tone after the adapted notch at {20 * np.log10(measured):.1f} dB, "
                 f"limit {20 * np.log10(limit + 0.01):.1f} dB")
        cases += 1
    return cases


# Points of the report's phase curvature either side of 100 kHz, and the tolerance of the phase
# delay, which carries the CORDIC's angle errors times the curvature weight and the stack cubic
WSIDE = 2 * np.pi * 2.0**-11
PHASE_TOL = 2e-4


def stack_cubic(terms):
    """Float stack cubic in radians at phase, spread and curvature in radians and the log2-magnitude
    spread."""
    return nm.stack_float([v / (2 * np.pi) for v in terms[:3]] + [terms[3]]) * 2 * np.pi


def check_delay(rng):
    """Reported delays against the float response of the cascade of running notches."""
    w0 = 2 * np.pi * 0.1
    worst = [0.0, 0.0, 0.0]
    cases = 0
    for trial in range(60):
        snap = [[], []]
        for loop in range(2):
            for _ in range(8):
                f = float(rng.uniform(0.005, 0.495))
                near = trial % 3 == 0
                if near:
                    # A third of the trials put every notch between 3 and 10 kHz from 100 kHz
                    f = 0.1 + float(rng.choice([-1, 1])) * float(rng.uniform(0.003, 0.01))
                elif abs(f - 0.1) < 0.01:
                    f += 0.02
                k = int(rng.integers(3, 11))
                theta = int(round(f * 65536))
                # the bank holds every notch out of the guard band of its width
                if GUARD_LO[k - 3] < theta < GUARD_HI[k - 3]:
                    theta = GUARD_LO[k - 3] if theta < nm.BAND_SPLIT >> 16 else GUARD_HI[k - 3]
                snap[loop].append((int(rng.random() < 0.7), nm.cos_q15(theta), k,
                                   int(rng.integers(0, 256))))
        rep = nm.report(snap)
        for loop in range(2):
            # A cascade's delays are the sums over its sections. Summing per section keeps freqz
            # and group_delay well conditioned, where the product polynomial of 16 poles near the
            # unit circle is not.
            phase = 0.0
            curve = 0.0
            group = 0.0
            spread = 0.0
            closest = 1.0
            gated = [0.0] * 4
            single = 0.0
            for run, c, k, d in snap[loop]:
                if not run:
                    continue
                num, den = section_ba(c, k, d)
                _, h = signal.freqz(num, den, worN=[w0, w0 + WSIDE, w0 - WSIDE])
                _, gd = signal.group_delay((num, den), w=[w0])
                terms = (np.angle(h[0]), np.angle(h[1]) - np.angle(h[2]),
                         np.angle(h[1]) + np.angle(h[2]) - 2 * np.angle(h[0]),
                         np.log2(abs(h[1])) - np.log2(abs(h[2])))
                phase += terms[0]
                curve += terms[2]
                lo, hi = nm.gate_bounds(k - 3)
                if lo <= c <= hi:
                    gated = [g + t for g, t in zip(gated, terms)]
                    single += stack_cubic(terms)
                group += gd[0]
                spread += abs(gd[0])
                closest = min(closest, abs(np.arccos(c / 32768.0) / (2 * np.pi) - 0.1))
            stack = stack_cubic(gated) - single
            tp = -(phase + nm.CURVE_WEIGHT / 8 * curve + stack) / w0
            err_p = abs(rep[f"phase_delay{loop}"] / 65536 - tp)
            err_g = abs(rep[f"group_delay{loop}"] / 65536 - group)
            worst[0] = max(worst[0], err_p)
            if closest >= 0.01:
                worst[1] = max(worst[1], err_g)
                limit_g = 0.005
            else:
                worst[2] = max(worst[2], (err_g - 0.005) / max(spread, 1e-9))
                limit_g = 0.005 + 0.03 * spread
            if err_p > PHASE_TOL:
                fail(f"phase delay {rep[f'phase_delay{loop}'] / 65536:.6f}, freqz {tp:.6f}")
            if err_g > limit_g:
                fail(f"group delay {rep[f'group_delay{loop}'] / 65536:.6f}, group_delay "
                     f"{group:.6f} (closest notch {closest * 1e3:.1f} kHz from 100 kHz)")
            cases += 1
    print(f"{NAME}: worst phase delay error {worst[0]:.2e} samples, group delay error "
          f"{worst[1]:.2e} samples (notches 10 kHz or more from 100 kHz), "
          f"{worst[2]:.2e} of the summed section delays beyond 0.005 (closer)")
    return cases


def check_phase_bound():
    """The phase of one notch stays within 0.45 turns, so the report's per-notch wrap never cuts."""
    worst = 0.0
    cases = 0
    for k in range(3, 11):
        for theta in np.linspace(256, 32512, 97).astype(int):
            c = nm.cos_q15(int(theta))
            for d in (255, 191, 127, 0):
                num, den = section_ba(c, k, d)
                _, h = signal.freqz(num, den, worN=2048)
                worst = max(worst, float(np.max(np.abs(np.angle(h)))) / (2 * np.pi))
                cases += 1
    print(f"{NAME}: largest phase of one notch {worst:.3f} turns")
    if worst >= 0.45:
        fail(f"phase of one notch reaches {worst:.3f} turns")
    return cases


def check_tracking(rng):
    """CW tone stepped across frequencies: samples until the notch is within 2^-10 of it."""
    per = 3000
    freqs = [0.13, 0.17, 0.21, 0.25, 0.29, 0.20, 0.14]
    x = []
    for k, f in enumerate(freqs):
        t = np.arange(k * per, (k + 1) * per)
        x += list(np.clip(np.round(4000 * np.cos(2 * np.pi * f * t + 0.3 * k) +
                                   rng.normal(0, 150, per)), -32768, 32767).astype(int))
    bank = nm.Bank()
    words = [[word(width=1, freq=0.18)] + [0] * 7, [0] * 8]
    adapted = []
    for v in x:
        bank.sample(int(v), 0, 1, 4, words)
        adapted.append(bank.freq[0][0] / 65536)
    adapted = np.array(adapted)
    times = []
    for k, f in enumerate(freqs):
        err = np.abs(adapted[k * per:(k + 1) * per] - f)
        outside = np.nonzero(err >= 2.0**-10)[0]
        settle = 0 if len(outside) == 0 else int(outside[-1]) + 1
        jump = abs(f - freqs[k - 1]) if k > 0 else abs(f - 0.18)
        bound = 1000 if jump <= 0.04 + 1e-9 else 2000
        times.append(settle)
        if settle > bound:
            fail(f"tone at {f:.3f} after a step of {jump * 1e3:.0f} kHz: {settle} samples to "
                 f"converge, bound {bound}")
        if float(np.mean(err[-500:])) > 2.0**-12:
            fail(f"tone at {f:.3f}: mean error {np.mean(err[-500:]):.2e} over the last 500 samples")
    print(f"{NAME}: convergence after each step (samples): {times}")
    return len(freqs)


def main():
    rng = np.random.default_rng(7)
    counts = [check_response(rng), check_adapted(rng), check_delay(rng), check_tracking(rng),
              check_phase_bound()]
    print(f"{NAME}: {counts[0]} response points, {counts[1]} adapted notches, "
          f"{counts[2]} delay reports, {counts[3]} tracking steps, {counts[4]} phase bounds")
    if min(counts) == 0:
        fail("a check ran no case")
    if failures:
        print(f"FAIL {NAME}: {len(failures)} failures")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

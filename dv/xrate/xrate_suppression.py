#!/usr/bin/env python3
"""Canceller suppression in floating point: a standard pulse through the front end, cancelled at
the 250 kHz grid point of the cross-rate rule, measured as the weak slot's remaining correlation."""
import sys

import numpy as np

CIC = np.array([1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1], float)
FIR_HALF = [15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566]
FIR = np.array(FIR_HALF + FIR_HALF[-2::-1], float)
FE_DELAY = 55
TAPS = 64
LENGTH = 4000
# Limits the specification states for the grid placement alone
LIMIT_MEAN = 0.025
LIMIT_MAX = 0.04


def envelope(t):
    t = np.asarray(t, float)
    tc = np.clip(t, 0, None)
    return np.where(t > 0, (tc / 65.0) ** 2 * np.exp(2 * (1 - tc / 65.0)), 0.0)


def front_end(x):
    n = np.arange(len(x))
    mixed = 2 * x * np.exp(-2j * np.pi * n / 10)
    cic = np.convolve(mixed, CIC)[: len(x)] / 256
    return np.convolve(cic[3::4], FIR)[: len(x) // 4] / 32768


def received(t0):
    n = np.arange(LENGTH)
    return front_end(envelope(n - t0) * np.sin(2 * np.pi * 0.1 * (n - t0)))


def interpolated(template, position):
    grid = np.arange(TAPS)
    return (np.interp(position, grid, template.real, left=0, right=0)
            + 1j * np.interp(position, grid, template.imag, left=0, right=0))


def residual_fraction(template, weak, t0, phase=0.0):
    signal = received(t0)
    place = (16 * int(np.floor(t0)) + 16 * FE_DELAY) // 64
    exact = interpolated(template, np.arange(len(signal)) - (t0 + FE_DELAY) / 4)
    amp = np.vdot(exact, signal) / np.vdot(exact, exact) * np.exp(1j * phase)
    rebuilt = np.zeros(len(signal), complex)
    rebuilt[place:place + TAPS] = amp * template
    rest = signal - rebuilt

    def peak(x):
        return max(abs(np.vdot(weak, x[k:k + TAPS])) for k in range(place - 40, place + 40))

    return peak(rest) / peak(signal)


def main():
    raw = envelope(4 * np.arange(TAPS)).astype(complex)
    # received shape: the front end's output for a pulse whose tap 0 lies on the grid
    aligned = received(1001.0)
    filtered = aligned[(1001 + FE_DELAY) // 4:(1001 + FE_DELAY) // 4 + TAPS]
    starts = [1000 + s / 8 for s in range(32)]
    failed = False
    for name, template in (("raw envelope", raw), ("received shape", filtered)):
        values = [residual_fraction(template, raw, t0) for t0 in starts]
        mean, worst = float(np.mean(values)), float(np.max(values))
        print(f"{name}: remaining correlation mean {mean:.3f}, worst {worst:.3f}")
        if not (mean <= LIMIT_MEAN and worst <= LIMIT_MAX):
            failed = True
    for degrees in (3.6, 6.75):
        values = [residual_fraction(filtered, raw, t0, np.radians(degrees)) for t0 in starts]
        print(f"amplitude phase off by {degrees} degrees: mean {np.mean(values):.3f}, "
              f"worst {np.max(values):.3f}")
    print("FAIL xrate_suppression" if failed else "PASS xrate_suppression")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Checks the recommended carrier-loop settings of the tracking section in floating point: the
per-group phase noise at 10 dB per pulse and 8 pulses, the loop's steady noise, and the residual
error after 64 groups from a half-cycle start. It runs the loop equations of the specification
(gear included) without the fixed-point rounding, which is far below these figures."""
import math
import random
import sys

SAMPLE_NS = 1000.0
CARRIER_HZ = 100e3


def pulse_energy_width():
    """Integral of the squared standard eLoran envelope (t/65us)^2 exp(2 - 2t/65us), in seconds."""
    tau = 65e-6
    step = 0.1e-6
    total = 0.0
    t = 0.0
    while t < 1e-3:
        env = (t / tau) ** 2 * math.exp(2 - 2 * t / tau)
        total += env * env * step
        t += step
    return total


def group_noise_ns(snr_db, pulses):
    """Phase noise of a matched-filter estimate, per group, as a time error in ns.

    Per-pulse SNR is the RMS carrier at the envelope peak over the RMS noise in 90 to 110 kHz."""
    snr = 10 ** (snr_db / 10)
    energy_over_n0 = snr * pulse_energy_width() * 20e3
    sigma_rad = 1 / math.sqrt(2 * energy_over_n0 * pulses)
    return sigma_rad / (2 * math.pi * CARRIER_HZ) * 1e9


def run(kp_m, kp_e, ki_m, ki_e, gear, gear_len, groups, err0, drift, noise, rng):
    """Returns the slot-time error t - G (samples) after each group."""
    err = err0
    rate = 0.0
    count = 0
    out = []
    for _ in range(groups):
        passed = sum(count >= 4 * gear_len * j for j in (1, 2, 3))
        boost = 0 if gear_len == 0 else max(0, gear - passed)
        kp = kp_m * 2.0 ** -(7 + kp_e - boost)
        ki = ki_m * 2.0 ** -(7 + ki_e - 2 * boost)
        measured = err + (rng.gauss(0, noise) if noise else 0.0)
        rate += ki * measured
        err = err - kp * measured - rate + drift
        count += 1
        out.append(err)
    return out


def main():
    settings = dict(kp_m=64, kp_e=2, ki_m=64, ki_e=7, gear=3, gear_len=3)
    sigma_ns = group_noise_ns(10.0, 8)
    worst = 0.0
    for err0 in (5.0, -5.0, 2.0, 0.5):
        for drift in (0.0, 0.05, -0.05):
            worst = max(worst, abs(run(**settings, groups=64, err0=err0, drift=drift, noise=0.0,
                                       rng=None)[-1]))
    rng = random.Random(1)
    trials = 400
    square = 0.0
    for _ in range(trials):
        square += run(**settings, groups=64, err0=0.0, drift=0.0, noise=1.0, rng=rng)[-1] ** 2
    factor = math.sqrt(square / trials)
    steady_ns = factor * sigma_ns
    settle_ns = worst * SAMPLE_NS
    total_ns = math.sqrt(steady_ns ** 2 + settle_ns ** 2)
    print(f"track_gains: group noise {sigma_ns:.1f} ns at 10 dB and 8 pulses, loop factor {factor:.3f}, "
          f"steady {steady_ns:.1f} ns, residual after 64 groups {settle_ns:.1f} ns, total {total_ns:.1f} ns")
    if total_ns <= 40.0 and settle_ns <= 20.0:
        print("PASS track_gains")
        return 0
    print(f"FAIL track_gains: {total_ns:.1f} ns against the 40 ns carrier TOA target")
    return 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Floating-point study of the adaptive weights: null depth and SINR for the top-level targets.

Needs numpy and scipy (the python3-scipy package).
"""

import sys

import numpy as np
from scipy import linalg

NAME = "mvdr_scipy"
LOAD_SHIFT = 8          # L of NULL_LOAD at reset
INR_DB = 30.0           # interferer power over the noise of one channel of unit gain
SEPARATIONS = (30, 60, 90, 120, 150, 180)
HELD = (90, 120, 150, 180)   # separations held to the target, the others are reported
FLOOR_DB = -150.0
TARGET_INR_DB = -10.0   # interferer against the noise in the combined output
SINR_TOLERANCE_DB = 1.0
# estimated covariance: independent snapshots per block and trials per case
SNAPSHOTS = 1024
TRIALS = 200

failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 20:
        print(f"FAIL {NAME}: {text}")


def steering(theta, gain, psi):
    return np.array([np.cos(theta), np.sin(theta), gain * np.exp(1j * psi)])


def null_matrix(r, load_shift):
    """M = (R + trace(R) 2^-L I)^-1, the unit's matrix up to its positive scale."""
    loaded = r + np.trace(r).real / 2**load_shift * np.eye(3)
    return linalg.inv(loaded)


def weights(m, a, w):
    """Adaptive weights in the combine's convention, whose output is u^T x."""
    ma = m @ a
    return (w @ a) / (a.conj() @ ma) * np.conj(ma)


def weights_conjugation_error(m, a, w):
    """The same with M where conj(M) belongs, as a deliberate test bug."""
    return (w @ a) / (a.conj() @ m @ a) * (m @ np.conj(a))


def weights_textbook(r_loaded, a, w):
    """Independent form: h = R^-1 a (a^H conj(w)) / (a^H R^-1 a) for y = h^H x, and u = conj(h)."""
    ra = linalg.solve(r_loaded, a, assume_a="her")
    h = ra * (a.conj() @ np.conj(w)) / (a.conj() @ ra)
    return np.conj(h)


def figures(u, station, interferer, inr):
    """Interferer over noise and SINR of the combined output u^T x, in dB, station of unit power."""
    noise = np.vdot(u, u).real
    jam = inr * abs(u @ interferer) ** 2
    sig = abs(u @ station) ** 2
    # an exact null leaves rounding noise, so the ratio is floored at the printed -150 dB
    inr_db = max(10 * np.log10(max(jam, 1e-300) / noise), FLOOR_DB)
    return inr_db, 10 * np.log10(sig / (noise + jam))


def optimum_sinr_db(r, station):
    return 10 * np.log10((station.conj() @ linalg.solve(r, station, assume_a="her")).real)


def case(theta_s, separation_deg, gain, psi, e_weight):
    """Steering, covariance and programmed weights of one case."""
    theta_i = theta_s + np.radians(separation_deg)
    a_s = steering(theta_s, gain, psi)
    a_i = steering(theta_i, gain, psi)
    inr = 10 ** (INR_DB / 10)
    r = np.eye(3) + inr * np.outer(a_i, a_i.conj())
    # programmed weights: the loops' bearing, and with e_weight the E channel added in phase
    w = np.array([np.cos(theta_s), np.sin(theta_s), e_weight * np.conj(np.exp(1j * psi))])
    return a_s, a_i, inr, r, w


def check_identities(rng):
    """Distortionless response, agreement with the textbook form, invariance to the scales."""
    worst = 0.0
    for _ in range(200):
        gain = rng.uniform(0.2, 2.0)
        psi = rng.uniform(-np.pi, np.pi)
        a_s, a_i, inr, r, w = case(rng.uniform(0, 2 * np.pi), rng.uniform(0, 180), gain, psi, rng.integers(0, 2))
        w = w * rng.uniform(0.5, 1.0) * np.exp(1j * rng.uniform(-np.pi, np.pi))
        m = null_matrix(r, LOAD_SHIFT)
        u = weights(m, a_s, w)
        loaded = r + np.trace(r).real / 2**LOAD_SHIFT * np.eye(3)
        worst = max(worst,
                    abs(u @ a_s - w @ a_s) / abs(w @ a_s),
                    np.max(np.abs(u - weights_textbook(loaded, a_s, w))) / np.max(np.abs(u)),
                    np.max(np.abs(u - weights(37.5 * m, 0.01 * a_s, w))) / np.max(np.abs(u)))
    print(f"identities: worst relative error {worst:.2e} over 200 random cases (limit 1e-9)")
    if worst > 1e-9:
        fail(f"weights not distortionless or not equal to the textbook form: {worst:.2e}")


def check_rotation():
    """The figures depend on the separation alone, not on the station's bearing."""
    worst = 0.0
    for sep in SEPARATIONS:
        ref = None
        for theta_s in (0.0, 0.3, 1.2, 2.9, -2.0):
            a_s, a_i, inr, r, w = case(theta_s, sep, 1.0, np.pi / 2, 0)
            got = figures(weights(null_matrix(r, LOAD_SHIFT), a_s, w), a_s, a_i, inr)
            ref = ref or got
            worst = max(worst, abs(got[0] - ref[0]), abs(got[1] - ref[1]))
    print(f"bearing invariance: worst change {worst:.2e} dB over five station bearings (limit 1e-6)")
    if worst > 1e-6:
        fail(f"figures depend on the station bearing: {worst:.2e} dB")


def table(rng):
    print()
    print("Exact covariance, 30 dB interferer, unit noise per channel, loading trace x 2^-8, E gain 1.")
    print("INR is the interferer over the noise in the combined output, SINR for a station of unit")
    print("power; 'loops' programs the loops' bearing with WEIGHT2 zero, 'loops+E' adds the E")
    print("channel in phase. MVDR figures do not depend on the programmed weights. 'opt' is the")
    print("optimum SINR without loading, 'loss' the MVDR's shortfall from it. The 'est' columns")
    print(f"take the covariance from {SNAPSHOTS} snapshots, worst of {TRIALS} trials, and N8 puts M")
    print("where conj(M) belongs.")
    print()
    head = ("psi", "sep", "INR loops", "INR loops+E", "INR MVDR", "SINR MVDR", "SINR opt",
            "loss", "INR est worst", "SINR est short", "INR N8")
    print("  ".join(f"{h:>12}" for h in head))
    rows = []
    for psi_deg in (90, 45):
        psi = np.radians(psi_deg)
        for sep in SEPARATIONS:
            a_s, a_i, inr, r, w0 = case(0.3, sep, 1.0, psi, 0)
            w1 = case(0.3, sep, 1.0, psi, 1)[4]
            m = null_matrix(r, LOAD_SHIFT)
            u = weights(m, a_s, w0)
            inr_mvdr, sinr_mvdr = figures(u, a_s, a_i, inr)
            inr_loops = figures(w0, a_s, a_i, inr)[0]
            inr_both = figures(w1, a_s, a_i, inr)[0]
            sinr_opt = optimum_sinr_db(r, a_s)
            inr_bug = figures(weights_conjugation_error(m, a_s, w0), a_s, a_i, inr)[0]

            # covariance estimated from snapshots, as a block of the unit would see it
            worst_inr, short = -np.inf, 0.0
            for _ in range(TRIALS):
                n = (rng.standard_normal((3, SNAPSHOTS)) + 1j * rng.standard_normal((3, SNAPSHOTS))) / np.sqrt(2)
                j = (rng.standard_normal(SNAPSHOTS) + 1j * rng.standard_normal(SNAPSHOTS)) * np.sqrt(inr / 2)
                x = n + np.outer(a_i, j)
                r_est = x @ x.conj().T / SNAPSHOTS
                got = figures(weights(null_matrix(r_est, LOAD_SHIFT), a_s, w0), a_s, a_i, inr)
                worst_inr = max(worst_inr, got[0])
                short = max(short, sinr_mvdr - got[1])
            rows.append(dict(psi=psi_deg, sep=sep, inr_loops=inr_loops, inr_both=inr_both,
                             inr=inr_mvdr, sinr=sinr_mvdr, opt=sinr_opt, est_inr=worst_inr,
                             est_short=short, bug=inr_bug))
            vals = (psi_deg, sep, inr_loops, inr_both, inr_mvdr, sinr_mvdr, sinr_opt,
                    sinr_mvdr - sinr_opt, worst_inr, short, inr_bug)
            print("  ".join(f"{v:>12}" if isinstance(v, int) else f"{v:>12.2f}" for v in vals))
    return rows


def judge(rows):
    for row in rows:
        where = f"psi {row['psi']}, separation {row['sep']}"
        if row["sep"] in HELD:
            if row["inr"] > TARGET_INR_DB or row["est_inr"] > TARGET_INR_DB:
                fail(f"{where}: interferer {row['inr']:.2f} dB (estimated worst {row['est_inr']:.2f}) "
                     f"above the target {TARGET_INR_DB} dB")
        if row["est_short"] > SINR_TOLERANCE_DB / 2:
            fail(f"{where}: estimated covariance loses {row['est_short']:.2f} dB against the exact "
                 f"MVDR, more than half the target's {SINR_TOLERANCE_DB} dB")
        if row["sinr"] > row["opt"] + 1e-9:
            fail(f"{where}: MVDR SINR above the optimum")
    # a conjugation error is seen at E phases of 90 and 45 degrees, and not at 0
    for row in rows:
        if row["sep"] == 90 and row["bug"] <= 0.0:
            fail(f"psi {row['psi']}: M in place of conj(M) still nulls at 90 degrees ({row['bug']:.2f} dB)")
    a_s, a_i, inr, r, w = case(0.3, 90, 1.0, 0.0, 0)
    m = null_matrix(r, LOAD_SHIFT)
    same = np.max(np.abs(weights(m, a_s, w) - weights_conjugation_error(m, a_s, w)))
    print(f"\nM in place of conj(M) at an E phase of 0: weights differ by {same:.2e} (the error is hidden)")
    if same > 1e-9:
        fail("with real steering the conjugation error should not change the weights")


def main():
    rng = np.random.default_rng(20261221)
    check_identities(rng)
    check_rotation()
    rows = table(rng)
    judge(rows)
    if failures:
        print(f"FAIL {NAME}: {len(failures)} checks failed")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

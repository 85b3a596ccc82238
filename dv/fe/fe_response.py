#!/usr/bin/env python3
"""Floating-point check of the front-end response (SciPy), and of the bit-exact model's delay.

Needs numpy and scipy (pip install scipy, or the python3-scipy package).
"""

import re
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fe_model  # noqa: E402

NAME = "fe_response"
ROOT = Path(__file__).resolve().parents[2]
FS_IN = 1.0e6
FS_FIR = 250.0e3

# Figures of the front-end section, with the last digit as margin
PASSBAND_RIPPLE_DB = 0.09
IMAGE_DB = -100.0
ALIAS4_DB = -107.0
ALIAS16_DB = -75.0

failures = []


def check(ok, what):
    print(("ok   " if ok else "FAIL ") + what)
    if not ok:
        failures.append(what)


def cascade(f):
    """|CIC x FIR| for baseband frequency f (Hz) at the 1 MHz input rate, DC gain 1."""
    w_in = 2 * np.pi * f / FS_IN
    _, h_cic = signal.freqz(fe_model.CIC_TAPS, worN=w_in)
    w_fir = 2 * np.pi * f / FS_FIR
    _, h_fir = signal.freqz(fe_model.FIR_TAPS, worN=w_fir)
    return np.abs(h_cic) / fe_model.CIC_TAPS.sum() * np.abs(h_fir) / fe_model.FIR_TAPS.sum()


def db(x):
    return 20 * np.log10(np.maximum(x, 1e-300))


def band(lo, hi, points=4001):
    return np.linspace(lo, hi, points)


def pkg_constant(name):
    text = (ROOT / "rtl" / "bg_pkg.sv").read_text()
    found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
    if not found:
        raise SystemExit(f"FAIL {NAME}: {name} not found in bg_pkg")
    return int(found.group(1))


def main():
    # Coefficients as specified
    check(len(fe_model.FIR_TAPS) == 27 and np.array_equal(fe_model.FIR_TAPS, fe_model.FIR_TAPS[::-1]),
          "FIR has 27 symmetric taps")
    check(int(fe_model.FIR_TAPS.sum()) == 32768, "FIR taps sum to 32768")
    check(int(fe_model.CIC_TAPS.sum()) == 256, "CIC gain is 256")

    # Passband, image and aliasing, in floating point
    pb = cascade(band(-10e3, 10e3))
    ripple = db(pb.max()) - db(pb.min())
    check(ripple <= PASSBAND_RIPPLE_DB, f"passband ripple {ripple:.4f} dB <= {PASSBAND_RIPPLE_DB} dB")
    ref = pb.max()
    image = db(cascade(band(-210e3, -190e3)).max() / ref)
    check(image <= IMAGE_DB, f"mixer image {image:.1f} dB <= {IMAGE_DB} dB")
    alias4 = max(db(cascade(band(c - 10e3, c + 10e3)).max() / ref) for c in (250e3, -250e3, 500e3, -500e3))
    check(alias4 <= ALIAS4_DB, f"aliasing into +-10 kHz at 250 kHz {alias4:.1f} dB <= {ALIAS4_DB} dB")
    alias16 = max(db(cascade(band(62.5e3 * k - 10e3, 62.5e3 * k + 10e3)).max() / ref)
                  for k in range(-8, 9) if k != 0)
    check(alias16 <= ALIAS16_DB, f"aliasing into +-10 kHz at 62.5 kHz {alias16:.1f} dB <= {ALIAS16_DB} dB")

    # Group delay: CIC 6 input samples, FIR 13 samples at 250 kHz, plus the decimation phase
    w = np.linspace(0.001, 0.2, 50)
    _, gd_fir = signal.group_delay((fe_model.FIR_TAPS.astype(float), [1.0]), w=w)
    _, gd_cic = signal.group_delay((fe_model.CIC_TAPS.astype(float), [1.0]), w=w)
    check(np.allclose(gd_fir, 13.0) and np.allclose(gd_cic, 6.0), "group delays are 13 (FIR) and 6 (CIC)")
    delay = 4 * 13 + 6 - 3
    check(pkg_constant("BG_FE_DELAY_Q4") == 16 * delay, f"BG_FE_DELAY_Q4 is 16 x {delay}")
    check(pkg_constant("BG_FE_ACQ_DELAY_Q4") == 16 * (delay - 12), f"BG_FE_ACQ_DELAY_Q4 is 16 x {delay - 12}")

    # The bit-exact model puts a tone where the delay says: output m is input time 4m - 55
    rng = np.random.default_rng(7)
    n = 6000
    t = np.arange(n)
    worst_phase = 0.0
    worst_gain = 0.0
    for f in (-9e3, -4e3, 0.0, 2.5e3, 7e3, 10e3):
        amp = 12000.0
        phi = rng.uniform(0, 2 * np.pi)
        x = np.round(amp * np.cos(2 * np.pi * (100e3 + f) / FS_IN * t + phi)).astype(np.int64)
        bb = fe_model.front_end(x, x, 15)
        m = np.arange(len(bb))[600:]
        out = bb[600:, 0] + 1j * bb[600:, 1]
        expect = np.exp(1j * (2 * np.pi * f / FS_IN * (4 * m - delay) + phi))
        est = np.vdot(expect, out) / len(m)
        worst_phase = max(worst_phase, abs(np.angle(est)))
        worst_gain = max(worst_gain, abs(db(abs(est) / (amp * cascade(np.array([f]))[0]))))
        acq = fe_model.acquisition(bb)
        k = np.arange(len(acq))[150:]
        acq_out = acq[150:, 0] + 1j * acq[150:, 1]
        acq_expect = np.exp(1j * (2 * np.pi * f / FS_IN * (16 * k - (delay - 12)) + phi))
        acq_est = np.vdot(acq_expect, acq_out) / len(k)
        worst_phase = max(worst_phase, abs(np.angle(acq_est)))
    check(worst_phase < 2e-3, f"model tone phase against the delay constants, worst {worst_phase:.2e} rad")
    check(worst_gain < 0.01, f"model tone gain against the float response, worst {worst_gain:.4f} dB")

    print(f"figures: ripple {ripple:.4f} dB, image {image:.1f} dB, alias 250 kHz {alias4:.1f} dB, "
          f"alias 62.5 kHz {alias16:.1f} dB, delay {delay} samples")
    if failures:
        print(f"FAIL {NAME}: {len(failures)} checks failed")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

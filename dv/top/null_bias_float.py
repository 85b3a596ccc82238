#!/usr/bin/env python3
"""Floating-point study of the carrier TOA bias that a nulled CW interferer leaves through the
adaptive weights, in the scene of target_null_bias, against the loading L, the signature average K
and the gate. Needs numpy. It prints figures and judges nothing."""

import numpy as np

CODE_A, CODE_B = 0x00AC, 0x0006   # master phase codes, bit set for a minus pulse
PULSES = 8
SPACING_S = 320e-6
GRI_S = 5600e-6
CW_OFFSET_HZ = 4300.0             # 104.3 kHz against the 100 kHz carrier
CW_DB = 20.0                      # CW amplitude over the stations' peak
BEARING = np.pi / 4
SEPARATION = np.pi / 2
CARRIER_NS = 10000.0


def envelope(t_us):
    r = np.asarray(t_us, float) / 65.0
    return np.where((r > 0) & (r < 500 / 65.0), r * r * np.exp(2 - 2 * r), 0.0)


# 64-tap template at 250 kHz from the pulse start, tracking point 30 us in
TEMPLATE = envelope(4.0 * np.arange(64))


def cw_leak(group, offset_hz=CW_OFFSET_HZ, cw_db=CW_DB):
    """CW at the tracking point over the station's own, both summed over the group's pulses."""
    code = CODE_A if group % 2 == 0 else CODE_B
    sign = np.array([-1.0 if (code >> p) & 1 else 1.0 for p in range(PULSES)])
    over_pulses = np.sum(sign * np.exp(2j * np.pi * offset_hz * SPACING_S * np.arange(PULSES)))
    over_taps = np.sum(TEMPLATE * np.exp(2j * np.pi * offset_hz * 4e-6 * np.arange(64)))
    station = PULSES * np.sum(TEMPLATE * TEMPLATE)
    amplitude = 10 ** (cw_db / 20)
    return amplitude * over_pulses * over_taps / station * np.exp(2j * np.pi * offset_hz * GRI_S * group)


def toa_errors(load, avg, gated, groups, offset_hz=CW_OFFSET_HZ, cw_db=CW_DB, psi=np.pi / 2):
    """Carrier TOA error per group in ns (NaN before the signature is valid).

    The signature is the station's steering vector plus the CW's times the leak, averaged like the
    slot's signature, and each group's combined point adds its own leak. Noise-free, so R holds the
    CW and, without the gate, the two stations' mean power."""
    v_s = np.array([np.cos(BEARING), np.sin(BEARING), np.exp(1j * psi)])
    v_c = np.array([np.cos(BEARING + SEPARATION), np.sin(BEARING + SEPARATION), np.exp(1j * psi)])
    w = np.array([np.cos(BEARING), np.sin(BEARING), 0.0])
    p_cw = 10 ** (cw_db / 10) / 2
    t_us = np.arange(0, 500, 1.0)
    p_station = 0.0 if gated else 2 * PULSES * np.sum(envelope(t_us) ** 2) / 2 / (GRI_S * 1e6)
    r = p_cw * np.outer(v_c, v_c.conj()) + p_station * np.outer(v_s, v_s.conj())
    m = np.linalg.inv(r + np.trace(r).real / 2**load * np.eye(3))

    errors = []
    sig = None
    count = 0
    for g in range(groups):
        leak = cw_leak(g, offset_hz, cw_db)
        if sig is not None and count >= 2**avg:
            a = v_s + sig * v_c
            ma = m @ a
            u = (w @ a) / (a.conj() @ ma) * np.conj(ma)
            y = u @ (v_s + leak * v_c)
            errors.append(-np.angle(y / (w @ v_s)) / (2 * np.pi) * CARRIER_NS)
        else:
            errors.append(np.nan)

        # the group's own window updates the signature after its weights
        sig = leak if sig is None else sig + (leak - sig) / 2**avg
        count += 1
    return np.array(errors)


def main():
    print("CW leak at the tracking point over the station's, groups A and B: %.2f and %.2f"
          % (abs(cw_leak(0)), abs(cw_leak(1))))
    print("gate  L  K   mean of the test's 12 groups   long-run mean   per-group RMS about it")
    for gated in (False, True):
        for load in (8, 10, 12):
            for avg in (1, 4):
                groups = 24 if avg == 1 else 40
                short = toa_errors(load, avg, gated, groups)[-12:]
                long_run = toa_errors(load, avg, gated, 400)[50:]
                spread = np.sqrt(np.nanmean((long_run - np.nanmean(long_run)) ** 2))
                print("%-4s %2d %2d %13.2f ns %22.2f ns %12.1f ns"
                      % ("on" if gated else "off", load, avg, np.nanmean(short),
                         np.nanmean(long_run), spread))
    for psi in (90, 45):
        e = toa_errors(8, 1, False, 24, psi=np.radians(psi))
        print("E phase %d degrees, L 8, K 1, no gate: %.2f ns" % (psi, np.nanmean(e[-12:])))
    # at 24 / GRI the leak repeats every two groups instead of turning
    for offset in (CW_OFFSET_HZ, 24 / GRI_S):
        e = toa_errors(8, 1, False, 24, offset_hz=offset)
        print("CW %.1f Hz above the carrier, L 8, K 1, no gate: %.2f ns" % (offset, np.nanmean(e[-12:])))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Bit-exact model of bg_fe, written from the front-end section of the specification."""

import numpy as np

# Ten-phase mixer table: round(32767 cos), -round(32767 sin)
MIX_COS = [round(32767 * np.cos(2 * np.pi * p / 10)) for p in range(10)]
MIX_NEG_SIN = [-round(32767 * np.sin(2 * np.pi * p / 10)) for p in range(10)]

# CIC (1 + z^-1 + z^-2 + z^-3)^4
CIC_TAPS = np.array([1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1], dtype=np.int64)

# FIR taps 0 to 13, mirrored
FIR_HALF = [15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566]
FIR_TAPS = np.array(FIR_HALF + FIR_HALF[-2::-1], dtype=np.int64)


def sat16(v):
    return np.clip(v, -32768, 32767)


def dc_removal(x, shift):
    """y[n] = sat16(x - round_half_up(acc / 2^16)); acc += floor((x * 2^16 - acc) / 2^k)."""
    acc = 0
    y = np.zeros(len(x), dtype=np.int64)
    for i, xi in enumerate(int(v) for v in x):
        est = (acc + (1 << 15)) >> 16
        y[i] = min(max(xi - est, -32768), 32767)
        acc = acc + (((xi << 16) - acc) >> shift)
        assert -(1 << 31) <= acc < (1 << 31)
    return y


def mixer(y):
    n = np.arange(len(y))
    c = np.array(MIX_COS, dtype=np.int64)[n % 10]
    s = np.array(MIX_NEG_SIN, dtype=np.int64)[n % 10]
    re = (y * c + (1 << 12)) >> 13
    im = (y * s + (1 << 12)) >> 13
    return re, im


def cic(v):
    """c[m] = sum g[i] v[4m + 3 - i], v zero before sample 0."""
    full = np.convolve(v, CIC_TAPS)
    count = len(v) // 4
    c = full[4 * np.arange(count) + 3]
    assert np.all(np.abs(c) < (1 << 25))
    return c


def fir(d):
    acc = np.convolve(d, FIR_TAPS)[: len(d)]
    return sat16((acc + (1 << 16)) >> 17)


def front_end(a, b, shift, e=None):
    """Return the 250 kHz outputs as an (M, 4) array of re_A, im_A, re_B, im_B, or with the E
    channel's samples an (M, 6) array that adds re_E, im_E."""
    chans = []
    for x in (a, b) if e is None else (a, b, e):
        y = dc_removal(x, shift)
        for v in mixer(y):
            c = cic(v)
            d = (c + (1 << 6)) >> 7
            chans.append(fir(d))
    return np.stack(chans, axis=1)


def acquisition(bb):
    """Every fourth 250 kHz output, m = 4k + 3."""
    return bb[3::4]

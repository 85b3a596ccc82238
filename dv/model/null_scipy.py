#!/usr/bin/env python3
"""Floating-point checks of the nulling model's matrix (SciPy).

1. For random Hermitian positive definite Rs, M must equal the adjugate of the loaded matrix
   Rs + (t >> L) I, that is det x inv from scipy.linalg, times 2^-(2 sr + sm), within
   1 LSB for the normalization's floor plus the scaling's floor carried through the cofactors.
2. A directional interferer 30 dB above the noise, through the model's whole sample path:
   minimum-variance weights from M toward eight look directions must suppress it by at least
   30 dB against conventional weights, and agree within 0.5 dB with the same weights from the
   floating-point inverse of the loaded matrix. With L 8 the loading alone limits the
   suppression to about 47 dB here.
Needs numpy and scipy (the python3-scipy package) and g++.
"""

import subprocess
import sys
from pathlib import Path

import numpy as np
from scipy import linalg

NAME = "null_scipy"
ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "null_scipy"
failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 20:
        print(f"FAIL {NAME}: {text}")


def build_front():
    BUILD.mkdir(parents=True, exist_ok=True)
    exe = BUILD / "null_front"
    cmd = ["g++", "-O2", "-std=c++17", "-Idv/model", "-o", str(exe), "dv/model/test_null_scipy.cpp",
           "dv/model/bg_null.cpp"]
    subprocess.run(cmd, cwd=ROOT, check=True)
    return exe


def run_front(exe, lines):
    out = subprocess.run([str(exe)], input="\n".join(lines) + "\n", capture_output=True, text=True,
                         check=True)
    return out.stdout.splitlines()


def parse_adj(words):
    """dl[3], sr, sm, sat, x_low, X, diag[3], off[6] -> a dict and the complex matrix M"""
    v = [int(w) for w in words]
    a = {"dl": v[0:3], "sr": v[3], "sm": v[4], "sat": v[5], "x_low": v[6], "x": v[7]}
    diag, off = v[8:11], v[11:17]
    m = np.zeros((3, 3), complex)
    for c in range(3):
        m[c, c] = diag[c]
    for k, (i, j) in enumerate([(0, 1), (0, 2), (1, 2)]):
        m[i, j] = complex(off[2 * k], off[2 * k + 1])
        m[j, i] = np.conj(m[i, j])
    return a, m


def hermitian(rs):
    r = np.diag(np.array(rs[0:3], float)).astype(complex)
    for k, (i, j) in enumerate([(0, 1), (0, 2), (1, 2)]):
        r[i, j] = complex(rs[3 + 2 * k], rs[4 + 2 * k])
        r[j, i] = np.conj(r[i, j])
    return r


def loaded(rs, l):
    t = rs[0] + rs[1] + rs[2]
    r = hermitian(rs)
    return r + (t >> l) * np.eye(3)


def adjugate_check(exe, rng):
    """Random Hermitian positive definite Rs over the whole range of the 32-bit entries"""
    cases = []
    lines = []
    while len(cases) < 400:
        g = rng.standard_normal((3, 3)) + 1j * rng.standard_normal((3, 3))
        # eigenvalues spread over up to 40 dB, so the loading decides the conditioning in some cases
        e = 10.0 ** rng.uniform(-4, 0, 3)
        q, _ = linalg.qr(g)
        r = q @ np.diag(e) @ q.conj().T
        scale = 2.0 ** rng.uniform(4, 30.5) / np.max(np.real(np.diag(r)))
        r = r * scale
        rs = [int(np.floor(np.real(r[c, c]))) for c in range(3)]
        for i, j in [(0, 1), (0, 2), (1, 2)]:
            rs += [int(np.floor(np.real(r[i, j]))), int(np.floor(np.imag(r[i, j])))]
        rs = [max(-2**31, min(2**31 - 1, v)) for v in rs]
        # the floor can leave a small matrix indefinite, which is no longer the case under test
        if np.min(linalg.eigvalsh(hermitian(rs))) < 1.0:
            continue
        l = int(rng.integers(0, 16))
        cases.append((rs, l))
        lines.append("adj " + " ".join(str(v) for v in [l] + rs))
    out = run_front(exe, lines)
    if len(out) != len(cases):
        fail(f"adjugate: {len(out)} answers to {len(cases)} cases")
        return
    worst = 0.0
    worst_bound = 0.0
    checked = 0
    for (rs, l), text in zip(cases, out):
        words = text.split()
        if words[0] != "adj":
            fail(f"adjugate: unparsed answer {text}")
            continue
        a, m = parse_adj(words[1:])
        rl = loaded(rs, l)
        if a["x_low"]:
            # the loaded matrix is positive definite, so its largest cofactor is positive
            fail(f"adjugate: X <= 0 for positive definite Rs {rs} L {l}")
            continue
        det = np.real(linalg.det(rl))
        adj = det * linalg.inv(rl)
        ref = adj * 2.0 ** (-(2 * a["sr"] + a["sm"]))
        # scaling error: each cofactor part sums three real products whose factors are floored by
        # under 1 (scaled units, only when sr > 0): at most 3 (2 E + 1), E the largest entry
        if a["sr"] > 0:
            e_max = max(np.max(np.abs(np.real(rl))), np.max(np.abs(np.imag(rl)))) / 2.0**a["sr"]
            carried = 3 * (2 * e_max + 1) * 2.0 ** (-a["sm"])
        else:
            carried = 0.0
        bound = 1.0 + carried + 1e-6 * np.max(np.abs(ref))
        err = np.max(np.abs(np.concatenate([np.real(m - ref).ravel(), np.imag(m - ref).ravel()])))
        diag_max = max(np.real(np.diag(m)))
        if not (16384 <= diag_max <= 32767):
            fail(f"adjugate: largest diagonal {diag_max} outside [2^14, 2^15)")
        if a["sat"]:
            fail(f"adjugate: positive definite Rs {rs} L {l} saturated")
        if err > bound:
            fail(f"adjugate: Rs {rs} L {l}: error {err:.2f} LSB above its bound {bound:.2f}")
        worst = max(worst, err)
        worst_bound = max(worst_bound, bound)
        checked += 1
    print(f"adjugate: {checked} random positive definite matrices, worst error {worst:.3f} LSB "
          f"(largest bound {worst_bound:.2f} LSB)")


def interferer_check(exe, rng):
    """One direction 30 dB above white noise on each channel, through blocks of 4,096 samples"""
    b, blocks = 12, 4
    n = blocks << b
    a = rng.standard_normal(3) + 1j * rng.standard_normal(3)
    a = a / linalg.norm(a)
    sigma = 250.0
    amp = sigma * np.sqrt(2) * 10 ** (30 / 20) * np.sqrt(3) / np.sqrt(2)
    g = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) / np.sqrt(2)
    x = np.outer(g * amp, a) + sigma * (rng.standard_normal((n, 3)) + 1j * rng.standard_normal((n, 3)))
    xi = np.clip(np.round(x.real), -32768, 32767).astype(int) + 1j * np.clip(np.round(x.imag), -32768,
                                                                              32767).astype(int)
    lines = ["cfg 1 %d 2 8 128" % b]
    for k in range(n):
        v = []
        for c in range(3):
            v += [int(xi[k, c].real), int(xi[k, c].imag)]
        lines.append("s %d " % k + " ".join(str(w) for w in v))
    out = run_front(exe, lines)
    if len(out) != blocks:
        fail(f"interferer: {len(out)} block ends, {blocks} expected")
        return
    words = out[-1].split()
    if words[0] != "end" or words[3] != "0" or words[4] != "1" or words[5] != "0":
        fail(f"interferer: last block not published as a matrix: {out[-1]}")
        return
    rs = [int(w) for w in words[6:15]]
    adj_info, m = parse_adj(words[15:])
    if adj_info["sat"]:
        fail("interferer: the matrix saturated")
    ref = linalg.inv(loaded(rs, 8))

    # minimum-variance weights toward random look directions: the interferer's power against the
    # conventional weights b / |b|^2
    def suppression(mat, look):
        w = mat @ look
        w = w / np.vdot(w, look).conj()
        w0 = look / np.vdot(look, look)
        return 10 * np.log10(abs(np.vdot(w, a)) ** 2 / abs(np.vdot(w0, a)) ** 2)

    looks = []
    while len(looks) < 8:
        look = rng.standard_normal(3) + 1j * rng.standard_normal(3)
        look = look / linalg.norm(look)
        if abs(np.vdot(look, a)) < 0.9:
            looks.append(look)
    got = [suppression(m, look) for look in looks]
    want = [suppression(ref, look) for look in looks]
    print(f"interferer: suppressed by {-max(got):.1f} to {-min(got):.1f} dB over 8 look directions "
          f"(floating-point inverse {-max(want):.1f} to {-min(want):.1f} dB)")
    if max(got) > -30:
        fail(f"interferer: suppressed by only {-max(got):.1f} dB, not 30 dB")
    worst = max(abs(g - w) for g, w in zip(got, want))
    if worst > 0.5:
        fail(f"interferer: {worst:.2f} dB from the floating-point inverse")


def main():
    exe = build_front()
    rng = np.random.default_rng(1)
    adjugate_check(exe, rng)
    interferer_check(exe, rng)
    if failures:
        print(f"FAIL {NAME}: {len(failures)} failures")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

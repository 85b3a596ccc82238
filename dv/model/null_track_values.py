#!/usr/bin/env python3
"""Expected values of model_null_track's worked cases, from a separate implementation of the
tracking section's weight steps and the acquisition section's fold."""


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def fits(x, bits):
    return -(1 << (bits - 1)) <= x < (1 << (bits - 1))


def entry(diag, off, i, j):
    if i == j:
        return diag[i], 0
    lo, hi = min(i, j), max(i, j)
    re, im = off[(lo, hi)]
    return (re, im) if i < j else (re, -im)


def times(diag, off, v, rows=3):
    """The first `rows` entries of M v, v a list of (re, im)."""
    out = []
    for i in range(rows):
        re = im = 0
        for j in range(3):
            mr, mi = entry(diag, off, i, j)
            vr, vi = v[j]
            re += mr * vr - mi * vi
            im += mr * vi + mi * vr
        out.append((re, im))
    return out


def weights(diag, off, sig, w, den_e):
    sh = 0
    while not all(fits(c >> sh, 16) for part in sig for c in part):
        sh += 1
    alpha = [(re >> sh, im >> sh) for re, im in sig]
    if all(a == (0, 0) for a in alpha):
        return "zero alpha", {}

    b = times(diag, off, alpha)
    sb = 0
    while not all(fits(c >> sb, 18) for part in b for c in part):
        sb += 1
    beta = [(re >> sb, im >> sb) for re, im in b]

    den = sum(a[0] * c[0] + a[1] * c[1] for a, c in zip(alpha, beta))
    if den < (1 << den_e):
        return "den", {"den": den}

    num_re = sum(wr * ar - wi * ai for (wr, wi), (ar, ai) in zip(w, alpha))
    num_im = sum(wr * ai + wi * ar for (wr, wi), (ar, ai) in zip(w, alpha))
    sn = 0
    while not (fits(num_re >> sn, 18) and fits(num_im >> sn, 18)):
        sn += 1
    nu = (num_re >> sn, num_im >> sn)

    e = den.bit_length() - 1
    dn = den << (17 - e) if e <= 17 else den >> (e - 17)
    rec = (1 << 35) // dn
    f = (rnd(nu[0] * rec, 18), rnd(nu[1] * rec, 18))
    t = e - sn
    steps = {"sh": sh, "sb": sb, "sn": sn, "e": e, "den": den, "rec": rec, "f": f, "T": t}
    if t < 1:
        return "T below 1", steps
    u = []
    for br, bi in beta:
        ur = rnd(f[0] * br + f[1] * bi, t)
        ui = rnd(f[1] * br - f[0] * bi, t)
        if not (fits(ur, 18) and fits(ui, 18)):
            return "u out of range", steps
        u.append((ur, ui))
    steps["u"] = u
    return "adaptive", steps


def fold(diag, off, x):
    return [tuple(max(-32768, min(32767, rnd(v, 15))) for v in part) for part in times(diag, off, x, rows=2)]


def main():
    zero_off = {(0, 1): (0, 0), (0, 2): (0, 0), (1, 2): (0, 0)}
    print("scaled identity:", weights([16384] * 3, zero_off, [(1000, 0), (0, 0), (0, 0)],
                                      [(16384, 0), (0, 0), (0, 0)], 16))
    off = {(0, 1): (3000, -1500), (0, 2): (-2000, 4000), (1, 2): (500, 2500)}
    sig = [(123456, -65432), (-54321, 98765), (40000, 70000)]
    w = [(0x4000, 0), (0, 0x2000), (0x1000, -0x800)]
    print("complex case:", weights([20000, 15000, 9000], off, sig, w, 16))
    for den_e in (32, 33, 40):
        print("complex case, DEN_E %d:" % den_e, weights([20000, 15000, 9000], off, sig, w, den_e)[0])
    wild = {(0, 1): (-32768, 0), (0, 2): (0, 0), (1, 2): (0, 0)}
    print("range case:", weights([32767, 32767, 1], wild, [(10000, 0), (9000, 0), (0, 0)],
                                 [(32767, 0), (32767, 0), (0, 0)], 0)[0])
    print("shift case:", weights([1, 1, 1], zero_off, [(1, 0), (0, 0), (0, 0)], [(16384, 0), (0, 0), (0, 0)], 0))
    fold_off = {(0, 1): (1000, -2000), (0, 2): (0, 16384), (1, 2): (-32768, 0)}
    print("fold:", fold([16384, 8192, 0], fold_off, [(100, -50), (-300, 200), (32767, -32768)]))


if __name__ == "__main__":
    main()

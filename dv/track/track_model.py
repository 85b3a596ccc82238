#!/usr/bin/env python3
"""Bit-accurate model of the tracking unit, written from its specification, and the stimulus
generator of its unit tests. Writes the stimulus and the expected output beats of one test."""
import argparse
import math
import os
import random

RES_OK, RES_BLANK, RES_LOST, RES_TOKEN = 0, 1, 2, 3
W_CTRL, W_PULSES, W_WEIGHT0, W_WEIGHT1, W_LOOP, W_LOCK = 0, 6, 9, 10, 11, 12


def rnd(x):
    return math.floor(x + 0.5)


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


def rshift_round(value, shift):
    """Round half up of value / 2^shift."""
    return (value + (1 << (shift - 1))) >> shift


# Constant tables
ALIGN = [(rnd(32767 * math.cos(2 * math.pi * k / 10)), rnd(32767 * math.sin(2 * math.pi * k / 10)))
         for k in range(10)]
LOG_T = [rnd(4096 * math.log2(1 + m / 256)) for m in range(256)]
CORR = {n: rnd(2560 * math.log10((n - 1) / n)) for n in range(2, 17)}
RECIP = {n: rnd(65536 / n) for n in range(1, 17)}


# Library CORDIC: half-turn pre-rotation, ITER shift-add steps, results rounded half up
def cordic(x, y, angle, rotate, in_w, angle_w=16, iters=16, guard=2, angle_guard=4):
    xy_w = in_w + 2 + guard
    z_w = angle_w + angle_guard
    atan = []
    for i in range(iters):
        a40 = math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 40 + 0.5)
        atan.append((a40 + (1 << (40 - z_w - 1))) >> (40 - z_w))
    zmask = (1 << z_w) - 1
    if rotate:
        flip = ((angle >> (angle_w - 1)) ^ (angle >> (angle_w - 2))) & 1
        z = ((angle << angle_guard) ^ (flip << (z_w - 1))) & zmask
    else:
        flip = 1 if x < 0 else 0
        z = (flip << (z_w - 1)) & zmask
    xq = wrap(x << guard, xy_w)
    yq = wrap(y << guard, xy_w)
    if flip:
        xq, yq = wrap(-xq, xy_w), wrap(-yq, xy_w)
    for i in range(iters):
        if rotate:
            ccw = not (z >> (z_w - 1)) & 1
        else:
            ccw = yq < 0
        xs, ys = xq >> i, yq >> i
        if ccw:
            xq, yq, z = wrap(xq - ys, xy_w), wrap(yq + xs, xy_w), (z - atan[i]) & zmask
        else:
            xq, yq, z = wrap(xq + ys, xy_w), wrap(yq - xs, xy_w), (z + atan[i]) & zmask
    out_w = in_w + 2
    xo = wrap((xq + (1 << (guard - 1))) >> guard, out_w)
    yo = wrap((yq + (1 << (guard - 1))) >> guard, out_w)
    zo = (((z + (1 << (angle_guard - 1))) & zmask) >> angle_guard) & ((1 << angle_w) - 1)
    if not rotate and x == 0 and y == 0:
        zo = 0
    return xo, yo, zo


# Carrier phase delay of the front end's DC removal per DC_SHIFT, 2^-16 samples (specification table)
DC_DELAY = [-131072, -83272, -43232, -21124, -10330, -5096, -2529, -1260,
            -629, -314, -157, -78, -39, -20, -10, -5]
INDEX_MOD = 1 << 34


def notch_rotation(tau):
    alpha = ((tau * 6710886 + (1 << 25)) >> 26) & 0xFFFF
    xo, yo, _ = cordic(19897, 0, alpha, True, 16)
    return clamp(xo, -32767, 32767), clamp(yo, -32767, 32767)


class NotchSet:
    """One notch report with its sample index (None before the first report) and phasors."""

    def __init__(self, report, index, rot):
        self.report = report
        self.index = index
        self.rot = rot

    @staticmethod
    def of(report, index, dc_shift):
        return NotchSet(report, index, [notch_rotation(report[l] + DC_DELAY[dc_shift]) for l in range(3)])

    def takes(self, m0):
        """The set serves a first window starting at m0 when its report's sample r < 4 m0 + 160."""
        if self.index is None:
            return True
        return 0 <= wrap((4 * m0 + 159 - self.index) % INDEX_MOD, 34)


def cmul_rnd15(a, b):
    re = a[0] * b[0] - a[1] * b[1]
    im = a[0] * b[1] + a[1] * b[0]
    return rshift_round(re, 15), rshift_round(im, 15)


def log2q(x):
    if x == 0:
        return 0
    b = x.bit_length() - 1
    m = (x << (8 - b)) - 256 if b < 8 else (x >> (b - 8)) - 256
    return b * 4096 + LOG_T[m]


def interp(pa, pb, u):
    return tuple(wrap(pa[c] + ((((pb[c] - pa[c]) * u) + (1 << 15)) >> 16), 32) for c in range(2))


class Slot:
    def __init__(self):
        # memories (not reset)
        self.acc = [(0, 0)] * 16
        self.q = 0
        self.a = [0] * 6
        self.s = [0] * 6
        self.token = None
        self.state = None
        self.w0 = (0, 0)
        self.w1 = (0, 0)
        self.w2 = (0, 0)
        self.loop = 0
        self.lock = 0
        self.rot_group = None
        self.notch_group = (0, 0, 0, 0, 0, 0)
        self.sig = [0] * 6
        self.nsig = 0
        self.wgt_group = None
        self.resp = None
        self.reset_flops()

    def reset_flops(self):
        self.open = False
        self.fresh = False
        self.first = False
        self.measured = 0
        self.blanked = 0
        self.lost = 0
        self.cancelled = False
        self.initialised = False
        self.data_accum = 0
        self.s10 = 0
        self.null_en = 0
        self.adaptive = 0
        self.fallback = 0
        self.switch = 0
        self.src = 0
        self.k_group = 0


IDENT_MAT = dict(ident=1, sat=0, m_last=0, k=0, diag=(16384, 16384, 16384), off=((0, 0), (0, 0), (0, 0)))
W_WEIGHT2_EXT = W_WEIGHT1
CTRL_NULL = 3


def fit_shift(values, width):
    """Smallest shift after which every value lies in [-2^(width-1), 2^(width-1) - 1]."""
    bits = max((v if v >= 0 else ~v).bit_length() for v in values)
    return max(0, bits - (width - 1))


def mat_entries(mat):
    """The full Hermitian matrix as complex entries (re, im)."""
    d, o = mat['diag'], mat['off']
    m = [[None] * 3 for _ in range(3)]
    for c in range(3):
        m[c][c] = (d[c], 0)
    for (i, j), v in zip(((0, 1), (0, 2), (1, 2)), o):
        m[i][j] = v
        m[j][i] = (v[0], -v[1])
    return m


def steps_124(mat, look, w):
    """Steps 1, 2 and 4 for the look direction a: alpha, beta and num."""
    sh = fit_shift(look, 16)
    alpha = [v >> sh for v in look]
    m = mat_entries(mat)
    al = [(alpha[2 * l], alpha[2 * l + 1]) for l in range(3)]
    b = []
    for i in range(3):
        re = sum(m[i][j][0] * al[j][0] - m[i][j][1] * al[j][1] for j in range(3))
        im = sum(m[i][j][0] * al[j][1] + m[i][j][1] * al[j][0] for j in range(3))
        b += [re, im]
    sb = fit_shift(b, 18)
    beta = [v >> sb for v in b]
    num_re = sum(w[l][0] * al[l][0] - w[l][1] * al[l][1] for l in range(3))
    num_im = sum(w[l][0] * al[l][1] + w[l][1] * al[l][0] for l in range(3))
    return alpha, beta, (num_re, num_im)


def steered_look(w):
    """conj(w) with 32-bit components."""
    return [v for l in range(3) for v in (w[l][0], -w[l][1])]


def switch_responses(mat, sig, w):
    """r_m = w^T alpha and r_s = w^T beta for a = sig, each fitted to the CORDIC's 32 bits."""
    _, beta, r_m = steps_124(mat, sig, w)
    r_s = (sum(w[l][0] * beta[2 * l] - w[l][1] * beta[2 * l + 1] for l in range(3)),
           sum(w[l][0] * beta[2 * l + 1] + w[l][1] * beta[2 * l] for l in range(3)))
    fit = lambda r: tuple(v >> fit_shift(r, 32) for v in r)
    return fit(r_m), fit(r_s)


def null_weights(mat, look, w, den_e):
    """Steps 1 to 7 of the adaptive weights: the weights u, or None with the reason of the fallback."""
    alpha, beta, (num_re, num_im) = steps_124(mat, look, w)
    if not any(alpha):
        return None, 'alpha'
    den = sum(alpha[i] * beta[i] for i in range(6))
    if den < (1 << den_e):
        return None, 'den'
    sn = fit_shift([num_re, num_im], 18)
    nu = (num_re >> sn, num_im >> sn)
    e = den.bit_length() - 1
    dn = den << (17 - e) if e < 17 else den >> (e - 17)
    assert (1 << 17) <= dn < (1 << 18)
    rec = (1 << 35) // dn
    f = [(nu[c] * rec + (1 << 17)) >> 18 for c in range(2)]
    t = e - sn
    if t < 1:
        return None, 'shift'
    u = []
    for l in range(3):
        br, bi = beta[2 * l], beta[2 * l + 1]
        re = f[0] * br + f[1] * bi
        im = f[1] * br - f[0] * bi
        u.append(((re + (1 << (t - 1))) >> t, (im + (1 << (t - 1))) >> t))
    if any(not -(1 << 17) <= v < (1 << 17) for p in u for v in p):
        return None, 'range'
    return u, None


class Model:
    def __init__(self, ppm_en=True, e_en=True):
        self.slots = [Slot() for _ in range(32)]
        self.dc_shift = 10
        self.choices = [0, 0]
        self.e_en = e_en
        self.reset_sets()
        self.set_notch(None, 0, 0, 0, 0, 0, 0)
        self.ppm_en = ppm_en
        self.den_e = 16
        self.grp = []
        self.ppm = []
        self.amp = []
        self.nullu = []
        # weight choices: adaptive, fallback by reason, programmed with NULL set
        self.weight_cases = {}

    def reset_sets(self):
        self.cur = NotchSet((0,) * 6, None, [(32767, 0)] * 3)
        self.prev = self.cur
        self.mat_cur = dict(IDENT_MAT)
        self.mat_prev = dict(IDENT_MAT)

    def reset(self, during_output=False):
        for s in self.slots:
            s.reset_flops()
        # both sets start from the reset value, and the inputs, which hold their last report, are
        # published again
        report, index = self.cur.report, self.cur.index
        self.reset_sets()
        self.set_notch(index, *report)
        if during_output and self.e_en:
            # the weights of the group cut off by reset are never sent
            self.nullu.pop()

    def set_notch(self, index, tau0, tau1, tau2, group0, group1, group2):
        """The delay report as published: its sample index, the phase delays of the channels, then
        the group delays. A new index pushes the current set to the previous one. Without the E
        channel its delays are left out."""
        if not self.e_en:
            tau2 = group2 = 0
        fresh = NotchSet.of((tau0, tau1, tau2, group0, group1, group2), index, self.dc_shift)
        if index != self.cur.index:
            self.prev = self.cur
        self.cur = fresh

    def set_dc_shift(self, k):
        """A new DC_SHIFT reaches the current set only."""
        self.dc_shift = k
        self.cur = NotchSet.of(self.cur.report, self.cur.index, k)

    def publish(self, mat):
        """A matrix from bg_null: the current one becomes the previous one."""
        self.mat_prev = self.mat_cur
        self.mat_cur = dict(mat)

    def choose_mat(self, m0):
        """The newest matrix with m_last < m0 + 40, by the signed 32-bit difference."""
        return self.mat_cur if wrap(m0 + 39 - self.mat_cur['m_last'], 32) >= 0 else self.mat_prev

    def cfg(self, slot, word, data, ext=0):
        s = self.slots[slot]
        if word == W_CTRL:
            s.data_accum = (data >> 2) & 1
            s.null_en = (data >> CTRL_NULL) & 1 if self.e_en else 0
        elif word == W_PULSES:
            s.s10 = (data & 0xFFFF) % 10
        elif word == W_WEIGHT0:
            s.w0 = (wrap(data, 16), wrap(data >> 16, 16))
        elif word == W_WEIGHT1:
            s.w1 = (wrap(data, 16), wrap(data >> 16, 16))
            if self.e_en:
                s.w2 = (wrap(ext, 16), wrap(ext >> 16, 16))
        elif word == W_LOOP:
            s.loop = data
        elif word == W_LOCK:
            s.lock = data

    def count(self, case):
        self.weight_cases[case] = self.weight_cases.get(case, 0) + 1

    def first_window(self, s, m0):
        """The group's first window chooses its notch set, matrix and weight set."""
        chosen = self.cur if self.cur.takes(m0) else self.prev
        self.choices[chosen is self.prev] += 1
        s.rot_group = list(chosen.rot)
        s.notch_group = chosen.report
        mat = self.choose_mat(m0)
        s.k_group = mat['k']
        s.adaptive = s.fallback = s.switch = 0
        s.wgt_group = None
        init = s.token['start'] or not s.initialised
        if init:
            s.src = 0
        if not (self.e_en and s.null_en):
            return
        if mat['ident']:
            self.count('identity')
            return
        locked = not init and s.state is not None and s.state['lock']
        nsig = 0 if init else s.nsig
        measured = int(locked and nsig >= (1 << mat['k']))
        w = [s.w0, s.w1, s.w2]
        if not init and measured != s.src:
            s.switch = 1
            c_m, c_s = switch_responses(mat, s.sig, w)
            s.resp = (c_m, c_s) if measured else (c_s, c_m)
            self.count('switch to ' + ('measured' if measured else 'steered'))
        s.src = measured
        source = 'measured' if measured else 'steered'
        if mat['sat']:
            reason = 'sat'
        else:
            u, reason = null_weights(mat, s.sig if measured else steered_look(w), w, self.den_e)
        if reason is None:
            s.adaptive = 1
            s.wgt_group = u
            self.count('adaptive ' + source)
        else:
            s.fallback = 1
            self.count('fallback ' + reason)
            if reason == 'alpha' and not measured:
                self.count('zero weights')

    def next_look(self, slot, mat, start=0):
        """The look direction of the slot's next nulling group: its signature when it is locked with a
        full signature, otherwise its programmed weights' conj(w)."""
        s = self.slots[slot]
        init = start or not s.initialised
        measured = (not init and s.state is not None and s.state['lock'] and
                    s.nsig >= (1 << mat['k']))
        return s.sig if measured else steered_look([s.w0, s.w1, s.w2])

    @staticmethod
    def expected_phase(g_n, g_frac):
        v = (g_n % 10) * (1 << 32) + g_frac
        f = v // 10
        return (-f) & 0xFFFFFFFF

    def window(self, beat):
        """One window, a list of 16 beat dicts (or one beat for TOKEN, BLANK, LOST)."""
        b0 = beat[0]
        s = self.slots[b0['slot']]
        res = b0['res']
        chans = 3 if self.e_en else 2
        if res == RES_TOKEN:
            s.open = True
            s.fresh = True
            s.first = True
            s.measured = s.blanked = s.lost = 0
            s.cancelled = False
            s.adaptive = s.fallback = s.switch = 0
            s.token = dict(g_n=b0['g_n'], g_frac=b0['g_frac'], ts_sec=b0['ts_sec'], ts_ns=b0['ts_ns'],
                           ts_frac=b0['ts_frac'], seq=b0['seq'], parity=b0['parity'], start=b0['start'],
                           late=b0['late'],
                           phi=self.expected_phase(b0['g_n'], b0['g_frac']))
            return
        if not s.open:
            return
        # the group's first window latches the notch report and the weights for every pulse of the group
        if s.first:
            s.first = False
            self.first_window(s, b0['m0'])
            s.gw_first = [(wrap(w[0], 18), wrap(w[1], 18)) for w in
                          (s.wgt_group or [s.w0, s.w1, s.w2 if self.e_en else (0, 0)])]
        if res == RES_BLANK:
            s.blanked += 1
        elif res == RES_LOST:
            s.lost += 1
        else:
            if b0['cancel']:
                s.cancelled = True
            accum = (not b0['data']) or s.data_accum
            k = (b0['pulse'] * s.s10) % 10
            for bt in beat:
                cs = list(bt['c']) + [0] * (6 - len(bt['c']))
                if not self.e_en:
                    cs[4] = cs[5] = 0
                a = [clamp(rshift_round(v, 12), -(1 << 23), (1 << 23) - 1) for v in cs]
                wset = s.wgt_group or [s.w0, s.w1, s.w2 if self.e_en else (0, 0)]
                y = [0, 0]
                b = [0] * 6
                for loop in range(chans):
                    q = cmul_rnd15(s.rot_group[loop], ALIGN[k])
                    v = cmul_rnd15(wset[loop], q)
                    assert all(-(1 << 19) <= x < (1 << 19) for x in v)
                    al = (a[2 * loop], a[2 * loop + 1])
                    y[0] += al[0] * v[0] - al[1] * v[1]
                    y[1] += al[0] * v[1] + al[1] * v[0]
                    b[2 * loop], b[2 * loop + 1] = cmul_rnd15(al, q)
                y = tuple(clamp(rshift_round(y[c], 15), -(1 << 27), (1 << 27) - 1) for c in range(2))
                d = bt['point']
                if accum:
                    if s.fresh:
                        s.acc[d] = y
                    else:
                        s.acc[d] = (wrap(s.acc[d][0] + y[0], 32), wrap(s.acc[d][1] + y[1], 32))
                    if d == 8:
                        if s.fresh:
                            s.q = y[0] ** 2 + y[1] ** 2
                            s.a = list(a)
                            s.s = list(b)
                        else:
                            s.q += y[0] ** 2 + y[1] ** 2
                            s.a = [s.a[i] + a[i] for i in range(6)]
                            s.s = [s.s[i] + b[i] for i in range(6)]
                if b0['data'] and self.ppm_en:
                    tok = s.token
                    self.ppm.append(dict(slot=b0['slot'], seq=b0['seq'], parity=b0['parity'],
                                         ts_sec=tok['ts_sec'], ts_ns=tok['ts_ns'], ts_frac=tok['ts_frac'],
                                         pulse=b0['pulse'], sub=b0['sub'],
                                         ref_phase=s.token['phi'], point=d, last=int(d == 15),
                                         re=y[0], im=y[1]))
            if accum:
                s.measured += 1
                s.fresh = False
        if b0['job_last']:
            s.open = False
            self.group(b0['slot'], b0['sub'])

    def group(self, slot, sub):
        s = self.slots[slot]
        tok = s.token
        n = s.measured
        init = tok['start'] or not s.initialised
        if init or s.state is None:
            st = dict(rate=0, xenv=0, snr=0, snr_full=False, lock=0, count=0, gear=0)
        else:
            st = dict(s.state)
        lock_before = 0 if init else st['lock']
        kp_m, kp_e = s.loop & 0x7F, (s.loop >> 7) & 0xF
        ki_m, ki_e = (s.loop >> 11) & 0x7F, (s.loop >> 18) & 0xF
        ke_e, snr_e = (s.loop >> 22) & 0x7, (s.loop >> 25) & 0x3
        gear, gear_len = (s.loop >> 27) & 0x3, (s.loop >> 29) & 0x7
        passed = sum(st['gear'] >= 4 * gear_len * j for j in (1, 2, 3))
        boost = 0 if gear_len == 0 else max(0, gear - passed)
        lock_on, lock_off = wrap(s.lock, 8), wrap(s.lock >> 8, 8)
        on_cnt, off_cnt = (s.lock >> 16) & 0xF, (s.lock >> 20) & 0xF
        snr_ofs = wrap(s.lock >> 24, 8)
        s16 = sub >> 16
        coast = n == 0
        hdr = dict(slot=slot, seq=tok['seq'], parity=tok['parity'], start=tok['start'], measured=n,
                   blanked=s.blanked, lost=s.lost, cancelled=int(s.cancelled), late=tok['late'], g_n=tok['g_n'],
                   g_frac=tok['g_frac'], ts_sec=tok['ts_sec'], ts_ns=tok['ts_ns'], ts_frac=tok['ts_frac'],
                   sub=sub, notch=s.notch_group, adaptive=s.adaptive, fallback=s.fallback)
        err = step = theta = 0
        d = 0
        if s.switch:
            t_new = cordic(s.resp[0][0], s.resp[0][1], 0, False, 32)[2]
            t_old = cordic(s.resp[1][0], s.resp[1][1], 0, False, 32)[2]
            d = wrap(t_new - t_old, 16)
        if not coast:
            p = s.acc
            z = interp(p[8], p[9], s16)
            if z == (0, 0):
                coast = True
        if not coast:
            _, _, theta = cordic(z[0], z[1], 0, False, 32)
            err = wrap(tok['phi'] + (d << 16) - (theta << 16), 32)
            delta = 10 * err
            pos = 8 * 65536 + s16 + st['xenv']
            i, u = pos >> 16, pos & 0xFFFF
            early = interp(p[i - 1], p[i], u)
            late = interp(p[i + 1], p[i + 2], u)
            me = cordic(early[0], early[1], 0, False, 32)[0]
            ml = cordic(late[0], late[1], 0, False, 32)[0]
            if ml + me == 0:
                disc = 0
            else:
                quo = (abs(ml - me) << 16) // (ml + me)
                disc = -quo if ml < me else quo
            shift_p = 7 + kp_e - boost
            shift_i = 7 + ki_e - 2 * boost
            step = (delta * kp_m + (1 << (shift_p - 1))) >> shift_p
            inc = (delta * ki_m + (1 << (shift_i - 1))) >> shift_i
            st['gear'] = min(63, st['gear'] + 1)
            rmax = (1 << 47) - 1
            st['rate'] = clamp(st['rate'] + inc, -rmax, rmax)
            st['xenv'] = clamp(st['xenv'] + (disc >> ke_e), -6 * 65536, 5 * 65536)
            if n >= 2:
                sv = p[8]
                num = sv[0] ** 2 + sv[1] ** 2
                den = n * s.q - num
                assert den >= 0
                raw = log2q(num) - log2q(den)
                db = (raw * 12330 + (1 << 15)) >> 16
                if den == 0:
                    snr_g = 32767
                else:
                    snr_g = clamp(db + CORR[n] - 64 * snr_ofs, -32768, 32767)
                if st['snr_full']:
                    st['snr'] = st['snr'] + ((snr_g - st['snr']) >> snr_e)
                else:
                    st['snr'] = snr_g
                st['snr_full'] = True
                snr = st['snr']
                if not st['lock']:
                    if snr >= lock_on * 128:
                        if st['count'] + 1 >= max(on_cnt, 1):
                            st['lock'], st['count'] = 1, 0
                        else:
                            st['count'] += 1
                    else:
                        st['count'] = 0
                else:
                    if snr < lock_off * 128:
                        if st['count'] + 1 >= max(off_cnt, 1):
                            st['lock'], st['count'] = 0, 0
                        else:
                            st['count'] += 1
                    else:
                        st['count'] = 0
            amp = [clamp((s.a[c] * RECIP[n] + (1 << 21)) >> 22, -32767, 32767) for c in range(6)]
            self.amp.append(dict(slot=slot, amp=amp))
        s.state = st
        s.initialised = True
        if self.e_en:
            # signature average over about 2^K locked groups, cleared by initialisation and loss of lock
            if init:
                s.nsig = 0
            if not coast and lock_before:
                if s.nsig == 0:
                    s.sig = list(s.s)
                else:
                    s.sig = [s.sig[i] + ((s.s[i] - s.sig[i]) >> s.k_group) for i in range(6)]
                s.nsig = min(s.nsig + 1, 1 << 15)
            if lock_before and not st['lock']:
                s.nsig = 0
        jump = -655360 * d
        hdr.update(coast=int(coast), phase_err=0 if coast else err,
                   phase_step=jump if coast else step + jump, sig_switch=s.switch, switch_phase=d,
                   rate=st['rate'], env_err=4 * st['xenv'], snr=st['snr'] if st['snr_full'] else 0,
                   lock=st['lock'], lock_chg=int(st['lock'] != lock_before),
                   carrier_phase=tok['phi'] if coast else theta << 16)
        for d in range(16):
            c = (0, 0) if n == 0 else s.acc[d]
            self.grp.append(dict(hdr=hdr, point=d, last=int(d == 15), re=c[0], im=c[1]))
        if self.e_en:
            self.nullu.append(dict(slot=slot, adaptive=s.adaptive, fallback=s.fallback, u=s.gw_first))


# Packing into the bg_pkg struct layouts, most significant field first
def pack(fields):
    value = 0
    for width, v in fields:
        value = (value << width) | (v & ((1 << width) - 1))
    return value


def pack_grp(b):
    h = b['hdr']
    return pack([(5, h['slot']), (16, h['seq']), (1, h['parity']), (1, h['start']), (1, h['coast']),
                 (5, h['measured']), (5, h['blanked']), (5, h['lost']), (1, h['cancelled']), (1, h['late']),
                 (64, h['g_n']), (32, h['g_frac']), (48, h['ts_sec']), (32, h['ts_ns']), (16, h['ts_frac']),
                 (32, h['sub']), (32, h['phase_err']), (48, h['phase_step']), (48, h['rate']),
                 (32, h['env_err']), (16, h['snr']), (1, h['lock']), (1, h['lock_chg']),
                 (32, h['carrier_phase'])] + [(32, v) for v in h['notch']] +
                [(1, h['adaptive']), (1, h['fallback']), (1, h['sig_switch']), (16, h['switch_phase']),
                 (4, b['point']), (1, b['last']), (32, b['re']), (32, b['im'])])


def pack_ppm(b):
    return pack([(5, b['slot']), (16, b['seq']), (1, b['parity']), (48, b['ts_sec']), (32, b['ts_ns']),
                 (16, b['ts_frac']), (4, b['pulse']), (32, b['sub']), (32, b['ref_phase']),
                 (4, b['point']), (1, b['last']), (32, b['re']), (32, b['im'])])


def pack_amp(b):
    return pack([(5, b['slot'])] + [(16, v) for v in b['amp']])


def pack_nullu(b):
    return pack([(5, b['slot']), (1, b['adaptive']), (1, b['fallback'])] +
                [(18, v) for l in (2, 1, 0) for v in b['u'][l]])


# Stimulus generation
class Gen:
    def __init__(self, seed, ppm_en=True, e_en=True):
        self.rng = random.Random(seed)
        # group delays come from a stream of their own, so the rest of the stimulus does not move
        self.group_rng = random.Random(seed + 1000)
        # the E channel's values come from a third stream, and only in tests that drive it, so the
        # two-channel tests keep their stimulus
        self.e_rng = random.Random(seed + 2000)
        self.echan = False
        self.items = []
        self.model = Model(ppm_en, e_en)
        self.seq = [0] * 32
        self.g = [0] * 32
        self.spacing = [1000] * 32
        # sample index of the last report, and the window start of each slot's open group
        self.report_n = None
        self.m0_base = [None] * 32

    def cfg(self, slot, word, data, ext=0):
        self.items.append(f"C {slot:x} {word:x} {data & 0xFFFFFFFF:x} {ext & 0xFFFFFFFF:x}")
        self.model.cfg(slot, word, data & 0xFFFFFFFF, ext & 0xFFFFFFFF)

    def notch(self, tau0, tau1, group0=None, group1=None, index=None, tau2=None, group2=None):
        """A new report, by default one to three report intervals after the last one."""
        r = self.group_rng
        group0 = r.randint(-(1 << 31), (1 << 31) - 1) if group0 is None else group0
        group1 = r.randint(-(1 << 31), (1 << 31) - 1) if group1 is None else group1
        if index is None:
            index = (255 if self.report_n is None else self.report_n) + 256 * r.randint(1, 3)
        if tau2 is None:
            tau2 = self.e_rng.randint(-3000000, 3000000) if self.echan else 0
        if group2 is None:
            group2 = self.e_rng.randint(-(1 << 31), (1 << 31) - 1) if self.echan else 0
        assert index & 0xFF == 0xFF
        self.report_n = index
        self.items.append(f"N {index:x} {tau0 & 0xFFFFFFFF:x} {tau1 & 0xFFFFFFFF:x} "
                          f"{tau2 & 0xFFFFFFFF:x} {group0 & 0xFFFFFFFF:x} {group1 & 0xFFFFFFFF:x} "
                          f"{group2 & 0xFFFFFFFF:x}")
        self.model.set_notch(index, tau0, tau1, tau2, group0, group1, group2)

    def publish(self, ident=0, sat=0, m_last=0, k=0, diag=(16384, 16384, 16384),
                off=((0, 0), (0, 0), (0, 0))):
        """A matrix publication of bg_null."""
        mat = dict(ident=ident, sat=sat, m_last=m_last & 0xFFFFFFFF, k=k, diag=tuple(diag),
                   off=tuple(tuple(v) for v in off))
        fields = [ident, sat, mat['m_last'], k] + list(diag) + [v & 0xFFFF for p in off for v in p]
        self.items.append("M " + " ".join(f"{v:x}" for v in fields))
        self.model.publish(mat)

    def job_publishing(self, beats, cycles, ident=0, sat=0, m_last_after_m0=0, k=0,
                       diag=(16384, 16384, 16384), off=((0, 0), (0, 0), (0, 0))):
        """Sends a first window and publishes a matrix `cycles` cycles after its first beat is
        presented, while the beat waits for its weights. The window keeps the matrix it chose when
        it was presented; the publication's m_last counts from the window's m0."""
        at = len(self.items)
        self.job(beats)
        mat = dict(ident=ident, sat=sat, m_last=(beats[0]['m0'] + m_last_after_m0) & 0xFFFFFFFF, k=k,
                   diag=tuple(diag), off=tuple(tuple(v) for v in off))
        fields = [cycles, ident, sat, mat['m_last'], k] + list(diag) + [v & 0xFFFF for p in off for v in p]
        self.items.insert(at, "P " + " ".join(f"{v:x}" for v in fields))
        self.model.publish(mat)

    def den_limit(self, den_e):
        self.items.append(f"L {den_e:x}")
        self.model.den_e = den_e

    def dc_shift(self, k):
        self.items.append(f"D {k:x}")
        self.model.set_dc_shift(k)

    def idle(self, cycles):
        self.items.append(f"I {cycles:x}")

    def reset(self, during_output=False):
        """Reset once every earlier output is out, or in the middle of the last group's beats."""
        m = self.model
        nullu = len(m.nullu) - int(during_output and m.e_en)
        self.items.append(f"R {len(m.grp):x} {len(m.ppm):x} {len(m.amp):x} {nullu:x} "
                          f"{int(during_output)}")
        m.reset(during_output)

    def reset_waiting(self, beats, cycles):
        """Reset while the window's first beat waits at the input, once every earlier output is out.
        The window never reaches the unit."""
        m = self.model
        self.items.append(f"W {len(m.grp):x} {len(m.ppm):x} {len(m.amp):x} {len(m.nullu):x} "
                          f"{cycles:x} {len(beats) - 1:x}")
        for b in beats:
            b.setdefault('m0', ((self.report_n or 0) >> 2) + 200)
            self.items.append(self.beat_line(b))
        m.reset()

    def beat_line(self, b):
        c = [v & ((1 << 40) - 1) for v in list(b['c']) + [0] * (6 - len(b['c']))]
        return ("B {res:x} {slot:x} {seq:x} {parity:x} {start:x} {late:x} {pulse:x} {job_last:x} {data:x} {cancel:x} "
                "{sub:x} {g_n:x} {g_frac:x} {ts_sec:x} {ts_ns:x} {ts_frac:x} {point:x} {last:x} ".format(**b)
                + " ".join(f"{v:x}" for v in c) + f" {b['m0']:x}")

    def job(self, beats):
        """Sends one job. A window without its own start gets one from its group's first window,
        which by default lies up to 2,000 samples after the last report, so the current set
        serves it."""
        b0 = beats[0]
        slot = b0['slot']
        if b0['res'] == RES_TOKEN:
            self.m0_base[slot] = None
        elif b0.get('m0') is None:
            if self.m0_base[slot] is None:
                self.m0_base[slot] = ((self.report_n or 0) >> 2) + self.rng.randint(0, 500)
            m0 = (self.m0_base[slot] + b0['pulse'] * self.spacing[slot] // 4) & 0xFFFFFFFF
            for b in beats:
                b['m0'] = m0
        else:
            self.m0_base[slot] = b0['m0'] - b0['pulse'] * self.spacing[slot] // 4
        for b in beats:
            b.setdefault('m0', 0)
            self.items.append(self.beat_line(b))
        self.model.window(beats)

    def slot_setup(self, slot, weights=None, loop=None, lock=None, spacing=None,
                   data_accum=None, w2=None, null=0):
        r = self.rng
        if w2 is None:
            w2 = (self.e_rng.randint(-32768, 32767), self.e_rng.randint(-32768, 32767)) if self.echan else (0, 0)
        if weights is None:
            weights = [(r.randint(-32768, 32767), r.randint(-32768, 32767)) for _ in range(2)]
        spacing = r.choice([320, 324, 1000, 332, 1016, 328]) if spacing is None else spacing
        self.spacing[slot] = spacing
        data_accum = r.randint(0, 1) if data_accum is None else data_accum
        loop = r.choice([0x7C9E0140, r.getrandbits(32), 0x7C9E0140 & ~(7 << 29)]) if loop is None else loop
        lock = r.choice([0x0844060C, 0x0844060C, r.getrandbits(32)]) if lock is None else lock
        self.cfg(slot, W_CTRL, 1 | (data_accum << 2) | (null << CTRL_NULL) | (8 << 16))
        self.cfg(slot, W_PULSES, spacing | (r.randint(0, 0xFFFF) << 16))
        self.cfg(slot, W_WEIGHT0, (weights[0][0] & 0xFFFF) | ((weights[0][1] & 0xFFFF) << 16))
        self.cfg(slot, W_WEIGHT1, (weights[1][0] & 0xFFFF) | ((weights[1][1] & 0xFFFF) << 16),
                 (w2[0] & 0xFFFF) | ((w2[1] & 0xFFFF) << 16))
        self.cfg(slot, W_LOOP, loop)
        self.cfg(slot, W_LOCK, lock)
        self.cfg(slot, 3, r.randint(0, 0xFFFFFFFF))

    def base(self, res, slot, **kw):
        r = self.rng
        b = dict(res=res, slot=slot, seq=self.seq[slot], parity=self.seq[slot] & 1, start=0, late=r.randint(0, 1), pulse=0,
                 job_last=0, data=0, cancel=0, sub=0, g_n=self.g[slot] >> 32, g_frac=self.g[slot] & 0xFFFFFFFF,
                 ts_sec=r.getrandbits(48), ts_ns=r.getrandbits(30), ts_frac=r.getrandbits(16), point=0,
                 last=1, c=[0, 0, 0, 0])
        b.update(kw)
        return b

    def token(self, slot, start=0):
        r = self.rng
        self.g[slot] = r.getrandbits(40) << 32 | r.getrandbits(32) if r.random() < 0.3 else \
            (r.getrandbits(64) << 32) | r.getrandbits(32)
        self.seq[slot] = (self.seq[slot] + 1) & 0xFFFF
        return [self.base(RES_TOKEN, slot, start=start)]

    def window_beats(self, slot, pulse, job_last, kind='ok', data=0, cancel=0, sub=None, amp=None,
                     phase=None, zero=False, clean=False, center=8.0, e_gain=0.5, e_phase=0.3,
                     zero_points=()):
        r = self.rng
        sub = r.getrandbits(32) if sub is None else sub
        if kind in ('blank', 'lost'):
            res = RES_BLANK if kind == 'blank' else RES_LOST
            return [self.base(res, slot, pulse=pulse, job_last=job_last, data=data, sub=sub)]
        amp = r.choice([1 << 20, 1 << 26, 1 << 30, 1 << 34, 1 << 37]) if amp is None else amp
        phase = r.random() if phase is None else phase
        beats = []
        for d in range(16):
            env = math.exp(-((d - center) / 5.0) ** 2)
            c = []
            for loop in range(2):
                gain = amp * env * (0.5 + loop * 0.3)
                # the carrier of pulse p is p * spacing samples later than that of pulse 0
                ph = 2 * math.pi * (phase + 0.1 * loop - (pulse * self.spacing[slot] % 10) / 10)
                for v in (math.cos(ph), math.sin(ph)):
                    noise = 0 if clean else r.gauss(0, amp / 20)
                    c.append(0 if zero else clamp(int(gain * v + noise), -(1 << 39), (1 << 39) - 1))
            if self.echan:
                # the E channel sees the same pulse with its own gain and carrier phase
                er = self.e_rng
                gain = amp * env * e_gain
                ph = 2 * math.pi * (phase + e_phase - (pulse * self.spacing[slot] % 10) / 10)
                for v in (math.cos(ph), math.sin(ph)):
                    noise = 0 if clean else er.gauss(0, amp / 20)
                    c.append(0 if zero else clamp(int(gain * v + noise), -(1 << 39), (1 << 39) - 1))
            if d in zero_points:
                c = [0] * len(c)
            beats.append(self.base(RES_OK, slot, pulse=pulse, job_last=job_last, data=data, cancel=cancel,
                                   sub=sub, point=d, last=int(d == 15), c=c))
        return beats

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "stim.txt"), "w") as f:
            f.write("\n".join(self.items) + "\nE\n")
        with open(os.path.join(out_dir, "grp.txt"), "w") as f:
            for b in self.model.grp:
                f.write(f"{pack_grp(b):x}\n")
        with open(os.path.join(out_dir, "ppm.txt"), "w") as f:
            for b in self.model.ppm:
                f.write(f"{pack_ppm(b):x}\n")
        with open(os.path.join(out_dir, "amp.txt"), "w") as f:
            for b in self.model.amp:
                f.write(f"{pack_amp(b):x}\n")
        with open(os.path.join(out_dir, "nullu.txt"), "w") as f:
            for b in self.model.nullu:
                f.write(f"{pack_nullu(b):x}\n")
        with open(os.path.join(out_dir, "counts.txt"), "w") as f:
            f.write(f"{len(self.model.grp)} {len(self.model.ppm)} {len(self.model.amp)} "
                    f"{len(self.model.nullu)}\n")


def interleave(gen, streams):
    """Merges per-slot job lists at random, keeping each slot's order."""
    streams = [list(s) for s in streams if s]
    while streams:
        i = gen.rng.randrange(len(streams))
        gen.job(streams[i].pop(0))
        if not streams[i]:
            streams.pop(i)


def group_jobs(gen, slot, npulses, start=0, kinds=None, data_mask=0, cancel_mask=0, sub=None,
               amp=None, phase=None, zero=False, clean=False, center=8.0, m0=None, e_gain=None,
               e_phase=None, zero_points=()):
    jobs = [gen.token(slot, start)]
    if gen.echan:
        e_gain = gen.e_rng.uniform(0.0, 1.2) if e_gain is None else e_gain
        e_phase = gen.e_rng.random() if e_phase is None else e_phase
    r = gen.rng
    sub = r.getrandbits(32) if sub is None else sub
    phase = r.random() if phase is None else phase
    amp = r.choice([1 << 20, 1 << 26, 1 << 30, 1 << 34, 1 << 37]) if amp is None else amp
    amp = r.choice([1 << 20, 1 << 26, 1 << 30, 1 << 34, 1 << 37]) if amp is None else amp
    for p in range(npulses):
        kind = kinds[p] if kinds else r.choices(['ok', 'blank', 'lost'], [8, 1, 1])[0]
        jobs.append(gen.window_beats(slot, p, int(p == npulses - 1), kind, data=(data_mask >> p) & 1,
                                     cancel=(cancel_mask >> p) & 1, sub=sub, amp=amp, phase=phase,
                                     zero=zero, clean=clean, center=center, e_gain=e_gain,
                                     e_phase=e_phase, zero_points=zero_points))
        if m0 is not None:
            for b in jobs[-1]:
                b['m0'] = (m0 + p * gen.spacing[slot] // 4) & 0xFFFFFFFF
    return jobs


def test_rand(gen):
    r = gen.rng
    slots = [0, 3, 7, 12, 31]
    gen.notch(r.randint(-300000, 300000), r.randint(-300000, 300000))
    for s in slots:
        gen.slot_setup(s)
    gen.idle(300)
    centers = {s: r.choice([8.0, 8.0, 1.0, 15.0, 9.5]) for s in slots}
    for rnd_i in range(10):
        streams = []
        for s in slots:
            jobs = []
            for _ in range(r.randint(1, 2)):
                n = r.randint(1, 16)
                kinds = None
                if r.random() < 0.15:
                    kinds = [r.choice(['blank', 'lost']) for _ in range(n)]
                jobs += group_jobs(gen, s, n, start=int(rnd_i == 0 or r.random() < 0.1), kinds=kinds,
                                   data_mask=r.getrandbits(16) if r.random() < 0.4 else 0,
                                   cancel_mask=r.getrandbits(16) if r.random() < 0.3 else 0,
                                   center=centers[s])
            streams.append(jobs)
        interleave(gen, streams)
        if rnd_i == 4:
            gen.idle(2000)
            gen.notch(r.randint(-3000000, 3000000), r.randint(-3000000, 3000000))
            for s in slots:
                gen.slot_setup(s)
            gen.idle(300)


def test_coast(gen):
    """A fully blanked group between measured ones keeps the loops and is marked coast."""
    gen.notch(0, 0)
    gen.slot_setup(5, weights=[(23170, 0), (0, 23170)], spacing=1000, data_accum=0)
    gen.idle(300)
    for g in range(3):
        for j in group_jobs(gen, 5, 8, start=int(g == 0), kinds=['ok'] * 8, amp=1 << 30, phase=0.2):
            gen.job(j)
    for kinds in (['blank'] * 4 + ['lost'] * 4, ['lost'] * 8):
        for j in group_jobs(gen, 5, 8, kinds=kinds):
            gen.job(j)
    # data pulses alone, left out of the accumulator, also leave it empty
    for j in group_jobs(gen, 5, 4, kinds=['ok'] * 4, data_mask=0xF):
        gen.job(j)
    # all-zero correlations give an exactly zero tracking point
    for j in group_jobs(gen, 5, 3, kinds=['ok'] * 3, zero=True):
        gen.job(j)
    for j in group_jobs(gen, 5, 8, kinds=['ok'] * 8, amp=1 << 30, phase=0.25):
        gen.job(j)
    # a group whose last pulse never comes is abandoned by the next token
    for j in group_jobs(gen, 5, 8, kinds=['ok'] * 8, amp=1 << 30, phase=0.25)[:3]:
        gen.job(j)
    # identical pulses leave no noise estimate (SNR at its maximum), one pulse leaves the SNR held
    for j in group_jobs(gen, 5, 4, kinds=['ok'] * 4, amp=1 << 28, phase=0.3, clean=True):
        gen.job(j)
    for j in group_jobs(gen, 5, 3, kinds=['blank', 'ok', 'lost'], amp=1 << 28, phase=0.3):
        gen.job(j)
    for j in group_jobs(gen, 5, 8, kinds=['ok'] * 8, amp=1 << 30, phase=0.25):
        gen.job(j)


def test_reset(gen):
    r = gen.rng
    gen.notch(12345, -54321)
    for s in (1, 2):
        gen.slot_setup(s)
    gen.idle(300)
    for s in (1, 2):
        for j in group_jobs(gen, s, 6, start=1):
            gen.job(j)
    # open a group and reset in its middle
    jobs = group_jobs(gen, 1, 8)
    for j in jobs[:4]:
        gen.job(j)
    gen.reset()
    for s in (1, 2):
        gen.slot_setup(s)
    gen.idle(300)
    for j in jobs[4:]:
        gen.job(j)
    for s in (1, 2):
        for j in group_jobs(gen, s, r.randint(2, 8)):
            gen.job(j)
    # reset while the engine streams a group result
    for j in group_jobs(gen, 2, 5, kinds=['ok'] * 5):
        gen.job(j)
    gen.reset(during_output=True)
    for s in (1, 2):
        gen.slot_setup(s)
    gen.idle(300)
    for s in (1, 2):
        for j in group_jobs(gen, s, r.randint(2, 8)):
            gen.job(j)


def test_burst(gen):
    """32 slots whose groups of 8 pulses end together, windows back to back."""
    gen.notch(1000, -2000)
    for s in range(32):
        gen.slot_setup(s, spacing=1000, data_accum=0)
    gen.idle(300)
    for rnd_i in range(2):
        streams = [group_jobs(gen, s, 8, start=int(rnd_i == 0), kinds=['ok'] * 8) for s in range(32)]
        for s in range(32):
            gen.job(streams[s][0])
        for p in range(1, 9):
            for s in range(32):
                gen.job(streams[s][p])
    gen.idle(12000)


def test_notch(gen):
    """Notch reports that change inside open groups: each group keeps the report that its first
    window's start chooses, the current set or, for a report that came too late, the previous one."""
    r = gen.rng
    for s in (4, 9):
        gen.slot_setup(s, spacing=1000, data_accum=r.randint(0, 1))
    gen.idle(300)
    # before the first report: the zero set of reset, rotated by the DC removal alone
    for j in group_jobs(gen, 4, 3, start=1, kinds=['ok'] * 3, m0=5000):
        gen.job(j)
    gen.notch(200000, -150000, index=1279)
    # a first window that starts before the first report's sample plus 160 keeps the zero set
    for j in group_jobs(gen, 9, 3, start=1, kinds=['ok'] * 3, m0=(1279 - 160) // 4):
        gen.job(j)
    for j in group_jobs(gen, 9, 3, kinds=['ok'] * 3, m0=(1279 - 159 + 3) // 4):
        gen.job(j)
    # a change after the third window of slot 4, while slot 9 runs a whole group
    jobs4 = group_jobs(gen, 4, 8, kinds=['ok'] * 8, data_mask=0x24)
    for j in jobs4[:4]:
        gen.job(j)
    gen.notch(-2500000, 900000)
    for j in group_jobs(gen, 9, 6, kinds=['ok'] * 6, data_mask=0x3):
        gen.job(j)
    for j in jobs4[4:]:
        gen.job(j)
    # a change between a token and the group's first window takes effect for that group
    jobs4 = group_jobs(gen, 4, 5, kinds=['ok'] * 5, data_mask=0x10)
    gen.job(jobs4[0])
    gen.notch(1234567, -7654321)
    for j in jobs4[1:3]:
        gen.job(j)
    gen.notch(-40000, 40000)
    for j in jobs4[3:]:
        gen.job(j)
    # a report published before the first window but of a sample at or after its start plus 160:
    # the window takes the previous set, at the edge and well before it
    last = gen.report_n
    gen.notch(700000, -800000, index=last + 256)
    for m0 in ((last + 256 - 159) // 4 - 1, (last + 256 - 159 + 3) // 4, (last + 100) // 4):
        for j in group_jobs(gen, 4, 4, kinds=['ok'] * 4, data_mask=0x2, m0=m0):
            gen.job(j)
    # a blanked first window chooses the set as well
    jobs9 = group_jobs(gen, 9, 6, kinds=['blank', 'lost', 'ok', 'ok', 'ok', 'ok'], data_mask=0x8,
                       m0=(gen.report_n - 200) // 4)
    for j in jobs9[:2]:
        gen.job(j)
    gen.notch(3000000, 3000000)
    for j in jobs9[2:]:
        gen.job(j)
    # the previous set keeps its DC_SHIFT, the current one follows it
    for k in (0, 15, 10):
        gen.dc_shift(k)
        for m0 in (gen.report_n // 4, (gen.report_n - 300) // 4):
            for j in group_jobs(gen, 9, 3, kinds=['ok'] * 3, m0=m0):
                gen.job(j)
        gen.notch(r.randint(-3000000, 3000000), r.randint(-3000000, 3000000))
    # window starts and report indices across the 34-bit wrap
    top = (1 << 34) - 1
    gen.notch(-1500000, 2500000, index=top)
    for m0 in ((1 << 32) - 10, (1 << 32) - 80):
        for j in group_jobs(gen, 4, 3, kinds=['ok'] * 3, m0=m0):
            gen.job(j)
    gen.notch(600000, 650000, index=top + 256)
    for m0 in ((1 << 32) - 10, 40, 24):
        for j in group_jobs(gen, 4, 3, kinds=['ok'] * 3, m0=m0):
            gen.job(j)
    # half the index range away, the last start that counts as after the report and the first that
    # counts as before it
    for ahead in ((1 << 33) - 4, 1 << 33):
        for j in group_jobs(gen, 9, 3, kinds=['ok'] * 3,
                            m0=((gen.report_n - 159 + ahead) >> 2) & 0xFFFFFFFF):
            gen.job(j)
    # both slots interleaved, with changes between their windows and random window starts around
    # the last report
    for _ in range(4):
        streams = [group_jobs(gen, s, r.randint(3, 8), kinds=None, data_mask=r.getrandbits(8),
                              m0=(gen.report_n + r.randint(-600, 400)) // 4 & 0xFFFFFFFF)
                   for s in (4, 9)]
        while any(streams):
            i = r.randrange(2)
            if streams[i]:
                gen.job(streams[i].pop(0))
            if r.random() < 0.2:
                gen.notch(r.randint(-3000000, 3000000), r.randint(-3000000, 3000000))


def test_echan(gen):
    """Random three-channel traffic: the E channel's correlations, weight and notch delay set."""
    gen.echan = True
    test_rand(gen)


LOCK_EASY = 0x00118080    # ON and OFF at -64 dB, one group each: locked at the first SNR update
LOCK_NEVER = 0x0011807F   # ON at 63.5 dB: never locks


def null_matrix(rng, scale=1000.0, load=0.05):
    """A matrix as bg_null would publish it: the normalized adjugate of a loaded random covariance."""
    a = [[complex(rng.gauss(0, scale), rng.gauss(0, scale)) for _ in range(3)] for _ in range(3)]
    r = [[sum(a[i][k] * a[j][k].conjugate() for k in range(3)) for j in range(3)] for i in range(3)]
    t = sum(r[c][c].real for c in range(3))
    for c in range(3):
        r[c][c] += t * load
    d = [r[c][c].real for c in range(3)]
    c00 = d[1] * d[2] - abs(r[1][2]) ** 2
    c11 = d[0] * d[2] - abs(r[0][2]) ** 2
    c22 = d[0] * d[1] - abs(r[0][1]) ** 2
    c01 = r[0][2] * r[1][2].conjugate() - d[2] * r[0][1]
    c02 = r[0][1] * r[1][2] - d[1] * r[0][2]
    c12 = r[0][2] * r[0][1].conjugate() - d[0] * r[1][2]
    x = max(c00, c11, c22)
    g = 2 ** (14 - math.floor(math.log2(x)))
    diag = tuple(clamp(int(v * g), 0, 32767) for v in (c00, c11, c22))
    off = tuple((clamp(int(v.real * g), -32768, 32767), clamp(int(v.imag * g), -32768, 32767))
                for v in (c01, c02, c12))
    return diag, off


def search_matrix(gen, slot, reason, tries=20000):
    """A small matrix that sends the slot's next weights into the given fallback case."""
    m = gen.model
    s = m.slots[slot]
    r = gen.e_rng
    for i in range(tries):
        top = 3 if i % 2 else 3000
        diag = tuple(r.randint(0, 3) for _ in range(3))
        off = tuple((r.randint(-top, top), r.randint(-top, top)) for _ in range(3))
        mat = dict(ident=0, sat=0, m_last=0, k=0, diag=diag, off=off)
        _, why = null_weights(mat, m.next_look(slot, mat), [s.w0, s.w1, s.w2], m.den_e)
        if why == reason:
            return diag, off
    raise RuntimeError(f"no matrix found for the {reason} case of slot {slot}")


def null_groups(gen, slots, npulses=4, start=0, kinds='ok', **kw):
    kinds = [kinds] * npulses if kinds else None
    streams = [group_jobs(gen, s, npulses, start=start, kinds=kinds, **kw) for s in slots]
    interleave(gen, streams)


def test_null(gen):
    """Groups with NULL set: identity matrices, adaptive weights from published matrices and the
    slots' signatures, each fallback case, and the matrix choice across publications."""
    gen.echan = True
    r = gen.rng
    m = gen.model
    slots = [2, 5, 11]
    gen.notch(r.randint(-300000, 300000), r.randint(-300000, 300000))
    for s in slots:
        gen.slot_setup(s, lock=LOCK_EASY, null=1, spacing=1000, data_accum=1)
    gen.slot_setup(20, lock=LOCK_NEVER, null=1, spacing=1000)
    gen.slot_setup(24, lock=LOCK_EASY, null=0, spacing=1000)
    gen.idle(300)

    def block_end():
        return ((gen.report_n >> 2) - 100) & 0xFFFFFFFF

    # identity after reset: programmed weights; the groups lock the slots and start the signatures
    null_groups(gen, slots + [20, 24], start=1, data_mask=0x2)
    null_groups(gen, slots + [20, 24])
    # matrices in RUN with K = 2, which needs four groups of signature, and K = 0
    for k in (2, 2, 0, 0, 2, 2, 0):
        diag, off = null_matrix(gen.e_rng)
        gen.publish(m_last=block_end(), k=k, diag=diag, off=off)
        null_groups(gen, slots + [20, 24], npulses=r.randint(2, 6), data_mask=r.getrandbits(6))
    # a saturated matrix, and a start token, fall back
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=block_end(), sat=1, diag=diag, off=off)
    null_groups(gen, slots)
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=block_end(), diag=diag, off=off)
    null_groups(gen, [5], start=1)
    null_groups(gen, slots, kinds=None)
    # a zero signature: point 8 empty, the tracking point taken from point 9
    null_groups(gen, [11], npulses=3, zero_points=(8,), sub=0xC0000000)
    null_groups(gen, [11])
    # a fallback limit above every den, then back to the reset value
    gen.den_limit(63)
    null_groups(gen, slots)
    gen.den_limit(16)
    # matrices chosen for the shift and range cases of slot 2, after a group whose only point-8
    # value is one LSB of loop 0 has made its signature about (1, 0); the shift case needs a DEN_E below
    # 15, so the limit is 0 here
    gen.den_limit(0)
    gen.notch(0, 0)
    for reason in ('shift', 'range'):
        diag, off = null_matrix(gen.e_rng)
        gen.publish(m_last=block_end(), k=0, diag=diag, off=off)
        jobs = group_jobs(gen, 2, 1, kinds=['ok'], zero=True, sub=0x80000000)
        jobs[1][8]['c'] = [4096, 0, 0, 0, 0, 0]
        # point 9 keeps the tracking point away from zero
        jobs[1][9]['c'] = [1 << 32, 1 << 31, 1 << 32, -(1 << 31), 1 << 31, 1 << 31]
        for j in jobs:
            gen.job(j)
        diag, off = search_matrix(gen, 2, reason)
        gen.publish(m_last=block_end(), diag=diag, off=off)
        null_groups(gen, [2])
    gen.den_limit(16)
    # a blanked first window waits as well, and data pulses take the adaptive weights
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=block_end(), diag=diag, off=off)
    for s in slots:
        for j in group_jobs(gen, s, 5, kinds=['blank', 'ok', 'ok', 'lost', 'ok'], data_mask=0x6):
            gen.job(j)
    # matrix choice: the previous matrix for windows starting before the newest block end plus 40
    first = (gen.report_n >> 2) + 1000
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=first, diag=diag, off=off)
    gen.publish(ident=1, m_last=first + 4096, k=0)
    for m0 in (first + 4096 - 40, first + 4096 - 39, first + 100, first + 5000):
        for s in slots:
            for j in group_jobs(gen, s, 3, kinds=['ok'] * 3, m0=m0):
                gen.job(j)
    # and across the 32-bit wrap of the sample index
    diag, off = null_matrix(gen.e_rng)
    gen.publish(ident=1, m_last=(1 << 32) - 5000, k=0)
    gen.publish(m_last=(1 << 32) - 5, diag=diag, off=off)
    for m0 in ((1 << 32) - 50, (1 << 32) - 44, 10, (1 << 32) - 3000):
        for j in group_jobs(gen, 5, 3, kinds=['ok'] * 3, m0=m0):
            gen.job(j)
    # an identity matrix with NULL set never waits and gives the programmed result
    gen.publish(ident=1, m_last=block_end(), k=4)
    null_groups(gen, slots)
    # reset while a first window waits for its weights: the computation is dropped with the window,
    # the matrices return to the identity, and the slots start again
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=block_end(), k=0, diag=diag, off=off)
    s5 = m.slots[5]
    u, why = null_weights(m.mat_cur, m.next_look(5, m.mat_cur), [s5.w0, s5.w1, s5.w2], m.den_e)
    assert why is None, "slot 5 would not compute its weights"
    jobs = group_jobs(gen, 5, 2, kinds=['ok'] * 2)
    gen.job(jobs[0])
    gen.reset_waiting(jobs[1], 30)
    for s in slots:
        gen.slot_setup(s, lock=LOCK_EASY, null=1, spacing=1000, data_accum=1)
    gen.idle(300)
    null_groups(gen, slots, start=1)
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=block_end(), k=0, diag=diag, off=off)
    null_groups(gen, slots)
    null_groups(gen, slots)
    # an identity publication that the waiting first window would choose if it were presented
    # again: the window keeps its matrix and its adaptive weights, and later groups take the identity
    s5 = m.slots[5]
    u, why = null_weights(m.mat_cur, m.next_look(5, m.mat_cur), [s5.w0, s5.w1, s5.w2], m.den_e)
    assert why is None, "slot 5 would not compute its weights"
    adaptive_before = adaptive_count(m)
    jobs = group_jobs(gen, 5, 3, kinds=['ok'] * 3)
    gen.job(jobs[0])
    gen.job_publishing(jobs[1], 6, ident=1, m_last_after_m0=0, k=0)
    for j in jobs[2:]:
        gen.job(j)
    assert adaptive_count(m) == adaptive_before + 1, "the waiting window lost its weights"
    null_groups(gen, slots)
    null_switches(gen, slots)
    gen.idle(2000)
    need = ['identity', 'adaptive steered', 'adaptive measured', 'fallback sat', 'fallback alpha',
            'zero weights', 'fallback den', 'fallback shift', 'fallback range', 'switch to measured',
            'switch to steered', 'coast switch', 'switch sat', 'start without nulling']
    missing = [c for c in need if not m.weight_cases.get(c)]
    assert not missing, f"weight cases not reached: {missing}"


LOCK_DROP = 0x00117F80    # ON at -64 dB, OFF at 63.5 dB, one group each: lock flaps every group


def adaptive_count(m):
    return sum(v for k, v in m.weight_cases.items() if k.startswith('adaptive'))


def null_switches(gen, slots):
    """Switch groups in both directions, one of them coast, NULL cleared and set again on a running
    slot, a start token on a slot with the measured source, and zero programmed weights."""
    m = gen.model
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=1, diag=diag, off=off)
    # K = 1: two locked groups fill the signature, then the slots switch to it
    for _ in range(3):
        null_groups(gen, slots)
    assert all(m.slots[s].src == 1 for s in slots), "slots did not reach the measured source"
    # loss of lock clears the signature count, and the next group switches back, coast for slot 5
    gen.idle(3000)
    for s in slots:
        gen.cfg(s, W_LOCK, LOCK_DROP)
    null_groups(gen, slots)
    gen.idle(3000)
    for s in slots:
        gen.cfg(s, W_LOCK, LOCK_EASY)
    # the switches back meet a saturated matrix: they fall back, with the responses of that matrix
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=1, sat=1, diag=diag, off=off)
    before = m.weight_cases.get('switch to steered', 0)
    null_groups(gen, [2, 11])
    if all(b['hdr']['fallback'] and b['hdr']['sig_switch'] for b in m.grp[-32:]):
        m.count('switch sat')
    for j in group_jobs(gen, 5, 3, kinds=['blank'] * 3):
        gen.job(j)
    if m.weight_cases.get('switch to steered', 0) == before + 3 and m.grp[-1]['hdr']['coast']:
        m.count('coast switch')
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=1, diag=diag, off=off)
    for _ in range(4):
        null_groups(gen, slots)
    # NULL cleared for two groups and set again: the source is kept
    gen.idle(3000)
    gen.cfg(2, W_CTRL, 1 | (8 << 16))
    null_groups(gen, [2])
    null_groups(gen, [2])
    gen.idle(3000)
    gen.cfg(2, W_CTRL, 1 | (1 << CTRL_NULL) | (8 << 16))
    null_groups(gen, [2])
    # a start token on a slot with the measured source: steered, no switch
    null_groups(gen, [11], start=1)
    null_groups(gen, [11])
    # a start token in a group with an identity matrix returns the source to steered as well
    for _ in range(3):
        null_groups(gen, [11])
    assert m.slots[11].src == 1, "slot 11 did not reach the measured source again"
    gen.publish(ident=1, m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=0)
    null_groups(gen, [11], start=1)
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=1, diag=diag, off=off)
    before = m.weight_cases.get('switch to steered', 0)
    null_groups(gen, [11])
    if m.weight_cases.get('switch to steered', 0) == before and m.slots[11].src == 0:
        m.count('start without nulling')
    # zero programmed weights fall back
    gen.idle(3000)
    gen.slot_setup(20, lock=LOCK_EASY, null=1, spacing=1000, weights=[(0, 0), (0, 0)], w2=(0, 0))
    null_groups(gen, [20], start=1)
    null_groups(gen, [20])


def test_null_burst(gen):
    """32 slots with NULL set and a published matrix: every first window of a round of groups
    waits for its weights, and the first windows come back to back."""
    gen.echan = True
    gen.notch(1000, -2000)
    for s in range(32):
        gen.slot_setup(s, spacing=1000, data_accum=0, lock=LOCK_EASY, null=1)
    gen.idle(300)
    streams = [group_jobs(gen, s, 8, start=1, kinds=['ok'] * 8) for s in range(32)]
    for p in range(9):
        for s in range(32):
            gen.job(streams[s][p])
    diag, off = null_matrix(gen.e_rng)
    gen.publish(m_last=((gen.report_n >> 2) - 100) & 0xFFFFFFFF, k=0, diag=diag, off=off)
    # steered, then a switch to the measured signature, a round that loses lock, and a switch back
    # to the steered weights, the longest computation
    for rnd in range(4):
        if rnd == 2:
            # the lock words change once every group of the round has left the group engine
            gen.idle(9000)
            for s in range(32):
                gen.cfg(s, W_LOCK, LOCK_DROP)
        streams = [group_jobs(gen, s, 8, kinds=['ok'] * 8) for s in range(32)]
        for p in range(9):
            for s in range(32):
                gen.job(streams[s][p])
    gen.idle(12000)
    cases = gen.model.weight_cases
    assert adaptive_count(gen.model) >= 100, cases
    assert cases.get('switch to steered', 0) >= 28 and cases.get('switch to measured', 0) >= 28, cases


TESTS = dict(rand=test_rand, coast=test_coast, reset=test_reset, burst=test_burst, notch=test_notch,
             echan=test_echan, null=test_null, null_burst=test_null_burst)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--reduced", action="store_true", help="build without bg_ppm and the E channel")
    args = parser.parse_args()
    gen = Gen(args.seed, ppm_en=not args.reduced, e_en=not args.reduced)
    TESTS[args.test](gen)
    gen.write(args.out)
    print(f"{args.test}: {len(gen.model.grp) // 16} groups, {len(gen.model.ppm) // 16} data pulses, "
          f"{len(gen.model.amp)} amplitudes, notch set of {gen.model.choices[0]} groups current and "
          f"{gen.model.choices[1]} previous")
    if gen.model.weight_cases:
        print("weights: " + ", ".join(f"{k} {v}" for k, v in sorted(gen.model.weight_cases.items())))


if __name__ == "__main__":
    main()

"""Bit-accurate model of bg_notch, written from the notch bank's unit section."""

import math

NOTCHES = 8
LOOPS = 2
# Loops A and B and the E channel
CHANS = 3
F_MIN = 256 << 16
F_MAX = 32512 << 16
# eLoran band kept free of adapting notches (90 and 110 kHz at 1 MSPS), sides split at 100 kHz
BAND_LO = 5898 << 16
BAND_HI = 7209 << 16
BAND_SPLIT = 6554 << 16
# Guard band per width around the carrier, kept free of every notch, in 2^-16 of the sample rate
GUARD_LOW = (3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105)
GUARD_HIGH = (9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002)
REPORT_PERIOD = 256
# Frequency step of an adapting notch at step shift 0, in 2^-32 of the sample rate
STEP_TOP = 22
# Clock cycles from the acceptance of a report's sample to the change of the report
PUBLISH_DELAY = 4096
TABLE = [int(math.floor(32767 * math.cos(2 * math.pi * j / 1024) + 0.5)) for j in range(257)]

# Weight in 2^-3 of the phase curvature across +-2^-11 cycles per sample that turns the phase at
# 100 kHz into the phase the tracking point sees through the standard pulse and 64-tap template
CURVE_WEIGHT = 133
# Delay report: frequencies in cycles per sample, constants in 2^-30
REPORT_FREQS = (0.1, 0.1 + 2.0**-11, 0.1 - 2.0**-11)


def _q30(v):
    return int(math.floor(v * 2**30 + 0.5))


REPORT_CONST = [(_q30(math.cos(2 * math.pi * f)), _q30(math.cos(4 * math.pi * f)),
                 _q30(-math.sin(2 * math.pi * f)), _q30(-math.sin(4 * math.pi * f)))
                for f in REPORT_FREQS]

# Stack correction: a cubic in the phase, spread, curvature and log-magnitude spread sums, taken
# over the channel and removed for each notch alone, so a single notch keeps the second-order rule
STACK_VARS = 4
STACK_SHIFTS = (9, 4, 0, 2)
STACK_PAIRS = tuple((a, b) for a in range(STACK_VARS) for b in range(a, STACK_VARS))
STACK_TRIPLES = tuple((a, b, c) for a in range(STACK_VARS) for b in range(a, STACK_VARS)
                      for c in range(b, STACK_VARS))
# Constants of the cubic in 2^-STACK_EXP turns, and the largest phase, spread and curvature (2^-24
# turns) and log-magnitude spread (2^-20) of one legal notch
STACK_EXP = 47
STACK_TERM_MAX = (1590322, 41097, 1742, 7899)
# A notch takes part in the correction only within GATE_SPAN[w] of its width's guard-band edge,
# which the report tells from c: the cosines at LOW[w] - GATE_SPAN[w] and HIGH[w] + GATE_SPAN[w]
GATE_SPAN = (2500, 1250, 850, 550, 350, 200, 100, 50)
from notch_stack_coef import PAIR_COEF as STACK_PAIR_COEF, TRIPLE_COEF as STACK_TRIPLE_COEF  # noqa: E402
if len(STACK_PAIR_COEF) != len(STACK_PAIRS) or len(STACK_TRIPLE_COEF) != len(STACK_TRIPLES):
    raise ValueError("notch_stack_coef: wrong number of stack constants")
# Base-2 logarithm of a CORDIC magnitude in 2^-LOG_FRAC: table of log2(1 + j / 256)
LOG_FRAC = 20
LOG_TABLE = [int(math.floor(2**LOG_FRAC * math.log2(1 + j / 256) + 0.5)) for j in range(257)]

CORDIC_IN_W = 32
CORDIC_ANGLE_W = 24
CORDIC_ITER = 24
CORDIC_GUARD = 2
CORDIC_ANGLE_GUARD = 4


def sat(v, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return min(max(v, lo), hi)


def sign(v):
    return (v > 0) - (v < 0)


def wrap(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def cos_q15(theta):
    """cos(2 pi theta / 2^16) in Q15 for theta in [0, 2^15]."""
    folded = theta if theta < 16384 else 32768 - theta
    j = folded >> 6
    r = folded & 63
    nxt = TABLE[j + 1] if j < 256 else TABLE[256]
    val = TABLE[j] + (((nxt - TABLE[j]) * r + 32) >> 6)
    return val if theta < 16384 else -val


def gate_bounds(width):
    """Range of c in which a notch of the width takes part in the stack correction."""
    return (cos_q15(GUARD_HIGH[width] + GATE_SPAN[width]), cos_q15(GUARD_LOW[width] - GATE_SPAN[width]))


def clamp_f(v):
    return min(max(v, F_MIN), F_MAX)


def side_range(init):
    """Range of an adapting notch: the side of the band that holds its initial frequency."""
    return (BAND_HI, F_MAX) if init >= BAND_SPLIT else (F_MIN, BAND_LO)


def guard_edge(init, width):
    """Edge of the guard band of the width on the side of the initial frequency, full F."""
    return (GUARD_HIGH[width] if init >= BAND_SPLIT else GUARD_LOW[width]) << 16


def guard_hold(f, init, width):
    """F held out of the guard band on the side of the initial frequency."""
    edge = guard_edge(init, width)
    return max(f, edge) if init >= BAND_SPLIT else min(f, edge)


def cordic_angle(x, y):
    """Library CORDIC in vectoring mode at the report's parameters: the angle only."""
    return cordic_vector(x, y)[0]


def cordic_vector(x, y):
    """Library CORDIC in vectoring mode at the report's parameters: the angle and the magnitude
    output (rsp_x), which carries the CORDIC gain."""
    zw = CORDIC_ANGLE_W + CORDIC_ANGLE_GUARD
    cw = CORDIC_IN_W + 2 + CORDIC_GUARD
    if x == 0 and y == 0:
        return 0, 0
    atan = []
    for i in range(CORDIC_ITER):
        t40 = math.floor(math.atan(2.0**-i) / (2 * math.pi) * 2**40 + 0.5)
        atan.append((t40 + (1 << (40 - zw - 1))) >> (40 - zw))
    xs = wrap(x << CORDIC_GUARD, cw)
    ys = wrap(y << CORDIC_GUARD, cw)
    z = 0
    if xs < 0:
        xs = wrap(-xs, cw)
        ys = wrap(-ys, cw)
        z = 1 << (zw - 1)
    for i in range(CORDIC_ITER):
        if ys < 0:
            xn, yn, z = xs - (ys >> i), ys + (xs >> i), z - atan[i]
        else:
            xn, yn, z = xs + (ys >> i), ys - (xs >> i), z + atan[i]
        xs, ys = wrap(xn, cw), wrap(yn, cw)
        z &= (1 << zw) - 1
    angle = ((z + (1 << (CORDIC_ANGLE_GUARD - 1))) >> CORDIC_ANGLE_GUARD) & ((1 << CORDIC_ANGLE_W) - 1)
    mag = wrap((xs + (1 << (CORDIC_GUARD - 1))) >> CORDIC_GUARD, CORDIC_IN_W + 2)
    return angle, mag


def log_mag(x):
    """Base-2 logarithm of a positive magnitude in 2^-20, 0 for x <= 0."""
    if x <= 0:
        return 0
    e = x.bit_length() - 1
    y = x << (33 - e)
    j = (y >> 25) & 255
    p = (y >> 9) & 0xFFFF
    return (e << LOG_FRAC) + LOG_TABLE[j] + (((LOG_TABLE[j + 1] - LOG_TABLE[j]) * p) >> 16)


class Ctrl:
    """Controls of one notch taken from one register snapshot."""

    def __init__(self, glb_en=0, step=0, word=0):
        self.en = glb_en & word & 1
        self.frz = (word >> 1) & 1
        self.k = ((word >> 4) & 7) + 3
        self.d = (word >> 8) & 0xFF
        self.init = clamp_f(((word >> 16) & 0xFFFF) << 16)
        self.width = (word >> 4) & 7
        # the initial frequency held out of the guard band (f0g)
        self.start = guard_hold(self.init, self.init, self.width)
        self.step = step & 15


class Section:
    def __init__(self):
        self.s1 = 0
        self.s2 = 0
        self.f = 0
        self.limit = 0
        self.guard = 0
        self.clip = 0

    def run(self, x, prev, cur):
        """Sample x through the notch: prev governs this sample, cur is the newest snapshot."""
        y, grad = self.filt(x, prev)
        self.finish(grad, prev, cur)
        return y

    def filt(self, x, prev):
        """Output and gradient product e * a of the notch for sample x, before its update."""
        self.clip = 0
        self.pending = None
        if not prev.en:
            return x, 0
        k = prev.k
        c = cos_q15(self.f >> 16)
        m = (c * self.s1) >> 14
        q = -(m >> k) + (self.s2 >> (k - 1)) - (self.s2 >> (2 * k))
        t = ((prev.d + 1) * q + 128) >> 8
        y = sat(x + t, 16)
        s_wide = x + m - self.s2 + q
        s = sat(s_wide, 32)
        e = sat(x + q, 16)
        self.clip = int(y != x + t or s != s_wide or e != x + q)
        r = sat(self.s1 >> k, 16)
        self.pending = s
        return y, e * r

    def finish(self, grad, prev, cur, restart=False):
        """Frequency correction by the sign of grad (one channel's gradient product, or in link
        mode the sum of the channels' products), state update, and the reset of a notch that stops
        running or whose link setting changed. Adapting or frozen, a running notch is then held
        out of the guard band of the newest width."""
        self.limit = 0
        self.guard = 0
        if prev.en:
            if not prev.frz:
                delta = sign(grad) * (1 << (STEP_TOP - prev.step))
                wide = self.f - delta
                lo, hi = side_range(cur.init)
                self.f = min(max(wide, lo), hi)
                self.limit = int(wide != self.f)
            self.f = guard_hold(self.f, cur.init, cur.width)
            self.guard = int(self.f == guard_edge(cur.init, cur.width))
            self.s2 = self.s1
            self.s1 = self.pending
        if not (prev.en and cur.en) or restart:
            self.s1 = 0
            self.s2 = 0
            self.f = cur.start
            self.limit = 0
            self.guard = 0


def coeffs(c, k, d):
    """(d1, d2), (n1, n2) of the report in 2^-28."""
    g1 = d + 1
    d1 = -(c << 14) + ((c << 14) >> k)
    d2 = (1 << 28) - (1 << (29 - k)) + (1 << (28 - 2 * k))
    n1 = d1 - ((g1 * c * 64) >> k)
    n2 = d2 + g1 * ((1 << (21 - k)) - (1 << (20 - 2 * k)))
    return (d1, d2), (n1, n2)


def poly(b, idx):
    c1, c2, s1, s2 = REPORT_CONST[idx]
    re = (1 << 28) + ((b[0] * c1 + b[1] * c2 + (1 << 29)) >> 30)
    im = (b[0] * s1 + b[1] * s2 + (1 << 29)) >> 30
    return re, im


def section_delay(c, k, d):
    """Phase, spread and curvature terms of one notch in 2^-24 turns, and its log-magnitude
    spread in 2^-20."""
    den, num = coeffs(c, k, d)
    ang = []
    mag = []
    for idx in range(3):
        vd = cordic_vector(*poly(den, idx))
        vn = cordic_vector(*poly(num, idx))
        ang.append((vd[0], vn[0]))
        mag.append((log_mag(vd[1]), log_mag(vn[1])))
    ph = wrap(ang[0][1] - ang[0][0], 24)
    gd = wrap((ang[1][1] - ang[1][0]) - (ang[2][1] - ang[2][0]), 24)
    cv = wrap((ang[1][1] - ang[1][0]) + (ang[2][1] - ang[2][0]) - 2 * (ang[0][1] - ang[0][0]), 24)
    mg = (mag[1][1] - mag[1][0]) - (mag[2][1] - mag[2][0])
    return ph, gd, cv, mg


def stack_inputs(terms):
    return tuple(v >> s for v, s in zip(terms, STACK_SHIFTS))


def stack_cubic(terms, coef):
    """Cubic of the stack correction at (phase, spread, curvature, log-magnitude spread)."""
    pair_coef, triple_coef = coef
    u = stack_inputs(terms)
    total = 0
    for i, (a, b) in enumerate(STACK_PAIRS):
        t = pair_coef[i] << 16
        for j, (ta, tb, tc) in enumerate(STACK_TRIPLES):
            if (ta, tb) == (a, b):
                t += triple_coef[j] * u[tc]
        total += u[a] * u[b] * (t >> 16)
    return total


def stack_float(terms):
    """Float value of the stack cubic in turns, at phase, spread and curvature in turns and the
    log2-magnitude spread, for the float checks of the rule."""
    scale = (2**24,) * 3 + (2**LOG_FRAC,)
    u = [v * f / 2**shift for v, f, shift in zip(terms, scale, STACK_SHIFTS)]
    total = 0.0
    for i, (a, b) in enumerate(STACK_PAIRS):
        t = float(STACK_PAIR_COEF[i])
        for j, (ta, tb, tc) in enumerate(STACK_TRIPLES):
            if (ta, tb) == (a, b):
                t += STACK_TRIPLE_COEF[j] * u[tc] / 2**16
        total += u[a] * u[b] * t
    return total / 2**STACK_EXP


def report(snap, coef=None):
    """snap[c][i] = (run, c, k, d): the delays of each channel in 2^-16 samples. coef are the
    constants of the stack correction, the committed ones unless given."""
    if coef is None:
        coef = (STACK_PAIR_COEF, STACK_TRIPLE_COEF)
    out = {}
    for chan, notches in enumerate(snap):
        phase = 0
        group = 0
        curve = 0
        single = 0
        gated = [0] * STACK_VARS
        for run, c, k, d in notches:
            if run:
                terms = section_delay(c, k, d)
                phase += terms[0]
                group += terms[1]
                curve += terms[2]
                lo, hi = gate_bounds(k - 3)
                if lo <= c <= hi:
                    gated = [g + t for g, t in zip(gated, terms)]
                    single += stack_cubic(terms, coef)
        stack = stack_cubic(gated, coef) - single
        seen = (8 * phase + CURVE_WEIGHT * curve + (stack >> (STACK_EXP - 27))) >> 3
        out[f"phase_delay{chan}"] = (-10 * seen + 128) >> 8
        out[f"group_delay{chan}"] = -4 * group
    return out


class Bank:
    """The channels from reset: feed samples with the register snapshot taken at each one. chans
    is 2 for the loops alone or 3 with the E channel."""

    def __init__(self, chans=LOOPS):
        self.chans = chans
        self.sections = [[Section() for _ in range(NOTCHES)] for _ in range(chans)]
        self.prev = [[Ctrl() for _ in range(NOTCHES)] for _ in range(chans)]
        self.link = 0
        self.count = 0
        self.clip = [0] * chans
        self.freq = [[0] * NOTCHES for _ in range(chans)]
        self.limit = [[0] * NOTCHES for _ in range(chans)]
        self.guard = [[0] * NOTCHES for _ in range(chans)]
        self.dly = {f"{kind}_delay{c}": 0 for kind in ("phase", "group") for c in range(chans)}
        self.reports = []

    def sample(self, xa, xb, glb_en, step, words, xe=0, link=0):
        """words[c][i] are the NOTCH_CFG words, link the NOTCH_LINK bit (kept only with the E
        channel); returns the output samples of the channels."""
        link = link & 1 if self.chans == CHANS else 0
        restart = link != self.link
        cur = [[Ctrl(glb_en, step, words[0 if link else c][i]) for i in range(NOTCHES)]
               for c in range(self.chans)]
        xs = [xa, xb, xe][:self.chans]
        clip = [0] * self.chans
        for i in range(NOTCHES):
            grads = []
            for c in range(self.chans):
                xs[c], grad = self.sections[c][i].filt(xs[c], self.prev[c][i])
                grads.append(grad)
            for c in range(self.chans):
                sec = self.sections[c][i]
                sec.finish(sum(grads) if link else grads[c], self.prev[c][i], cur[c][i], restart)
                clip[c] |= sec.clip
                self.freq[c][i] = sec.f >> 16
                self.limit[c][i] = sec.limit
                self.guard[c][i] = sec.guard
        for c in range(self.chans):
            self.clip[c] = (self.clip[c] + clip[c]) & 0xFFFF
        if self.count % REPORT_PERIOD == REPORT_PERIOD - 1:
            snap = [[(cur[c][i].en, cos_q15(self.sections[c][i].f >> 16), cur[c][i].k, cur[c][i].d)
                     for i in range(NOTCHES)] for c in range(self.chans)]
            self.dly = report(snap)
            self.reports.append((self.count, dict(self.dly)))
        self.prev = cur
        self.link = link
        self.count += 1
        return xs

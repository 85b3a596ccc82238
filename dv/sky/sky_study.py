#!/usr/bin/env python3
"""Sky-wave estimator of bg_sky in floating point, with its recommended settings.

It gives the recommended G and thresholds, the software refinement of the record, the acceptance
rows beside their Cramer-Rao bounds over nine seeds, and the sky-aided cycle-identification scene.

Run dv/sky/sky_study.py (about three and a half minutes on one core); --sets 10 repeats the
cycle scene over ten sets (a few minutes more), --compare measures the variants that were tried
(about 15 minutes), --sweep compares widths and ridges of G (about 5 minutes), --dump-g prints G.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "ecd"))
import ecd_float as ef  # noqa: E402

SAMPLES = 48
TAPS = 32
STEP = 4.0             # us between samples
TRACK_OFFSET = 30.0    # tracking point after the ground wave's start, ECD 0
AMP = 2400.0           # combined carrier peak of one pulse, both loops at 45 degrees
PULSES = 8
CARRIER = 10.0

# recommended settings
SKY_OFS = 0            # first sample after the window start (the ground wave starts at 8 + sub)
FIRST_TAP = -10.0      # delay of tap 0 after the ground wave's nominal start, us
TAP_STEP = 3.625       # us between taps, so the last lies at 102.4 us
WIDTH = (5.0, 8.0)     # Gaussian response of a row, standard deviation, us: near, far
RIDGE = (3e-3, 0.1)    # noise weight of a row's fit: near, far
BLEND = (25.0, 50.0)   # rows at taps up to the first delay are near, from the second far, us
WHITE = 0.01           # white part of the noise term, against one sample's front-end noise
FLOOR_SAMPLES = 4      # noise floor from the first samples, 20 us or more ahead of the ground wave
GROUND_FRAC = 1 / 8    # ground: first local maximum reaching this part of the largest tap power
SKY_FRAC = 1 / 25      # sky: power at least this part of the ground wave's
SKY_DIST = 3           # sky: at least this many taps after the ground wave
NOISE_MULT = 4.0       # sky: tap power at least this many times the largest tap noise (from the floor)
LEADING_EDGE = 65.0    # inside the leading edge: sky delay below this, us
REFINE_PASSES = 10     # software refinement of a record: passes at most
SOFT_PENALTY = 0.1     # ECD weight sets: hold on the sky-wave column

# the first plan's G, kept for the comparison
FIRST_PLAN = {"width": (6.0, 6.0), "ridge": (3e-3, 3e-3), "normalize": False, "first_tap": -16.0, "tap_step": 4.0}


def sigma_combined(snr_db):
    """Noise of the combined channel at 1 MSPS for the requirements' per-pulse SNR in each loop.
    Each loop sees the peak AMP cos 45 and noise sigma, whose in-band RMS is sigma sqrt(20/500)
    against a carrier RMS of peak / sqrt(2). Combining the loops with weights cos 45 and sin 45
    gives the peak AMP over the same sigma."""
    loop_peak = AMP * np.cos(np.pi / 4)
    return loop_peak / np.sqrt(2) / (np.sqrt(20 / 500) * 10 ** (snr_db / 20))


def noise_cov(samples):
    """Covariance of complex baseband noise at 250 kHz after the front end, per unit variance of
    the real 1 MSPS noise (the mixer gives E|z|^2 = sigma^2)."""
    fe = ef.FE
    ac = np.correlate(fe, fe, "full")
    mid = len(fe) - 1
    lag = 4 * (np.arange(samples)[:, None] - np.arange(samples)[None, :])
    inside = np.abs(lag) <= mid
    return np.where(inside, ac[np.clip(mid + lag, 0, 2 * mid)], 0.0)


def sample_times(sky_ofs):
    """Aligned sample times after the ground wave's nominal start, us."""
    return STEP * (np.arange(SAMPLES) + sky_ofs - 8)


def align_matrix(u):
    """Linear interpolation by u of a sample toward the next, the last extrapolated (as bg_ecd)."""
    a = np.zeros((SAMPLES, SAMPLES))
    k = np.arange(SAMPLES - 1)
    a[k, k] = 1 - u
    a[k, k + 1] = u
    a[-1, -1] = 1 + u
    a[-1, -2] = -u
    return a


class Design:
    """G for one tap grid. Row i is fitted so that a wave of unit amplitude starting d after the
    nominal start gives the Gaussian exp(-(tap_i - d)^2 / (2 w_i^2)) at that tap, for every d on
    a 0.5 us grid over the taps, with the row's noise weighted by its ridge. Width and ridge go
    from their near to their far values over the BLEND span of tap delays (the ridge
    geometrically): a narrow, noisy response where a sky wave must be told from the ground wave,
    a wide, quiet one where it lies well clear. With `normalize` every row is scaled so that its
    largest response to one wave is 1, so tap powers compare across rows of different ridge.
    The noise term is the front end's covariance plus a white part, because the normalization's
    rounding is white and a weight on the covariance alone lets G grow where the front end has
    no noise."""

    def __init__(self, sky_ofs=SKY_OFS, first_tap=FIRST_TAP, width=WIDTH, ridge=RIDGE, blend=BLEND,
                 tap_step=TAP_STEP, normalize=True):
        self.sky_ofs = sky_ofs
        self.tap_step = tap_step
        self.t = sample_times(sky_ofs)
        self.taps = first_tap + tap_step * np.arange(TAPS)
        self.cov = noise_cov(SAMPLES)
        fine = np.arange(self.taps[0] - 8, self.taps[-1] + 4, 0.5)
        e = ef.filtered_envelope(self.t[:, None] - fine[None, :])
        n = e @ e.T
        c = self.cov / self.cov[0, 0] + WHITE * np.eye(SAMPLES)
        part = np.clip((self.taps - blend[0]) / (blend[1] - blend[0]), 0, 1)
        self.width = width[0] + (width[1] - width[0]) * part
        self.ridge = ridge[0] * (ridge[1] / ridge[0]) ** part
        g = np.zeros((TAPS, SAMPLES))
        for i in range(TAPS):
            target = np.exp(-0.5 * ((self.taps[i] - fine) / self.width[i]) ** 2)
            g[i] = np.linalg.solve(n + self.ridge[i] * np.trace(n) / np.trace(c) * c, e @ target)
        if normalize:
            g = g / (g @ e).max(1)[:, None]
        # 16-bit coefficients under a power-of-two scale
        self.scale = 2.0 ** np.floor(np.log2(32767 / np.abs(g).max()))
        self.gq = np.round(g * self.scale)
        self.g = self.gq / self.scale
        # tap noise power against the power of one sample, and the programmed noise multiple
        self.tap_noise = np.einsum("ij,jk,ik->i", self.g, self.cov, self.g) / self.cov[0, 0]
        self.mult = NOISE_MULT * self.tap_noise[1:-1].max()

    def response(self, delay):
        """Taps for one wave of unit amplitude starting `delay` after the nominal start."""
        return self.g @ ef.filtered_envelope(self.t - delay)


def lock_bias(model, rho, delay, start=0.0):
    """Where the ground wave lies after the tracking point once the carrier loop sits where the
    noise-free composite phase at the tracking point is 0 (as the ECD study's loop does)."""
    rho = np.asarray(rho, complex)
    delay = np.asarray(delay, float)
    tau = np.zeros(rho.shape) + start
    for _ in range(30):
        z = np.exp(-2j * np.pi * tau / CARRIER) * (model.shape(-tau) + rho * model.shape(-tau - delay))
        tau = tau + CARRIER / (2 * np.pi) * np.angle(z)
    return tau


def period_samples(rng, design, snr_db, groups, ground, rho, delay, normalize=True):
    """Aligned period sums, one row per trial. The ground wave starts `ground` after the nominal
    start with the carrier phase the loop gives it there, every trial draws its sub-sample offset
    and the noise of 8 * groups pulses, and the sums are normalized to 16 bits as the engine does."""
    trials = len(ground)
    n = PULSES * groups
    sigma = sigma_combined(snr_db)
    chol = np.linalg.cholesky(design.cov + 1e-12 * np.eye(SAMPLES))
    u = rng.uniform(0, 1, trials)
    phase0 = np.exp(-2j * np.pi * ground / CARRIER)
    out = np.zeros((trials, SAMPLES), complex)
    for i in range(trials):
        t = design.t - STEP * u[i]
        clean = ef.filtered_envelope(t - ground[i]) + rho[i] * ef.filtered_envelope(t - ground[i] - delay[i])
        white = rng.standard_normal(SAMPLES) + 1j * rng.standard_normal(SAMPLES)
        raw = n * AMP / 2 * phase0[i] * clean + np.sqrt(n / 2) * sigma * (chol @ white)
        out[i] = align_matrix(u[i]) @ raw
    if normalize:
        # the engine's power-of-two normalization to 16-bit samples
        top = np.abs(np.concatenate([out.real, out.imag], 1)).max(1)
        shift = 2.0 ** (np.floor(np.log2(32767 / top)))
        out = np.round(out.real * shift[:, None]) + 1j * np.round(out.imag * shift[:, None])
    return out


def parabola(p, i, log=False):
    """Offset and peak of the parabola through taps i - 1, i, i + 1 (i a local maximum), on the
    powers or, with `log`, on their logarithms (exact for a Gaussian response)."""
    a, b, c = p[i - 1], p[i], p[i + 1]
    if log:
        a, b, c = np.log(max(a, 1e-30)), np.log(b), np.log(max(c, 1e-30))
    den = a - 2 * b + c
    if den >= 0:
        return 0.0, p[i]
    off = 0.5 * (a - c) / den
    top = b + 0.25 * (c - a) * off
    return off, (np.exp(top) if log else top)


def rules(design, h, floor=None, ground_frac=GROUND_FRAC, sky_frac=SKY_FRAC, dist=SKY_DIST, per_tap=False,
          log=False, mult=NOISE_MULT):
    """The engine's rules on the taps h: local maxima, thresholds, interpolation. Without a floor
    the noise test is left out (the noise-free model of the refinement)."""
    p = h.real ** 2 + h.imag ** 2
    peak = np.zeros(TAPS, bool)
    peak[1:-1] = (p[1:-1] >= p[:-2]) & (p[1:-1] >= p[2:])
    cand = np.flatnonzero(peak & (p >= ground_frac * p.max()))
    res = {"found": False}
    if len(cand) == 0:
        res["ground"] = np.nan
        return res
    ig = cand[0]
    og, pg = parabola(p, ig, log)
    res["ground"] = design.taps[ig] + design.tap_step * og
    later = np.flatnonzero(peak & (np.arange(TAPS) >= ig + dist))
    if len(later) == 0:
        return res
    js = later[np.argmax(p[later])]
    if p[js] < sky_frac * p[ig]:
        return res
    if floor is not None:
        limit = mult * (design.tap_noise[js] if per_tap else design.tap_noise[1:-1].max())
        if p[js] < limit * floor:
            return res
    osk, ps = parabola(p, js, log)
    res.update(found=True, delay=design.tap_step * (js + osk - ig - og), ratio=ps / pg,
               phase=np.angle(h[js] * np.conj(h[ig])), g=ig, s=js)
    res["edge"] = res["delay"] < LEADING_EDGE
    return res


def scan(design, r, floor_samples=FLOOR_SAMPLES, refined=True, **opts):
    """One period through the engine, and the software refinement of its record."""
    h = design.g @ r
    floor = np.mean(np.abs(r[:floor_samples]) ** 2)
    res = rules(design, h, floor, **opts)
    res["floor"] = floor
    if res["found"] and refined == "2x2":
        res = amplitude_2x2(design, h, res)
    elif res["found"] and refined:
        res = refine(design, res, **opts)
    return res


def refine(design, record, **opts):
    """Software refinement of a found record. The engine's figures are biased by the overlap of
    the two waves' responses and by the interpolation, and both are fixed functions of the two
    waves. So software runs the engine's rules on the noise-free taps of its current estimate,
    moves the estimate by what separates their result from the record, and repeats: ground and
    sky delay by the differences, the complex sky-to-ground amplitude by the quotient. It stops
    when the sky delay moves less than 0.01 us, and keeps the record unchanged if the model loses
    the sky wave before then."""
    zrec = np.sqrt(record["ratio"]) * np.exp(1j * record["phase"])
    ground, delay, rho = record["ground"], record["delay"], zrec
    for _ in range(REFINE_PASSES):
        x = ef.filtered_envelope(design.t - ground) + rho * ef.filtered_envelope(design.t - ground - delay)
        model = rules(design, design.g @ x, **opts)
        if not model["found"]:
            return dict(record, refined=False)
        ground += record["ground"] - model["ground"]
        step = record["delay"] - model["delay"]
        delay += step
        rho *= zrec / (np.sqrt(model["ratio"]) * np.exp(1j * model["phase"]))
        if abs(step) < 0.01:
            break
    out = dict(record, ground=ground, delay=delay, ratio=abs(rho) ** 2, phase=np.angle(rho), refined=True)
    out["edge"] = delay < LEADING_EDGE
    return out


def amplitude_2x2(design, h, record):
    """The sky-to-ground amplitude from the taps g and s by the 2x2 solve of the two waves at
    the record's delays (the delays themselves unchanged)."""
    ig, js = record["g"], record["s"]
    wg = design.response(record["ground"])
    ws = design.response(record["ground"] + record["delay"])
    rho = (h[js] * wg[ig] - h[ig] * wg[js]) / (h[ig] * ws[js] - h[js] * ws[ig])
    return dict(record, ratio=abs(rho) ** 2, phase=np.angle(rho))


def crb(design, snr_db, groups, ground, rho, delay):
    """Cramer-Rao bounds on the sky delay (us), power ratio (dB) and relative phase (degrees)
    of the two-wave model: ground amplitude, phase and delay, sky ratio, phase and delay, in
    white noise after the front end, on the aligned sample grid."""
    n = PULSES * groups
    sigma2 = sigma_combined(snr_db) ** 2 * n
    cinv = np.linalg.inv(sigma2 * design.cov + 1e-9 * sigma2 * np.eye(SAMPLES))
    a0 = n * AMP / 2

    def wave(x):
        amp, ph, tg, ratio, psi, d = x
        e = ef.filtered_envelope
        return amp * np.exp(1j * ph) * (e(design.t - tg) + ratio * np.exp(1j * psi) * e(design.t - tg - d))

    x0 = np.array([a0, 0.0, ground, abs(rho), np.angle(rho), delay])
    steps = np.array([a0 * 1e-4, 1e-4, 1e-3, 1e-4, 1e-4, 1e-3])
    jac = np.stack([(wave(x0 + s * np.eye(6)[k]) - wave(x0 - s * np.eye(6)[k])) / (2 * s)
                    for k, s in enumerate(steps)], 1)
    fim = 2 * np.real(jac.conj().T @ cinv @ jac)
    var = np.diag(np.linalg.inv(fim))
    return (np.sqrt(var[5]), 20 / np.log(10) * np.sqrt(var[3]) / abs(rho), np.degrees(np.sqrt(var[4])))


def wrap_deg(x):
    return (np.degrees(x) + 180) % 360 - 180


ROWS = [
    ("0.5, 25 to 100 us", 10.0, 64, 0.5, 25.0, 100.0),
    ("2.0, 25 to 100 us", 10.0, 64, 2.0, 25.0, 100.0),
    ("0.3, 30 to 100 us", 10.0, 64, 0.3, 30.0, 100.0),
    ("no sky wave", 10.0, 64, 0.0, 25.0, 100.0),
    ("0.5, 10 to 25 us", 10.0, 64, 0.5, 10.0, 25.0),
]
_draws = {}


def draws(design, model, seed, snr_db, groups, amp, low, high, trials):
    """A row's waves and period sums, kept for the other variants (they depend on SKY_OFS only)."""
    key = (design.sky_ofs, seed, snr_db, groups, amp, low, high, trials)
    if key not in _draws:
        rng = np.random.default_rng(seed)
        delay = rng.uniform(low, high, trials)
        psi = rng.uniform(0, 2 * np.pi, trials)
        rho = amp * np.exp(1j * psi)
        ground = lock_bias(model, rho, delay)
        r = period_samples(rng, design, snr_db, groups, ground, rho, delay)
        _draws[key] = (delay, psi, rho, ground, r)
    return _draws[key]


def row(design, model, seed, snr_db, groups, amp, low, high, trials=50, with_bound=True, **opts):
    """One acceptance row: estimates and bounds over `trials` draws."""
    delay, psi, rho, ground, r = draws(design, model, seed, snr_db, groups, amp, low, high, trials)
    found = 0
    err_d, err_p, err_ph, bounds = [], [], [], []
    for i in range(trials):
        res = scan(design, r[i], **opts)
        if amp > 0 and with_bound:
            bounds.append(crb(design, snr_db, groups, ground[i], rho[i], delay[i]))
        if not res["found"]:
            continue
        found += 1
        if amp > 0:
            err_d.append(res["delay"] - delay[i])
            err_p.append(10 * np.log10(res["ratio"] / amp ** 2))
            err_ph.append(wrap_deg(res["phase"] - psi[i]))
    out = {"found": found, "trials": trials}
    if err_d:
        err_d, err_p, err_ph = map(np.array, (err_d, err_p, err_ph))
        out.update(d_rms=np.sqrt(np.mean(err_d ** 2)), d_mean=err_d.mean(), d_worst=np.abs(err_d).max(),
                   p_rms=np.sqrt(np.mean(err_p ** 2)), ph_rms=np.sqrt(np.mean(err_ph ** 2)))
    if bounds:
        b = np.array(bounds)
        out.update(b_d=np.sqrt(np.mean(b[:, 0] ** 2)), b_p=np.sqrt(np.mean(b[:, 1] ** 2)),
                   b_ph=np.sqrt(np.mean(b[:, 2] ** 2)))
    return out


def target_rows(design, model, seed, with_bound=True, **opts):
    """The rows for one seed; row k draws from seed + k."""
    return [row(design, model, seed + k, snr, groups, amp, low, high, with_bound=with_bound, **opts)
            for k, (_, snr, groups, amp, low, high) in enumerate(ROWS)]


def seed_line(seed, outs):
    return f"  seed {seed}: " + " | ".join(
        f"{o['found']}" + (f" {o['d_rms']:.2f}/{o['d_mean']:+.2f} us {o['p_rms']:.2f} dB {o['ph_rms']:.1f} deg"
                           if "d_rms" in o else "") for o in outs)


def summarize(per_seed, bounds=True):
    """Mean and worst over seeds per row: found (fewest, or most for the row without a sky wave),
    delay RMS, the largest mean delay error, ratio RMS and phase RMS, with the mean bounds."""
    lines = []
    for k, (name, *_rest) in enumerate(ROWS):
        outs = [seed[k] for seed in per_seed]
        found = [o["found"] for o in outs]
        worst = max(found) if ROWS[k][3] == 0 else min(found)
        text = f"  {name}: found {np.mean(found):.1f} (worst {worst})"
        if any("d_rms" in o for o in outs):
            have = [o for o in outs if "d_rms" in o]

            def stat(key, fmt, bound=None):
                v = [o[key] for o in have]
                t = f"{np.mean(v):{fmt}} (worst {max(v):{fmt}}"
                if bound and bounds:
                    t += f", bound {np.mean([o[bound] for o in have]):{fmt}}"
                return t + ")"
            mean_worst = max((o["d_mean"] for o in have), key=abs)
            text += (f"; delay RMS {stat('d_rms', '.2f', 'b_d')} us, mean error worst {mean_worst:+.2f} us; "
                     f"ratio RMS {stat('p_rms', '.2f', 'b_p')} dB; phase RMS {stat('ph_rms', '.1f', 'b_ph')} deg")
        lines.append(text)
    return "\n".join(lines)


def noise_free(design, amp, draws=200, seed=5):
    """Sky delay, ratio and phase errors without noise over 25 to 100 us, as the engine gives
    them and refined: found, RMS and largest of each."""
    rng = np.random.default_rng(seed)
    errs = {False: [], True: []}
    for _ in range(draws):
        delay = rng.uniform(25, 100)
        rho = amp * np.exp(1j * rng.uniform(0, 2 * np.pi))
        ground = rng.uniform(-3, 3)
        r = 1e4 * (ef.filtered_envelope(design.t - ground) + rho * ef.filtered_envelope(design.t - ground - delay))
        for refined in errs:
            res = scan(design, r, refined=refined)
            if res["found"]:
                errs[refined].append((res["delay"] - delay, 10 * np.log10(res["ratio"] / amp ** 2),
                                      wrap_deg(res["phase"] - np.angle(rho))))
    out = []
    for refined in (False, True):
        e = np.array(errs[refined])
        rms = np.sqrt(np.mean(e ** 2, 0))
        top = np.abs(e).max(0)
        out.append(f"{'refined' if refined else 'engine'}: found {len(e)} of {draws}, delay {rms[0]:.2f} us RMS "
                   f"(largest {top[0]:.2f}), ratio {rms[1]:.2f} dB ({top[1]:.2f}), phase {rms[2]:.1f} deg ({top[2]:.1f})")
    return "; ".join(out)


# the variants of the comparison, each with its G and its options of scan()
VARIANTS = [
    ("first plan: G of 6 us, record as the engine gives it", FIRST_PLAN, {"refined": False}),
    ("first plan's G, refined record", FIRST_PLAN, {}),
    ("first plan's G, 2x2 amplitude", FIRST_PLAN, {"refined": "2x2"}),
    ("recommended G, record as the engine gives it", {}, {"refined": False}),
    ("recommended G, 2x2 amplitude", {}, {"refined": "2x2"}),
    ("recommended G, refined record (recommended)", {}, {}),
    ("recommended G, refined, noise threshold per tap", {}, {"per_tap": True}),
    ("recommended G, refined, parabola on log power", {}, {"log": True}),
    ("recommended G, refined, noise multiple 2.5", {}, {"mult": 2.5}),
    ("recommended G, refined, no noise test", {}, {"mult": 0.0}),
    ("recommended rows on the first plan's taps (4 us from -16 us), refined", {"first_tap": -16.0, "tap_step": 4.0}, {}),
    ("recommended rows on taps every 3.75 us from -12 us, refined", {"first_tap": -12.0, "tap_step": 3.75}, {}),
]


# ECD weights from a sky record


def fit_weights(cols, pts, ridge, model, penalty=0.0):
    """Weights of the ECD fit over points `pts` for the columns [shape, -slope, ignored...],
    weighted by (C + ridge I)^-1 with C the points' noise covariance at unit mean diagonal.
    `penalty` holds the coefficient of the third column toward 0, in parts of its own
    information."""
    m = np.stack([c[pts] for c in cols], 1)
    cov = model.gram[np.ix_(pts, pts)]
    cov = cov * len(pts) / np.trace(cov)
    cinv = np.linalg.inv(cov + ridge * np.eye(len(pts)))
    info = m.T @ cinv @ m
    if penalty:
        info[2, 2] *= 1 + penalty
    fit = np.linalg.solve(info, m.T @ cinv)
    top = max(np.abs(fit[0]).max(), np.abs(fit[1]).max() / 64)
    k0 = 2.0 ** np.floor(np.log2(32767 / top))
    w0 = np.zeros(ef.POINTS)
    w1 = np.zeros(ef.POINTS)
    w0[pts] = np.round(k0 * fit[0])
    w1[pts] = np.round(k0 * fit[1] / 64)
    return w0, w1


def sky_set(model, record, procedure):
    """The weight set that software writes for a slot from its sky record, fitted on points 3
    to 12 with the ridge 1e-4 of the cold weights. All three move the fit to the expected lock
    point, so that the fit reads the ground wave's envelope against the carrier there.

    "soft": the expected composite of the ground wave and the reported sky wave, projected on the
    carrier where the loop will sit, with its slope, and a third column of the sky wave's shape
    whose coefficient is held toward 0 by a penalty of 0.1 of its information, so that the fit
    takes up part of an error in the reported sky wave without the noise of a free column.
    "envelope": the composite and its slope alone.
    "column": the cold fit's ignored column moved to the reported delay."""
    pts = np.arange(3, 13)
    tp = ef.T_POINT
    rho = np.sqrt(record["ratio"]) * np.exp(1j * record["phase"])
    d = record["delay"]
    bias = float(lock_bias(model, np.array([rho]), np.array([d]))[0])
    sky = model.exact_shape(tp - bias - d)
    if procedure == "column":
        s = model.exact_shape(tp - bias)
        slope = (model.exact_shape(tp - bias + 0.01) - model.exact_shape(tp - bias - 0.01)) / 0.02
        return fit_weights([s, -slope, sky], pts, 1e-4, model)
    rot = np.exp(-2j * np.pi * bias / CARRIER)

    def shape(t):
        return np.real(rot * (model.exact_shape(t - bias) + rho * model.exact_shape(t - bias - d)))

    cols = [shape(tp), -(shape(tp + 0.01) - shape(tp - 0.01)) / 0.02]
    if procedure == "envelope":
        return fit_weights(cols, pts, 1e-4, model)
    return fit_weights(cols + [sky], pts, 1e-4, model, SOFT_PENALTY)


def fit_rows(y, w0, w1):
    """ecd_float.fit_many with one weight set per trial."""
    a = np.sum(y * w0, 1)
    b = np.sum(y * w1, 1)
    with np.errstate(divide="ignore", invalid="ignore"):
        t1 = np.where(a > 0, 64 * b / a, 0.0)
    shift = np.where(a > 0, np.clip(np.floor(t1 / 4 + 0.5), -3, 3), 0).astype(int)
    over = (a > 0) & (np.abs(t1) >= 16)
    shift = np.where(over, np.where(b >= 0, 3, -3), shift)
    idx = np.clip(np.arange(ef.POINTS)[None, :] + shift[:, None], 0, ef.POINTS - 1)
    moved = np.take_along_axis(y, idx, 1)
    a = np.sum(moved * w0, 1)
    b = np.sum(moved * w1, 1)
    with np.errstate(divide="ignore", invalid="ignore"):
        t2 = 64 * b / a
    ok = (a > 0) & (np.abs(t2) < 16)
    return np.where(ok, 4 * shift + t2, np.nan)


def ecd_run(model, w0, w1, scene, seed, groups=48, k=4, hyst_us=0.75):
    """ecd_float.run with one weight set per trial and the unit's alignment (point 15
    extrapolated); returns the trials on the right cycle and the ECD RMS error (us)."""
    rng = np.random.default_rng(seed)
    trials = len(scene["delay"])
    chol = np.linalg.cholesky(ef.self_cov(model, sigma_combined(0.0), PULSES))
    gain = PULSES * AMP / 2
    delay = scene["delay"][:, None]
    rho = scene["rho"][:, None]
    u = scene["u"][:, None]

    def clean(tau):
        where = ef.T_POINT[None, :] - 4 * u - tau[:, None]
        return gain * np.exp(-2j * np.pi * tau / CARRIER)[:, None] * (model.shape(where) + rho * model.shape(where - delay))

    def track(pts):
        return pts[:, 8] + (pts[:, 9] - pts[:, 8]) * u[:, 0]

    tau = CARRIER * scene["cycle"]
    for _ in range(20):
        tau = tau + CARRIER / (2 * np.pi) * np.angle(track(clean(tau)))
    bias = tau - CARRIER * scene["cycle"]
    filt = np.zeros(trials)
    count = np.zeros(trials, int)
    for _ in range(groups):
        noise = rng.standard_normal((trials, ef.POINTS)) + 1j * rng.standard_normal((trials, ef.POINTS))
        pts = clean(tau) + noise @ chol.T
        theta = np.angle(track(pts))
        carrier = -CARRIER / (2 * np.pi) * theta
        y = ef.align(np.real(pts * np.exp(-1j * theta)[:, None]), u, "extrapolated")
        meas = np.clip(fit_rows(y, w0, w1) - carrier, -32.768, 32.768)
        counts = ~np.isnan(meas)
        gexp = np.minimum(k, np.floor(np.log2(count + 1)).astype(int))
        new = np.where(count == 0, meas, filt + (meas - filt) / 2.0 ** gexp)
        filt = np.where(counts, new, filt)
        count = count + counts
        decide = counts & (count >= 2 ** k) & (np.abs(filt) > CARRIER / 2 + hyst_us)
        step = np.where(decide, np.floor((filt + CARRIER / 2) / CARRIER), 0)
        filt = filt - CARRIER * step
        tau = tau - CARRIER * step
    right = np.abs(tau - bias) < CARRIER / 2
    return int(right.sum()), float(np.sqrt(np.mean(filt ** 2))), right


def cycle_scene(design, model, seed, trials=50, sets=1):
    """The requirements' cycle-identification scene, cold and with a weight set written from a
    sky period ahead of it. The sky period runs on the cycle that the slot starts on, and the ECD
    filter then starts afresh on that cycle with the new set."""
    cold_w0, cold_w1, _ = model.weights(3, 12, (45.0,), 1e-4)
    tally = {"cold": [], "soft": [], "envelope": [], "column": [], "known": [], "known envelope": [],
             "known column": []}
    reports = []
    for k in range(sets):
        rng = np.random.default_rng(seed + 1000 * k)
        delay = rng.uniform(10.0, 65.0, trials)
        psi = rng.uniform(0, 2 * np.pi, trials)
        rho = 0.5 * np.exp(1j * psi)
        scene = {"delay": delay, "rho": rho, "u": rng.uniform(0, 1, trials),
                 "cycle": rng.integers(-1, 2, trials).astype(float)}
        ground = lock_bias(model, rho, delay, CARRIER * scene["cycle"])
        r = period_samples(rng, design, 0.0, 256, ground, rho, delay)
        weights = {name: (np.zeros((trials, ef.POINTS)), np.zeros((trials, ef.POINTS))) for name in tally}
        for i in range(trials):
            res = scan(design, r[i])
            reports.append((res, delay[i], psi[i]))
            truth = {"delay": delay[i], "ratio": 0.25, "phase": psi[i]}
            for name in tally:
                if name.startswith("known"):
                    w0, w1 = sky_set(model, truth, name.split()[1] if " " in name else "soft")
                elif name == "cold" or not res["found"]:
                    w0, w1 = cold_w0, cold_w1
                else:
                    w0, w1 = sky_set(model, res, name)
                weights[name][0][i] = w0
                weights[name][1][i] = w1
        for name in tally:
            tally[name].append(ecd_run(model, *weights[name], scene, seed + 7 + 1000 * k)[:2])
    return tally, reports


def print_design(design):
    print(f"G: {TAPS} taps every {design.tap_step:g} us from {design.taps[0]:+.0f} us after the ground wave's nominal "
          f"start ({design.taps[0] - TRACK_OFFSET:+.0f} us from the tracking point), Gaussian rows of {WIDTH[0]:g} us "
          f"and ridge {RIDGE[0]:g} up to {BLEND[0]:g} us, {WIDTH[1]:g} us and {RIDGE[1]:g} from {BLEND[1]:g} us, rows "
          f"normalized, 16-bit coefficients at scale 2^{int(np.log2(design.scale))}, "
          f"largest |G| {int(np.abs(design.gq).max())}")
    print(f"  samples {design.sky_ofs} to {design.sky_ofs + SAMPLES - 1} of the window: {design.t[0]:+.0f} to "
          f"{design.t[-1]:+.0f} us after the ground wave's start")
    for at in (0.0, 30.0, 80.0):
        p = design.response(at) ** 2
        i0 = int(np.argmax(p))
        near = " ".join(f"{p[i0 - k] / p[i0]:.2f}" for k in range(1, 5) if i0 - k >= 0)
        late = " ".join(f"{p[i0 + k] / p[i0]:.2f}" for k in range(1, 5) if i0 + k < TAPS)
        side = max(p[:max(i0 - 6, 0)].max(initial=0), p[i0 + 7:].max(initial=0)) / p[i0]
        print(f"  response to one wave at {at:g} us: power {near} of the peak 1 to 4 taps early, {late} late; "
              f"largest 7 taps or more away {10 * np.log10(max(side, 1e-12)):.1f} dB")
    print(f"  tap noise power against one sample's: {design.tap_noise.min():.3f} to {design.tap_noise.max():.3f}; "
          f"ground-wave power leaking into the floor samples: "
          f"{10 * np.log10(np.mean(ef.filtered_envelope(design.t[:FLOOR_SAMPLES]) ** 2) + 1e-30):.1f} dB of the peak; "
          f"programmed noise multiple {design.mult:.1f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=8, help="further seeds for the target rows (seed + 10, + 20, ...)")
    parser.add_argument("--sweep", action="store_true", help="compare widths and ridges of G on the first three seeds")
    parser.add_argument("--compare", action="store_true", help="measure the variants that were tried")
    parser.add_argument("--sets", type=int, default=1, help="sets of 50 trials in the cycle scene")
    parser.add_argument("--dump-g", action="store_true", help="print the 16-bit G of the recommended bank")
    args = parser.parse_args()
    model = ef.Model()
    seeds = [args.seed + 10 * k for k in range(args.seeds + 1)]

    if args.sweep:
        for width in ((5.0, 8.0), (5.0, 10.0), (6.0, 8.0), (4.0, 8.0)):
            for ridge in ((3e-3, 3e-2), (3e-3, 0.1), (3e-3, 0.3)):
                d = Design(width=width, ridge=ridge)
                per_seed = [target_rows(d, model, seed, with_bound=False) for seed in seeds[:3]]
                print(f"width {width[0]:g} to {width[1]:g} us, ridge {ridge[0]:g} to {ridge[1]:g}:")
                print(summarize(per_seed, bounds=False))
        return

    if args.compare:
        for name, shape, opts in VARIANTS:
            d = Design(**shape)
            per_seed = [target_rows(d, model, seed, with_bound=False, **opts) for seed in seeds]
            print(f"{name}:")
            print(summarize(per_seed, bounds=False))
        return

    design = Design()
    print_design(design)
    if args.dump_g:
        for i in range(TAPS):
            print(f"  G[{i}]:", " ".join(str(int(v)) for v in design.gq[i]))
    print(f"settings: SKY_OFS {SKY_OFS}, floor from samples 0 to {FLOOR_SAMPLES - 1}, ground fraction "
          f"{GROUND_FRAC:g}, sky fraction {SKY_FRAC:g}, distance {SKY_DIST} taps ({SKY_DIST * TAP_STEP:.0f} us), "
          f"noise multiple {NOISE_MULT:g} times the largest tap noise; records refined in software")
    print("per seed, rows " + ", ".join(name for name, *_ in ROWS) + ": found, sky delay RMS/mean, ratio RMS, "
          "phase RMS")
    per_seed = []
    for seed in seeds:
        per_seed.append(target_rows(design, model, seed))
        print(seed_line(seed, per_seed[-1]))
    print(f"over {len(seeds)} seeds, mean (worst) against the mean Cramer-Rao bound; targets: delay RMS 2 us, mean "
          f"error 1 us, ratio 1 dB, phase 10 deg (0.5 and 2.0), found 48 (0.3), at most 1 (no sky wave):")
    print(summarize(per_seed))
    for amp in (0.5, 2.0):
        print(f"without noise, amplitude {amp:g} at 25 to 100 us, {noise_free(design, amp)}")

    tally, reports = cycle_scene(design, model, args.seed + 100, sets=args.sets)
    found = [r for r, _, _ in reports if r["found"]]
    errs = np.array([r["delay"] - d for r, d, _ in reports if r["found"]])
    print(f"cycle scene, 0 dB, sky wave 0.5 at 10 to 65 us, one 256-group sky period on the starting cycle: "
          f"found {len(found)} of {len(reports)}, sky delay RMS {np.sqrt(np.mean(errs ** 2)):.2f} us")
    for name, label in (("cold", "cold, set 0 (column at 45 us)"),
                        ("soft", "sky set, two-wave envelope with a held sky column (recommended)"),
                        ("envelope", "sky set, two-wave envelope alone"),
                        ("column", "sky set, column at the reported delay"),
                        ("known", "recommended set from the true sky wave (reference)"),
                        ("known envelope", "two-wave envelope alone from the true sky wave (reference)"),
                        ("known column", "column at the true delay (reference)")):
        per = tally[name]
        right = np.mean([r for r, _ in per])
        rms = np.mean([e for _, e in per])
        text = f"  {label}: {right:.1f} of 50 on the right cycle, ECD RMS {rms:.2f} us"
        if len(per) > 1:
            text += f" (mean of {len(per)} sets; {sum(r >= 49 for r, _ in per)} reach 49)"
        print(text)

if __name__ == "__main__":
    main()

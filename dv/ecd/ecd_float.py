#!/usr/bin/env python3
"""ECD estimator in floating point on modelled delay points at low SNR with a sky wave.

Not the requirement's measurement: that is the top-level cycle-identification test.
"""
import argparse

import numpy as np

ENV_PEAK = 65.0
POINTS = 16
T_POINT = 4.0 * (np.arange(POINTS) - 8)


def envelope(x):
    x = np.asarray(x, float)
    r = x / ENV_PEAK
    return np.where((x > 0) & (x < 500), r * r * np.exp(2 - 2 * r), 0.0)


def front_end():
    # CIC (1 + z^-1 + z^-2 + z^-3)^4 and the 27-tap FIR at 250 kHz, unit DC gain
    cic = [1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1]
    half = [15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566]
    fir = [half[j] if j < 14 else half[26 - j] for j in range(27)]
    out = np.zeros(13 + 4 * 26)
    for j in range(27):
        out[4 * j:4 * j + 13] += fir[j] * np.array(cic, float)
    return out / out.sum()


FE = front_end()
FE_HALF = len(FE) // 2


def filtered_envelope(x):
    x = np.asarray(x, float)
    return sum(FE[i] * envelope(x - (i - FE_HALF)) for i in range(len(FE)))


class Model:
    """Template, correlation shape and point-noise covariance of one slot."""

    def __init__(self, taps=64):
        raw = filtered_envelope(4.0 * np.arange(taps))
        self.h = np.round(raw * 32000 / np.abs(raw).max())
        self.taps = taps
        # correlation of each point with raw complex samples at 1 MSPS
        first = -400
        gains = np.zeros((POINTS, 900))
        for j, t in enumerate(T_POINT):
            for i in range(taps):
                idx = int(t) + 4 * i - (np.arange(len(FE)) - FE_HALF) - first
                np.add.at(gains[j], idx, self.h[i] * FE)
        self.gram = gains @ gains.T

        # correlation shape on a fine grid, so that trials interpolate instead of summing
        self.grid = np.arange(-120.0, 120.0, 0.05)
        self.table = self.exact_shape(self.grid)

    def exact_shape(self, t):
        t = np.asarray(t, float)[..., None]
        return (self.h * filtered_envelope(4.0 * np.arange(self.taps) + t)).sum(-1)

    def shape(self, t):
        return np.interp(t, self.grid, self.table)

    def weights(self, first, last, sky=(), ridge=None):
        """Fit weights of the ECD section; ridge None is the plain fit, otherwise the fit
        weighted by the inverse of (noise covariance + ridge * identity), covariance scaled
        to a unit mean diagonal. The ridge keeps the weights exact enough for 16 bits."""
        pts = np.arange(first, last + 1)
        s = self.exact_shape(T_POINT)
        d = (self.exact_shape(T_POINT + 0.01) - self.exact_shape(T_POINT - 0.01)) / 0.02
        cols = [s[pts], -d[pts]] + [self.exact_shape(T_POINT - delay)[pts] for delay in sky]
        m = np.stack(cols, 1)
        if ridge is None:
            cinv = np.eye(len(pts))
        else:
            cov = self.gram[np.ix_(pts, pts)]
            cov = cov * len(pts) / np.trace(cov)
            cinv = np.linalg.inv(cov + ridge * np.eye(len(pts)))
        fit = np.linalg.solve(m.T @ cinv @ m, m.T @ cinv)
        top = max(np.abs(fit[0]).max(), np.abs(fit[1]).max() / 64)
        k0 = 2.0 ** np.floor(np.log2(32767 / top))
        w0 = np.zeros(POINTS)
        w1 = np.zeros(POINTS)
        w0[pts] = np.round(k0 * fit[0])
        w1[pts] = np.round(k0 * fit[1] / 64)
        return w0, w1, k0


def fit_many(y, w0, w1, passes=2):
    """Fit of the ECD section on rows of projected points; NaN where it does not count."""
    a = y @ w0
    b = y @ w1
    with np.errstate(divide="ignore", invalid="ignore"):
        t1 = np.where(a > 0, 64 * b / a, 0.0)
    shift = np.where(a > 0, np.clip(np.floor(t1 / 4 + 0.5), -3, 3), 0).astype(int)
    over = (a > 0) & (np.abs(t1) >= 16)
    shift = np.where(over, np.where(b >= 0, 3, -3), shift)
    if passes == 1:
        shift = np.zeros_like(shift)
    idx = np.clip(np.arange(POINTS)[None, :] + shift[:, None], 0, POINTS - 1)
    moved = np.take_along_axis(y, idx, 1)
    a = moved @ w0
    b = moved @ w1
    with np.errstate(divide="ignore", invalid="ignore"):
        t2 = 64 * b / a
    ok = (a > 0) & (np.abs(t2) < 16)
    return np.where(ok, 4 * shift + t2, np.nan)


def align(y, u, last):
    """Points moved onto the tracking point by u delay points; point 15 extrapolated, or held
    where it stood (last "held")."""
    x = y.copy()
    x[:, :15] = y[:, :15] + (y[:, 1:] - y[:, :15]) * u
    if last == "extrapolated":
        x[:, 15] = y[:, 15] + (y[:, 15] - y[:, 14]) * u[:, 0]
    return x


def run(model, w0, w1, passes, k, hyst_us, trials, groups, seed, snr_db, sky_delay, sky_amp,
        sub=None):
    """Returns the number of trials on the right cycle after `groups` groups and the ECD RMS.
    With sub None the tracking point lies on point 8; otherwise each trial draws its offset u
    after point 8 and its points are aligned with the rule `sub` names."""
    rng = np.random.default_rng(seed)
    amp = 2400.0  # both loops combined at 45 degrees: 0 dB per pulse in each loop
    sigma = 6000.0 * 10 ** (-snr_db / 20)
    pulses = 8
    chol = np.linalg.cholesky(self_cov(model, sigma, pulses))
    gain = pulses * amp / 2
    cycle0 = rng.integers(-1, 2, trials)
    psi = rng.uniform(0, 2 * np.pi, trials)
    # no delay given: each trial draws its own across the leading edge, as the top-level test does
    if sky_delay is None:
        delay = rng.uniform(10.0, 65.0, trials)[:, None]
    else:
        delay = np.full((trials, 1), float(sky_delay))
    u = np.zeros((trials, 1)) if sub is None else rng.uniform(0.0, 1.0, (trials, 1))

    def clean(tau):
        phase = np.exp(-2j * np.pi * tau / 10)[:, None]
        where = T_POINT[None, :] - 4 * u - tau[:, None]
        ground = model.shape(where)
        skyw = sky_amp * model.shape(where - delay)
        skyw = skyw * np.exp(1j * psi[:, None] - 2j * np.pi * delay / 10)
        return gain * phase * (ground + skyw)

    def track(pts):
        return pts[:, 8] + (pts[:, 9] - pts[:, 8]) * u[:, 0]

    # the carrier loop settles where the noise-free phase at the tracking point is 0
    tau = 10.0 * cycle0
    for _ in range(20):
        tau = tau + 10 / (2 * np.pi) * np.angle(track(clean(tau)))
    bias = tau - 10.0 * cycle0
    filt = np.zeros(trials)
    count = np.zeros(trials, int)
    for _ in range(groups):
        noise = rng.standard_normal((trials, POINTS)) + 1j * rng.standard_normal((trials, POINTS))
        pts = clean(tau) + noise @ chol.T
        theta = np.angle(track(pts))
        carrier = -10 / (2 * np.pi) * theta
        y = np.real(pts * np.exp(-1j * theta)[:, None])
        if sub is not None:
            y = align(y, u, sub)
        meas = np.clip(fit_many(y, w0, w1, passes) - carrier, -32.768, 32.768)
        counts = ~np.isnan(meas)
        gexp = np.minimum(k, np.floor(np.log2(count + 1)).astype(int))
        new = np.where(count == 0, meas, filt + (meas - filt) / 2.0 ** gexp)
        filt = np.where(counts, new, filt)
        count = count + counts
        decide = counts & (count >= 2 ** k) & (np.abs(filt) > 5 + hyst_us)
        step = np.where(decide, np.floor((filt + 5) / 10), 0)
        filt = filt - 10 * step
        tau = tau - 10 * step
    right = np.abs(tau - bias) < 5
    return int(right.sum()), float(np.sqrt(np.mean(filt ** 2)))


def reading_span(model, w0, w1, sky_delay, sky_amp):
    """Noise-free reading of a slot on the right cycle, sky-wave phase 0 to 355 degrees."""
    psi = np.radians(np.arange(0, 360, 5.0))

    def clean(tau):
        ground = model.shape(T_POINT[None, :] - tau[:, None])
        skyw = sky_amp * model.shape(T_POINT[None, :] - tau[:, None] - sky_delay)
        skyw = skyw * np.exp(1j * psi - 2j * np.pi * sky_delay / 10)[:, None]
        return np.exp(-2j * np.pi * tau / 10)[:, None] * (ground + skyw)

    tau = np.zeros(len(psi))
    for _ in range(20):
        tau = tau + 10 / (2 * np.pi) * np.angle(clean(tau)[:, 8])
    pts = clean(tau)
    theta = np.angle(pts[:, 8])
    y = np.real(pts * np.exp(-1j * theta)[:, None])
    reading = fit_many(y, w0, w1) + 10 / (2 * np.pi) * theta
    return reading.min(), reading.max()


def self_cov(model, sigma, pulses):
    # each component of the mixed-down noise has variance sigma^2 / 2 per sample
    return pulses * sigma ** 2 / 2 * model.gram


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=50)
    parser.add_argument("--groups", type=int, default=48)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=0.0)
    parser.add_argument("--seeds", type=int, default=1, help="repeat with this many seeds")
    parser.add_argument("--k", type=int, default=4, help="filter exponent K")
    parser.add_argument("--hyst", type=float, default=0.75, help="hysteresis, us")
    parser.add_argument("--sky", type=float, nargs="+", default=[37.5], help="sky-wave delays, samples")
    parser.add_argument("--draw", action="store_true",
                        help="each trial draws its sky-wave delay from 10 to 65 samples instead")
    parser.add_argument("--sky-amp", type=float, default=0.5, help="sky-wave amplitude, relative")
    parser.add_argument("--sweep", action="store_true", help="compare weights, filters and hysteresis")
    parser.add_argument("--sub", choices=["extrapolated", "held"],
                        help="each trial draws the tracking point's offset after point 8, and point 15 "
                        "is extrapolated (the unit's rule) or held where it stood")
    args = parser.parse_args()
    model = Model()

    configs = {
        "plain fit points 0-8": (0, 8, (), None),
        "plain fit points 3-12": (3, 12, (), None),
        "plain 3-12, sky column 37.5": (3, 12, (37.5,), None),
        "weighted 3-12, sky column 37.5": (3, 12, (37.5,), 1e-4),
        "weighted 3-12, sky column 45": (3, 12, (45.0,), 1e-4),
        "weighted 3-12, sky columns 30 and 50": (3, 12, (30.0, 50.0), 1e-4),
    }
    chosen = "weighted 3-12, sky column 45"
    w0, w1, k0 = model.weights(*configs[chosen])
    print(f"recommended weights ({chosen}), K0 = 2^{int(np.log2(k0))}")
    print("  W0:", " ".join(str(int(v)) for v in w0))
    print("  W1:", " ".join(str(int(v)) for v in w1))
    sigma = 6000.0 * 10 ** (-args.snr / 20)
    cov = self_cov(model, sigma, 8)
    for name, cfg in configs.items():
        ww0, ww1, _ = model.weights(*cfg)
        scale = 64 / (ww0 @ (8 * 1200.0 * model.shape(T_POINT)))
        noise = np.sqrt(ww1 @ cov @ ww1) * scale / 4
        reads = []
        for passes in (1, 2):
            x = 8 * 1200.0 * model.shape(T_POINT[None, :] - np.array([-15, -10, -5, 0, 5, 10, 15.0])[:, None])
            reads.append(" ".join(f"{v:+6.1f}" for v in fit_many(x, ww0, ww1, passes)))
        sky = []
        for delay in (10.0, 20.0, 30.0, 37.5, 45.0, 55.0, 65.0):
            x = 8 * 1200.0 * (model.shape(T_POINT)[None, :] + np.array([[0.5], [-0.5]]) * model.shape(T_POINT - delay)[None, :])
            sky.append("{:.0f}: {:+.1f} {:+.1f}".format(delay, *fit_many(x, ww0, ww1)))
        print(f"{name}: noise {noise:.2f} samples RMS per 16 groups")
        print(f"  delays -15 -10 -5 0 5 10 15 read, one pass: {reads[0]}")
        print(f"                                   two passes: {reads[1]}")
        print(f"  in-phase sky wave +-0.5 at {', '.join(sky)}")

    # the fit weighted by the exact inverse covariance, before rounding to 16 bits
    pts = np.arange(3, 13)
    shape = model.exact_shape(T_POINT)
    slope = (model.exact_shape(T_POINT + 0.01) - model.exact_shape(T_POINT - 0.01)) / 0.02
    m = np.stack([shape[pts], -slope[pts], model.exact_shape(T_POINT - 45.0)[pts]], 1)
    cinv = np.linalg.inv(cov[np.ix_(pts, pts)])
    exact = np.linalg.solve(m.T @ cinv @ m, m.T @ cinv)[1]
    noise = np.sqrt(exact @ cov[np.ix_(pts, pts)] @ exact) / (8 * 1200.0) / 4
    print(f"exact weighted fit 3-12, sky column 45, unrounded: noise {noise:.2f} samples RMS per 16 groups")

    for sky_delay in args.sky:
        low, high = reading_span(model, w0, w1, sky_delay, args.sky_amp)
        print(f"noise free, sky wave {sky_delay} samples at {args.sky_amp}, every phase: a slot on the "
              f"right cycle reads {low:+.2f} to {high:+.2f} samples")

    runs = []
    if args.sweep:
        for name, cfg in configs.items():
            ww0, ww1, _ = model.weights(*cfg)
            for passes in (1, 2):
                for k in (4, 5):
                    for hyst in (0.0, 0.5, 1.0, 2.0):
                        runs.append((name, ww0, ww1, passes, k, hyst))
    else:
        runs.append((chosen, w0, w1, 2, args.k, args.hyst))
        plain = configs["plain fit points 0-8"]
        bw0, bw1, _ = model.weights(*plain)
        runs.append(("plain fit points 0-8", bw0, bw1, 1, 4, 1.0))
    for sky_delay in ([None] if args.draw else args.sky):
        where = "10 to 65" if sky_delay is None else f"{sky_delay}"
        track = "" if args.sub is None else f", tracking point 0 to 4 samples after point 8, point 15 {args.sub}"
        print(f"{args.trials} trials, {args.groups} groups of 8 pulses, {args.snr:+.1f} dB per pulse, "
              f"sky wave {where} samples at {args.sky_amp}, random phase, start -1, 0 or +1 cycle{track}")
        for run_args in runs:
            report(model, args, run_args, sky_delay)


def report(model, args, run_args, sky_delay):
    name, ww0, ww1, passes, k, hyst = run_args
    seeds = range(args.seed, args.seed + args.seeds)
    results = [run(model, ww0, ww1, passes, k, hyst, args.trials, args.groups, seed, args.snr,
                   sky_delay, args.sky_amp, args.sub) for seed in seeds]
    first = results[0]
    text = (f"  {name:36s} passes {passes} K {k} HYST {hyst:.2f} us: seed {args.seed}: "
            f"{first[0]:2d} of {args.trials} right cycle, ECD RMS {first[1]:.2f} us")
    if args.seeds > 1:
        good = sum(r[0] * 50 >= 49 * args.trials for r in results)
        wrong = np.mean([args.trials - r[0] for r in results])
        rms = np.mean([r[1] for r in results])
        print("    per seed:", " ".join(f"{r[0]}/{r[1]:.2f}" for r in results))
        text += (f"; {args.seeds} seeds: {good} meet 49 of 50, mean wrong {wrong:.2f}, "
                 f"mean RMS {rms:.2f} us")
    print(text)


if __name__ == "__main__":
    main()

from dataclasses import dataclass

import numpy as np

from .channel import KIND_DATA, KIND_PILOT, KIND_UW, ROLL_OFF, nco_freq, rrc

CIC_STAGES = 4
MF_TAPS = 32
SEGMENT = 16
LLR_MAX = 31
LLR_SCALE = 4.0


def cic_response(f, r):
    """Gain of the CIC at f cycles per output sample, 1 at DC."""
    f = np.asarray(f, dtype=np.float64)
    num = np.sin(np.pi * f)
    den = r * np.sin(np.pi * f / r)
    out = np.ones_like(f)
    nz = np.abs(den) > 1e-12
    out[nz] = num[nz] / den[nz]
    return out ** CIC_STAGES


def mf_taps(beta=ROLL_OFF, r=None):
    """32 taps at 4 samples per symbol, unit energy.

    With r the CIC droop of that decimation is folded in: the taps are the
    least-squares fit of RRC / CIC over the pass band and its edge.
    """
    t = (np.arange(MF_TAPS) - (MF_TAPS - 1) / 2) / 4
    taps = rrc(t, beta)
    if r is not None:
        f = np.linspace(0, (1 + beta) / 8, 257)
        want = np.sqrt(np.clip(_rc_spectrum(4 * f, beta), 0, None)) / cic_response(f, r)
        basis = 2 * np.cos(2 * np.pi * f[:, None] * (np.arange(MF_TAPS // 2)[None, :] + 0.5))
        half, *_ = np.linalg.lstsq(basis, want * np.abs(basis @ taps[MF_TAPS // 2:]).max()
                                   / want.max(), rcond=None)
        taps = np.concatenate([half[::-1], half])
    return taps / np.sqrt(np.sum(taps ** 2))


def _rc_spectrum(f, beta):
    f = np.abs(f)
    lo = (1 - beta) / 2
    hi = (1 + beta) / 2
    return np.where(f <= lo, 1.0,
                    np.where(f >= hi, 0.0,
                             0.5 * (1 + np.cos(np.pi / beta * (f - lo)))))


def stream_origin(r):
    """Input sample at the centre of channel stream sample 0 (2 per symbol)."""
    return (MF_TAPS - 1) / 2 * r - r + 1.0


def channelize(x, nco, r, taps=None):
    """NCO, 4-stage CIC by r, normalization and matched filter, 2 samples per symbol.

    x is (..., N) at Fs. Stream sample p is centred on input sample
    stream_origin(r) + 2 r p.
    """
    x = np.asarray(x)
    n = np.arange(x.shape[-1])
    v = x * np.exp(-2j * np.pi * nco_freq(nco) * n)
    for _ in range(CIC_STAGES):
        s = np.cumsum(v, axis=-1)
        v = s.copy()
        v[..., r:] -= s[..., :-r]
    u = v[..., r - 1::r] / float(r) ** CIC_STAGES
    if taps is None:
        taps = mf_taps()
    count = (u.shape[-1] - MF_TAPS + 1 + 1) // 2
    y = np.zeros(u.shape[:-1] + (count,), dtype=np.complex128)
    for i, c in enumerate(taps):
        start = MF_TAPS - 1 - i
        y += c * u[..., start:start + 2 * count - 1:2]
    return y


def threshold_register(rho):
    """Threshold in the units of the sign-only UW metric, for a normalized rho."""
    return 2 * SEGMENT * rho


@dataclass
class Acquisition:
    detected: np.ndarray
    candidate: np.ndarray
    start: np.ndarray
    metric: np.ndarray
    power: np.ndarray
    rho: np.ndarray
    freq: np.ndarray
    phase: np.ndarray
    amp: np.ndarray
    noise: np.ndarray
    gain: np.ndarray
    best_rho: np.ndarray


def acquire(y, nominal, uw, window, threshold):
    """UW search around integer stream positions nominal (B,), window W symbols.

    threshold is the normalized statistic rho: a candidate is detected when
    sum |S_g|^2 >= rho * SEGMENT * P, with unit-modulus UW symbols, which is
    Beta(G, L - G) in white noise. start is in stream samples, freq in radians
    per symbol and phase at the UW centre.
    """
    y = np.atleast_2d(y)
    nominal = np.atleast_1d(np.asarray(nominal, dtype=np.int64))
    length = len(uw)
    groups = length // SEGMENT
    offsets = np.arange(-2 * window - 1, 2 * window + 2)
    cand = nominal[:, None] + offsets[None, :]
    index = cand[:, :, None] + 2 * np.arange(length)[None, None, :]
    rows = np.arange(y.shape[0])[:, None, None]
    s = y[rows, index]
    seg = (s * np.conj(uw)[None, None, :]).reshape(s.shape[0], len(offsets), groups, SEGMENT).sum(-1)
    metric = np.sum(np.abs(seg) ** 2, axis=-1)
    power = np.sum(np.abs(s) ** 2, axis=-1)
    inner = metric[:, 1:-1]
    hit = inner >= threshold * SEGMENT * power[:, 1:-1]
    detected = hit.any(axis=1)
    masked = np.where(hit, inner, -1.0)
    best = np.argmax(masked, axis=1) + 1
    b = np.arange(y.shape[0])
    m0 = metric[b, best]
    mm = metric[b, best - 1]
    mp = metric[b, best + 1]
    den = mm - 2 * m0 + mp
    frac = np.where(den < 0, 0.5 * (mm - mp) / np.where(den < 0, den, -1.0), 0.0)
    frac = np.clip(frac, -0.5, 0.5)
    sg = seg[b, best]
    prod = np.sum(sg[:, 1:] * np.conj(sg[:, :-1]), axis=1)
    freq = np.angle(prod) / SEGMENT if groups > 1 else np.zeros(len(b))
    centre = SEGMENT * np.arange(groups) + (SEGMENT - 1) / 2 - (length - 1) / 2
    coh = np.sum(sg * np.exp(-1j * freq[:, None] * centre[None, :]), axis=1)
    amp = np.abs(coh) / length
    pw = power[b, best] / length
    noise = np.maximum(pw - amp ** 2, 1e-3 * pw)
    rho = metric / (SEGMENT * np.maximum(power, 1e-300))
    return Acquisition(
        detected=detected, candidate=cand[b, best], start=cand[b, best] + frac,
        metric=m0, power=power[b, best], rho=rho[b, best], freq=freq,
        phase=np.angle(coh), amp=amp, noise=noise,
        gain=LLR_SCALE * 2 * np.sqrt(2) * amp / noise,
        best_rho=rho[:, 1:-1].max(axis=1))


def farrow(y, pos):
    """Cubic (Lagrange) interpolation of rows of y at float positions pos (B,)."""
    m = np.floor(pos).astype(np.int64)
    mu = pos - m
    b = np.arange(y.shape[0])
    xm1 = y[b, m - 1]
    x0 = y[b, m]
    x1 = y[b, m + 1]
    x2 = y[b, m + 2]
    v3 = (x2 - xm1) / 6 + (x0 - x1) / 2
    v2 = (xm1 + x1) / 2 - x0
    v1 = x1 - x0 / 2 - xm1 / 3 - x2 / 6
    return ((v3 * mu + v2) * mu + v1) * mu + x0


# loop gains for the Gardner error normalized by the UW power per symbol
TRACK_KP = 4e-3
TRACK_KI = 1e-5


@dataclass
class Track:
    symbols: np.ndarray
    position: np.ndarray
    rate: np.ndarray


def track(y, start, count, power, kp=TRACK_KP, ki=TRACK_KI):
    """Gardner timing recovery from stream position start, count symbols.

    Two interpolants per symbol; the on-time one of each symbol is returned.
    power (B,) normalizes the detector error.
    """
    y = np.atleast_2d(y)
    pos = np.array(start, dtype=np.float64)
    scale = 1.0 / np.asarray(power, dtype=np.float64)
    integ = np.zeros_like(pos)
    z = np.zeros((y.shape[0], count), dtype=np.complex128)
    tau = np.zeros((y.shape[0], count))
    prev = farrow(y, pos)
    z[:, 0] = prev
    tau[:, 0] = pos
    step = 2.0
    for k in range(1, count):
        pos = pos + step
        mid = farrow(y, pos - 1.0)
        cur = farrow(y, pos)
        err = np.real(mid * np.conj(prev - cur)) * scale
        integ = integ + ki * err
        step = 2.0 + kp * err + integ
        z[:, k] = cur
        tau[:, k] = pos
        prev = cur
    return Track(symbols=z, position=tau, rate=integ)


@dataclass
class CarrierFit:
    """Carrier estimator options.

    uw_segment: UW symbols per phase point. weights: 'equal' per point or
    'count' (symbols per point). past: pilot blocks kept behind the current
    one (None keeps all, and the UW counts as block 0). lookahead: blocks
    ahead. order: 1 linear, 2 adds a quadratic term. joint: the first pilot
    block's 2 pi ambiguity is chosen by the smallest fit residual over the UW
    and the look-ahead blocks instead of against the UW prediction alone.
    """
    uw_segment: int = SEGMENT
    weights: str = 'equal'
    past: int | None = None
    lookahead: int = 3
    order: int = 1
    joint: bool = True


def _wrap(a):
    return (a + np.pi) % (2 * np.pi) - np.pi


def _fit_matrix(t, w, order, tref):
    x = np.vander(t - tref, order + 1, increasing=True)
    xw = x * w[:, None]
    return np.linalg.solve(x.T @ xw, xw.T)


def _fit(phi, t, w, sel, order):
    tref = np.sum(w[sel] * t[sel]) / np.sum(w[sel])
    h = _fit_matrix(t[sel], w[sel], min(order, max(0, len(t[sel]) - 1)), tref)
    return phi[:, sel] @ h.T, tref


def _eval(coef, tref, t):
    t = np.atleast_1d(t) - tref
    out = np.zeros((coef.shape[0], len(t)))
    for d in range(coef.shape[1]):
        out += coef[:, d:d + 1] * t[None, :] ** d
    return out


def carrier_points(z, kinds, known, uw, uw_segment):
    """Phase points: positions (P,), complex sums (B, P), symbols (P,), block (P,).

    block is 0 for UW points and j for pilot block j.
    """
    pos, sums, size, block = [], [], [], []
    ref = np.zeros(len(kinds), dtype=np.complex128)
    isknown = kinds != KIND_DATA
    ref[isknown] = np.conj(uw[known[isknown]])
    corr = z * ref[None, :]
    uw_idx = np.flatnonzero(kinds == KIND_UW)
    for g in range(0, len(uw_idx), uw_segment):
        idx = uw_idx[g:g + uw_segment]
        pos.append(idx.mean())
        sums.append(corr[:, idx].sum(axis=1))
        size.append(len(idx))
        block.append(0)
    pil = np.flatnonzero(kinds == KIND_PILOT)
    if len(pil):
        cuts = np.flatnonzero(np.diff(pil) > 1) + 1
        for j, idx in enumerate(np.split(pil, cuts)):
            pos.append(idx.mean())
            sums.append(corr[:, idx].sum(axis=1))
            size.append(len(idx))
            block.append(j + 1)
    return (np.array(pos), np.stack(sums, axis=1), np.array(size, dtype=np.float64),
            np.array(block))


def carrier_phase(z, kinds, known, uw, freq, fit=CarrierFit()):
    """Fitted carrier phase (B, n) at every symbol position, data symbols set."""
    b_count, n = z.shape
    t, c, size, block = carrier_points(z, kinds, known, uw, fit.uw_segment)
    w = size if fit.weights == 'count' else np.ones_like(size)
    raw = np.angle(c)
    phi = raw.copy()
    n_uw = int(np.sum(block == 0))
    n_blk = int(block.max())
    for i in range(1, n_uw):
        pred = phi[:, i - 1] + freq * (t[i] - t[i - 1])
        phi[:, i] = pred + _wrap(raw[:, i] - pred)

    def unwrap_from(phi, first):
        for i in range(first, len(t)):
            sel = _window(block, block[i] - 1, fit.past)
            sel &= np.arange(len(t)) < i
            coef, tref = _fit(phi, t, w, sel, 1)
            pred = _eval(coef, tref, t[i])[:, 0]
            phi[:, i] = pred + _wrap(raw[:, i] - pred)
        return phi

    if n_blk and fit.joint:
        phi = unwrap_from(phi, n_uw)
        last = min(n_blk, 1 + fit.lookahead)
        sel = block <= last
        best = None
        for shift in (0.0, -2 * np.pi, 2 * np.pi):
            trial = phi.copy()
            trial[:, n_uw] += shift
            trial = unwrap_from(trial, n_uw + 1)
            coef, tref = _fit(trial, t, w, sel, 1)
            res = np.sum(w[sel] * (trial[:, sel] - _eval(coef, tref, t[sel])) ** 2, axis=1)
            if best is None:
                best, best_res = trial, res
            else:
                take = res < best_res
                best[take] = trial[take]
                best_res = np.where(take, res, best_res)
        phi = best
    elif n_blk:
        phi = unwrap_from(phi, n_uw)

    out = np.full((b_count, n), np.nan)
    pilot = kinds == KIND_PILOT
    group = np.cumsum(pilot & ~np.concatenate([[False], pilot[:-1]]))
    for g in range(n_blk + 1):
        idx = np.flatnonzero((group == g) & (kinds == KIND_DATA))
        if not len(idx):
            continue
        sel = _window(block, g, fit.past) & (block <= g + fit.lookahead)
        coef, tref = _fit(phi, t, w, sel, fit.order)
        out[:, idx] = _eval(coef, tref, idx)
    return out


def _window(block, current, past):
    if past is None:
        return np.ones(len(block), dtype=bool)
    return block >= current - past + 1


def llrs(z, gain):
    """Two LLRs per symbol, b0 from the real part, positive for a zero bit."""
    g = np.asarray(gain)[..., None]
    out = np.stack([np.rint(np.clip(g * z.real, -LLR_MAX, LLR_MAX)),
                    np.rint(np.clip(g * z.imag, -LLR_MAX, LLR_MAX))], axis=-1)
    return out.astype(np.int64)


@dataclass
class BurstResult:
    acq: Acquisition
    track: Track
    phase: np.ndarray
    symbols: np.ndarray
    llr: np.ndarray


def receive(y, nominal, uw, window, threshold, kinds, known, fit=CarrierFit(),
            kp=TRACK_KP, ki=TRACK_KI):
    """One burst per row of the channel stream y (B, N): acquisition to LLRs.

    Rows that miss the UW are still run from the best candidate, so the caller
    decides from acq.detected.
    """
    y = np.atleast_2d(y)
    acq = acquire(y, nominal, uw, window, threshold)
    trk = track(y, acq.start, len(kinds), acq.power / len(uw), kp, ki)
    phase = carrier_phase(trk.symbols, kinds, known, uw, acq.freq, fit)
    data = kinds == KIND_DATA
    sym = trk.symbols[:, data] * np.exp(-1j * phase[:, data])
    return BurstResult(acq=acq, track=trk, phase=phase, symbols=sym,
                       llr=llrs(sym, acq.gain))

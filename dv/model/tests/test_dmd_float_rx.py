import numpy as np
import pytest

from wfec_dmd_model import float_rx
from wfec_dmd_model.channel import (KIND_DATA, Burst, Carrier, burst_layout, generate,
                                    quantize12, uw_symbols)

R = 4
NCO = 0x1C000000
WINDOW = 8


def bursts(seed, count, esn0_db, n_data=256, pilot_len=8, pilot_period=120, uw_len=64,
           freq=0.01, ppm=100.0, signal=True):
    rng = np.random.default_rng(seed)
    sps = 4 * R
    kinds, known = burst_layout(n_data, uw_len, pilot_len, pilot_period)
    t_nom = 40 * sps + 0.3
    n = int(t_nom + (len(kinds) + WINDOW + 30) * sps)
    origin = float_rx.stream_origin(R)
    rows, truths = [], []
    for _ in range(count):
        carriers = []
        if signal:
            carriers.append(Carrier(NCO, R, [Burst(
                start=t_nom + rng.uniform(-WINDOW, WINDOW) * sps, n_data=n_data,
                esn0_db=esn0_db, uw_len=uw_len, pilot_len=pilot_len,
                pilot_period=pilot_period, phase=rng.uniform(0, 2 * np.pi),
                freq=rng.uniform(-freq, freq), ppm=rng.uniform(-ppm, ppm))]))
        x, truth = generate(carriers, n, rng)
        rows.append(float_rx.channelize(x, NCO, R))
        if signal:
            truths.append(truth[0][0])
    nominal = np.full(count, int(np.floor((t_nom - origin) / (2 * R) + 0.5)))
    return np.stack(rows), nominal, truths, kinds, known, origin


def test_channelizer_dc_gain_and_droop_taps():
    n = np.arange(4000)
    f = 0x1C000000 / 2 ** 32
    y = float_rx.channelize(np.exp(2j * np.pi * f * n), NCO, R)
    assert np.allclose(y[10:], np.sum(float_rx.mf_taps()), rtol=1e-9)
    flat = float_rx.mf_taps(r=R)
    assert len(flat) == 32 and np.sum(flat ** 2) == pytest.approx(1.0)
    assert np.allclose(flat, flat[::-1])
    # the droop taps lift the band edge against the plain RRC
    edge = np.exp(-2j * np.pi * 0.5 / 4 * np.arange(32))
    plain = float_rx.mf_taps()
    assert abs(flat @ edge) / np.sum(flat) > abs(plain @ edge) / np.sum(plain)


def test_high_snr_burst_end_to_end():
    y, nominal, truths, kinds, known, origin = bursts(1, 8, 25.0)
    uw = uw_symbols(0, 64)
    res = float_rx.receive(y, nominal, uw, WINDOW, 0.2, kinds, known)
    acq = res.acq
    assert acq.detected.all()
    start = np.array([(t['start'] - origin) / (2 * R) for t in truths])
    assert np.max(np.abs(acq.start - start)) < 0.25
    freq = np.array([2 * np.pi * t['freq'] for t in truths])
    assert np.max(np.abs(acq.freq - freq)) < 2e-3
    centre = np.array([t['carrier_phase'][:64].mean() for t in truths])
    assert np.max(np.abs(float_rx.wrap_phase(acq.phase - centre))) < 0.05
    times = np.stack([(t['times'] - origin) / (2 * R) for t in truths])
    assert np.max(np.abs(res.track.position[:, 100:] - times[:, 100:])) < 0.1
    data = kinds == KIND_DATA
    truth_phase = np.stack([t['carrier_phase'] for t in truths])
    err = float_rx.wrap_phase(res.phase[:, data] - truth_phase[:, data])
    assert np.max(np.abs(err)) < 0.05
    bits = np.stack([t['bits'] for t in truths])
    # b0 from the real part, positive for a zero bit, saturated at 31
    assert ((res.llr < 0) == (bits == 1)).all()
    assert np.abs(res.llr).max() == 31
    assert np.mean(np.abs(res.llr) == 31) > 0.9


def test_llr_gain_matches_truth():
    y, nominal, truths, kinds, known, origin = bursts(2, 40, 3.0, n_data=64)
    acq = float_rx.acquire(y, nominal, uw_symbols(0, 64), WINDOW, 0.2)
    assert acq.detected.all()
    esn0 = 10 ** 0.3
    # split the measured power by the true Es/N0
    power = acq.power / 64
    amp = np.sqrt(power * esn0 / (1 + esn0))
    noise = power / (1 + esn0)
    ideal = float_rx.LLR_SCALE * 2 * np.sqrt(2) * amp / noise
    assert np.median(acq.gain / ideal) == pytest.approx(1.0, abs=0.2)
    assert np.median(acq.amp ** 2 / acq.noise) == pytest.approx(esn0, rel=0.3)


def test_llrs_round_and_saturate():
    z = np.array([[0.5 + 0.26j, -2.0 - 0.01j]])
    llr = float_rx.llrs(z, np.array([20.0]))
    assert (llr == np.array([[[10, 5], [-31, 0]]])).all()


def test_noise_statistic_is_beta():
    y, nominal, _, _, _, _ = bursts(3, 60, 0.0, signal=False)
    acq = float_rx.acquire(y, nominal, uw_symbols(1, 64), WINDOW, 0.2)
    length = 64
    index = nominal[:, None] + np.arange(-2 * WINDOW, 2 * WINDOW + 1, 4)[None, :]
    rows = np.arange(len(y))[:, None, None]
    s = y[rows, index[:, :, None] + 2 * np.arange(length)[None, None, :]]
    seg = (s * np.conj(uw_symbols(1, 64))).reshape(len(y), -1, 4, 16).sum(-1)
    rho = np.sum(np.abs(seg) ** 2, -1) / (16 * np.sum(np.abs(s) ** 2, -1))
    assert rho.mean() == pytest.approx(4 / 64, rel=0.1)
    assert rho.var() == pytest.approx(4 * 60 / (64 ** 2 * 65), rel=0.3)
    assert acq.detected.sum() == 0


def test_tracker_follows_clock_offset():
    y, nominal, truths, kinds, known, origin = bursts(4, 8, 10.0, n_data=1500, pilot_len=0)
    acq = float_rx.acquire(y, nominal, uw_symbols(0, 64), WINDOW, 0.2)
    trk = float_rx.track(y, acq.start, len(kinds), acq.power / 64)
    times = np.stack([(t['times'] - origin) / (2 * R) for t in truths])
    assert np.sqrt(np.mean((trk.position - times) ** 2)) < 0.06
    rate = np.array([2 / (1 + t['ppm'] * 1e-6) - 2 for t in truths])
    assert np.sqrt(np.mean((trk.rate - rate) ** 2)) < 1e-4


def synthetic(slope_error):
    """Noiseless stored symbols whose UW points are tilted by slope_error per symbol."""
    kinds, known = burst_layout(600, 64, 8, 120)
    uw = uw_symbols(2, 64)
    ref = np.zeros(len(kinds), dtype=np.complex128)
    ref[kinds != KIND_DATA] = uw[known[kinds != KIND_DATA]]
    n = np.arange(len(kinds))
    omega = 0.05
    phase = 0.3 + omega * n
    tilt = np.where(kinds == 0, slope_error * (n - 31.5), 0.0)
    z = (np.where(kinds == KIND_DATA, 1.0, ref) * np.exp(1j * (phase + tilt)))[None, :]
    return z, kinds, known, uw, phase, omega


@pytest.mark.parametrize('joint', [False, True])
def test_joint_first_block_unwrap(joint):
    # the UW slope is off by more than half of 2 pi / 128: the sequential rule
    # takes the wrong branch at the first pilot block, the joint test does not
    z, kinds, known, uw, phase, omega = synthetic(0.03)
    fit = float_rx.CarrierFit(joint=joint)
    est = float_rx.carrier_phase(z, kinds, known, uw, np.array([omega + 0.03]), fit)
    data = kinds == KIND_DATA
    err = np.abs(float_rx.wrap_phase(est[0, data] - phase[data]))
    if joint:
        assert np.mean(err > np.pi / 4) < 0.02
    else:
        assert np.mean(err > np.pi / 4) > 0.5


def test_carrier_fit_exact_without_noise():
    z, kinds, known, uw, phase, omega = synthetic(0.0)
    for fit in (float_rx.CarrierFit(), float_rx.CarrierFit(weights='count', past=4),
                float_rx.CarrierFit(order=2), float_rx.CarrierFit(uw_segment=64)):
        est = float_rx.carrier_phase(z, kinds, known, uw, np.array([omega]), fit)
        data = kinds == KIND_DATA
        assert np.allclose(float_rx.wrap_phase(est[0, data] - phase[data]), 0, atol=1e-9)
        assert np.isnan(est[0, ~data]).all()


def test_neighbours_and_sample_port():
    # neighbours 10 dB stronger at 1.4 Rs, then the 12-bit port: the wanted
    # carrier's symbol SNR stays near its Es/N0
    rng = np.random.default_rng(8)
    sps = 4 * R
    kinds, known = burst_layout(256, 64, 8, 120)
    spacing = int(round(1.4 / sps * 2 ** 32))
    start = 40 * sps + 0.3
    n = int(start + (len(kinds) + 40) * sps)
    origin = float_rx.stream_origin(R)
    nominal = np.array([int(np.floor((start - origin) / (2 * R) + 0.5))])
    uw = uw_symbols(0, 64)
    seen = []
    for neighbours in (False, True):
        carriers = [Carrier(NCO, R, [Burst(start=start, n_data=256, esn0_db=12.0, pilot_len=8,
                                           pilot_period=120, freq=0.004, phase=1.0)])]
        if neighbours:
            for side in (-1, 1):
                carriers.append(Carrier(NCO + side * spacing, R, [Burst(
                    start=start - 37.0 * side, n_data=300, esn0_db=22.0, uw_index=side + 1)]))
        x, truth = generate(carriers, n, rng)
        i, q = quantize12(x, 12.0)
        y = float_rx.channelize(i + 1j * q, NCO, R)
        res = float_rx.receive(y, nominal, uw, WINDOW, 0.25, kinds, known)
        assert res.acq.detected.all()
        assert ((res.llr < 0) == (truth[0][0]['bits'] == 1)).all()
        sent = truth[0][0]['symbols'][kinds == KIND_DATA]
        z = res.symbols[0] * np.conj(sent)
        seen.append(10 * np.log10(np.abs(z.mean()) ** 2 / z.var()))
    assert seen[0] > 11.0
    assert seen[1] > seen[0] - 0.3

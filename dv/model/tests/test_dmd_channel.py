import numpy as np
import pytest

from wfec_dmd_model.channel import (KIND_DATA, KIND_PILOT, KIND_UW, Burst, Carrier,
                                    burst_layout, generate, nco_freq, qpsk, quantize12,
                                    rrc, truth_in_symbols, uw_symbols, uw_table)


def test_qpsk_gray_map():
    bits = np.array([[0, 0], [1, 0], [0, 1], [1, 1]])
    want = np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j]) / np.sqrt(2)
    assert np.allclose(qpsk(bits), want)


def test_uw_table_is_fixed_and_nested():
    assert (uw_table() == uw_table()).all()
    assert uw_table().shape == (4, 64, 2)
    assert not (uw_table(1) == uw_table(2)).all()
    for index in range(4):
        long = uw_symbols(index, 64)
        for length in (32, 48):
            assert np.allclose(uw_symbols(index, length), long[:length])


def test_layout_of_the_target_burst():
    kinds, known = burst_layout(2487, 64, 8, 120)
    assert len(kinds) == 64 + 2487 + 20 * 8
    assert (kinds[:64] == KIND_UW).all()
    assert np.sum(kinds == KIND_DATA) == 2487
    starts = np.flatnonzero(np.diff((kinds == KIND_PILOT).astype(int)) == 1) + 1
    assert len(starts) == 20
    assert (starts == 64 + 120 + 128 * np.arange(20)).all()
    for s in starts:
        assert (known[s:s + 8] == np.arange(8)).all()
    assert (known[kinds == KIND_DATA] == -1).all()


def test_layout_ends_without_pilots():
    kinds, _ = burst_layout(240, 32, 4, 120)
    assert np.sum(kinds == KIND_PILOT) == 4
    assert kinds[-1] == KIND_DATA
    kinds, _ = burst_layout(100, 48)
    assert len(kinds) == 148


def test_rrc_energy_and_nyquist():
    sps = 16
    t = np.arange(-4 * sps, 4 * sps + 1) / sps
    p = rrc(t) / np.sqrt(sps)
    assert np.sum(p ** 2) == pytest.approx(1.0, abs=2e-3)
    rc = np.convolve(p, p)
    centre = len(rc) // 2
    assert rc[centre] == pytest.approx(1.0, abs=2e-3)
    for k in range(1, 4):
        assert abs(rc[centre + k * sps]) < 0.01
    # the removable points of the formula
    assert np.isfinite(rrc(np.array([0.0, 1.0, -1.0]))).all()


def test_esn0_and_noise_level():
    rng = np.random.default_rng(3)
    burst = Burst(start=200.0, n_data=600, esn0_db=6.0, ppm=50.0)
    n = 200 + 700 * 16
    x, truth = generate([Carrier(0, 4, [burst])], n, rng, n0=2.0, noise=False)
    symbols = len(truth[0][0]['symbols'])
    assert np.sum(np.abs(x) ** 2) / symbols == pytest.approx(2.0 * 10 ** 0.6, rel=0.02)
    noise, _ = generate([], 100000, rng, n0=2.0)
    assert np.mean(np.abs(noise) ** 2) == pytest.approx(2.0, rel=0.02)


def test_generator_is_seeded():
    burst = Burst(start=100.5, n_data=64, esn0_db=0.0, freq=0.004, phase=1.0)
    a, _ = generate([Carrier(0x10000000, 4, [burst])], 3000, np.random.default_rng(9))
    b, _ = generate([Carrier(0x10000000, 4, [burst])], 3000, np.random.default_rng(9))
    assert (a == b).all()


def test_truth_timing_and_phase():
    # noiseless, one carrier at NCO 0: the matched sum at each symbol time has
    # the truth's carrier phase
    rng = np.random.default_rng(4)
    burst = Burst(start=300.25, n_data=64, esn0_db=20.0, freq=0.008, phase=0.7, ppm=-80)
    x, truth = generate([Carrier(0, 8, [burst])], 300 + 140 * 32, rng, noise=False)
    tr = truth[0][0]
    sps = 32
    assert tr['period'] == pytest.approx(sps / (1 - 80e-6))
    for k in (0, 40, 100):
        t = tr['times'][k]
        n = np.arange(int(t) - 4 * sps, int(t) + 4 * sps)
        p = rrc((n - t) / tr['period']) / np.sqrt(sps)
        z = np.sum(x[n] * p) * np.conj(tr['symbols'][k])
        assert np.angle(z * np.exp(-1j * tr['carrier_phase'][k])) == pytest.approx(0, abs=0.05)
    sym = truth_in_symbols(tr, 100.0)
    assert sym['start'] == pytest.approx((300.25 - 100.0) / sps)


def test_nco_word_is_signed():
    assert nco_freq(0x40000000) == 0.25
    assert nco_freq(0xC0000000) == -0.25


def test_quantizer():
    rng = np.random.default_rng(5)
    x = rng.standard_normal(50000) + 1j * rng.standard_normal(50000)
    i, q = quantize12(x, 12.0)
    assert i.min() >= -2048 and i.max() <= 2047
    assert np.sqrt(np.mean(i ** 2.0)) == pytest.approx(2048 * 10 ** (-12 / 20), rel=0.02)
    i, q = quantize12(x, 0.0)
    assert i.min() == -2048 and q.max() == 2047

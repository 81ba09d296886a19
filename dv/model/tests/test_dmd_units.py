import math

import numpy as np

from wfec_dmd_model import acq, car, demap, trk

UW_BITS = np.random.default_rng(11).integers(0, 2, (64, 2))


def uw_samples(length, amplitude, phase, first, total, freq=0.0):
    """Buffer samples with the UW on even offsets from first and zeros between."""
    yi = np.zeros(total, dtype=np.int64)
    yq = np.zeros(total, dtype=np.int64)
    bits = UW_BITS[:length]
    u = (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])
    z = amplitude * u * np.exp(1j * (phase + 2 * np.pi * freq * np.arange(length)))
    yi[first:first + 2 * length:2] = np.rint(z.real)
    yq[first:first + 2 * length:2] = np.rint(z.imag)
    return yi, yq


def test_acq_cordic():
    rng = np.random.default_rng(12)
    for _ in range(300):
        vx, vy = (int(v) for v in rng.integers(-2**30, 2**30, 2))
        angle, x, h = acq.vectoring(vx, vy)
        want = math.atan2(vy, vx) / (2 * math.pi) * 2**16
        assert abs(acq.wrap(angle - round(want), 16)) <= 2
        assert abs(x * 2**h - 1.6467602579 * math.hypot(vx, vy)) <= 2**(h + 2) + 1e-3 * x * 2**h
    for theta in range(-2**15, 2**15, 997):
        cr, ci = acq.rotation(acq.ROTATE_X, -(theta << 4) % 2**20)
        angle = -theta / 2**16 * 2 * math.pi
        assert abs(cr - 2**14 * math.cos(angle)) <= 8
        assert abs(ci - 2**14 * math.sin(angle)) <= 8


def test_acq_finds_uw():
    for length in (32, 48, 64):
        nominal, w = 100, 2
        yi, yq = uw_samples(length, 3000, 0.7, nominal + 3, 400)
        result = acq.acquire(yi, yq, nominal, w, UW_BITS[:length], 0x0800)
        assert result.found == 1 and result.err == 0
        assert result.start == nominal + 3
        assert result.frac == 0 and result.offset == 96
        assert abs(result.phase - 0.7 / (2 * math.pi) * 2**16) <= 8
        assert abs(result.freq) <= 4
        assert abs(result.amp - 3000 * math.sqrt(2)) <= 0.01 * 3000 * math.sqrt(2)
        assert result.esn0 == 65535

        # independent metric and threshold product of the winner
        s = yi + 1j * yq
        u = (1 - 2 * UW_BITS[:length, 0]) + 1j * (1 - 2 * UW_BITS[:length, 1])
        c = s[nominal + 3 + 2 * np.arange(length)] * np.conj(u)
        sums = c.reshape(-1, 16).sum(axis=1)
        tr = (np.rint(sums.real).astype(np.int64) + 32) >> 6
        ti = (np.rint(sums.imag).astype(np.int64) + 32) >> 6
        assert result.metric == int((tr * tr + ti * ti).sum())
        power = int(((yi * yi + yq * yq) >> 8)[nominal + 3 + 2 * np.arange(length)].sum())
        assert result.thr_prod == (0x0800 * power) >> 12


def test_acq_frequency_and_fraction():
    nominal, w = 60, 1
    yi, yq = uw_samples(64, 3000, -2.0, nominal, 300, freq=0.004)
    yi[nominal + 1:nominal + 128:2] = yi[nominal:nominal + 128:2] // 2
    yq[nominal + 1:nominal + 128:2] = yq[nominal:nominal + 128:2] // 2
    result = acq.acquire(yi, yq, nominal, w, UW_BITS, 0x0800)
    assert result.found and result.start == nominal
    assert abs(result.freq - 0.004 * 2**20) <= 0.0002 * 2**20
    assert result.frac > 0
    assert result.offset == result.frac


def test_acq_no_uw():
    rng = np.random.default_rng(13)
    yi = rng.integers(-3000, 3000, 400)
    yq = rng.integers(-3000, 3000, 400)
    result = acq.acquire(yi, yq, 150, 8, UW_BITS, 0xFFFF)
    assert result.found == 0
    tr, ti = acq.candidate_sums(yi, yq, 150 - 17, 8, 1 - 2 * UW_BITS[:, 0],
                                1 - 2 * UW_BITS[:, 1])
    metric = (tr * tr + ti * ti).sum(axis=1)
    assert result.metric == metric[1:34].max()
    assert (result.start, result.amp, result.gain, result.freq) == (0, 0, 0, 0)

    err = np.zeros(400, dtype=np.int64)
    err[[132, 294]] = 1
    assert acq.acquire(yi, yq, 150, 8, UW_BITS, 0xFFFF, err).err == 0
    err[293] = 1
    assert acq.acquire(yi, yq, 150, 8, UW_BITS, 0xFFFF, err).err == 1
    assert acq.words_read(150, 8, 64)[0] == 132 and acq.words_read(150, 8, 64)[-1] == 292


def test_interpolator():
    assert list(trk.C[0]) == [0, 16384, 0, 0]
    assert list(trk.C[32]) == [-1024, 9216, 9216, -1024]
    assert np.all(trk.C.sum(axis=1) == 16384)
    x = np.array([100, -2000, 5000, 7000, -300])
    for j in (0, 13, 63):
        want = sum(int(trk.C[j][i]) * int(x[i]) for i in range(4))
        assert trk.interpolate(x, 1, j) == (want + 2**13) >> 14


def test_tracker_on_grid():
    rng = np.random.default_rng(14)
    yi = np.zeros(400, dtype=np.int64)
    yq = np.zeros(400, dtype=np.int64)
    yi[10:400:2] = rng.choice([-4096, 4096], 195)
    yq[10:400:2] = rng.choice([-4096, 4096], 195)
    result = trk.track(yi, yq, 10, 0, 7, 16, 180)
    assert np.array_equal(result.i, yi[10:370:2]) and np.array_equal(result.q, yq[10:370:2])
    assert result.rate == 0 and list(result.positions[:3]) == [10, 12, 14]

    # a quarter-sample fraction starts at interval 16
    result = trk.track(yi, yq, 10, 8, 40, 40, 3)
    assert result.i[0] == trk.interpolate(yi, 10, 16)
    assert trk.symbol_count(64, 2487, 8, 120) == 64 + 2487 + 8 * 20
    assert trk.symbol_count(32, 100, 0, 0) == 132
    kinds = trk.symbol_kinds(32, 100, 4, 48)
    assert len(kinds) == trk.symbol_count(32, 100, 4, 48)
    assert list(kinds[80:86]) == [2, 2, 2, 2, 1, 1] and kinds[-1] == 1


def test_carrier_cordic_and_layout():
    rng = np.random.default_rng(15)
    for _ in range(300):
        x, y = (int(v) for v in rng.integers(-2**21, 2**21, 2))
        if abs(x) + abs(y) < 2**12:
            continue
        want = math.atan2(y, x) / (2 * math.pi) * 2**16
        assert abs(acq.wrap(car.cordic(x, y) - round(want), 16)) <= 4
    lay = car.layout(64, 2487, 8, 120)
    assert (lay.blocks, lay.spacing, lay.lookahead) == (20, 128, 3)
    assert car.block_start(lay, 1) == 184 and car.block_start(lay, 2) == 312
    assert car.layout(32, 100, 0, 0).blocks == 0
    assert car.layout(32, 1000, 4, 200).lookahead == 1
    assert car.layout(32, 1000, 4, 300).lookahead == 0
    assert car.fit_gains(2) == (32768, 32768)


def rotated_burst(phase, freq, ndata, pl, pp, amplitude=4000):
    kinds = trk.symbol_kinds(64, ndata, pl, pp)
    bits = np.random.default_rng(16).integers(0, 2, (len(kinds), 2))
    bits[:64] = UW_BITS
    pilots = np.flatnonzero(kinds == 2)
    bits[pilots] = np.tile(UW_BITS[:pl], (len(pilots) // max(pl, 1), 1))
    s = (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])
    z = amplitude * s * np.exp(1j * (phase + 2 * np.pi * freq * np.arange(len(s))))
    return np.rint(z.real).astype(np.int64), np.rint(z.imag).astype(np.int64), bits, kinds


def test_carrier_removes_phase_and_frequency():
    for pl, pp in ((0, 0), (8, 120), (4, 300)):
        zi, zq, bits, kinds = rotated_burst(2.5, 0.0011, 700, pl, pp)
        out = car.carrier(zi, zq, UW_BITS, 700, pl, pp)
        data = bits[kinds == 1]
        want = 4000 * ((1 - 2 * data[:, 0]) + 1j * (1 - 2 * data[:, 1]))
        error = np.angle((out.i + 1j * out.q) * np.conj(want))
        assert np.max(np.abs(error)) < 0.05
        assert not out.err.any()
        assert len(out.i) == 700

    zi, zq, bits, kinds = rotated_burst(0.0, 0.0, 200, 8, 64)
    err = np.zeros(len(kinds), dtype=np.int64)
    err[64 + 64 + 2] = 1
    out = car.carrier(zi, zq, UW_BITS, 200, 8, 64, err)
    assert out.err.all()
    err[:] = 0
    err[70] = 1
    out = car.carrier(zi, zq, UW_BITS, 200, 8, 64, err)
    assert list(np.flatnonzero(out.err)) == [6]


def test_derotation_step():
    assert car.derotate_one(1000, -500, 10, (0, 0, 0)) == (1000, -500)
    i, q = car.derotate_one(1000, 0, 0, (1 << 18, 0, 0))
    assert (i, q) == (0, -1000)
    assert car.COS[256] == 0 and car.SIN[256] == 16384


def test_demap_bytes_and_requests():
    zi = np.array([0, 1, -1, 1000, -1000, 20000, -20000, 32767])
    llr = demap.llrs(zi, zi, 65535)
    assert list(llr[:, 0]) == [0, 1, -1, 31, -31, 31, -31, 31]
    llr = demap.llrs(np.array([1, 2, 3, -1, -2, -3]), np.zeros(6), 2**15)
    assert list(llr[:, 0]) == [1, 1, 2, 0, -1, -1]
    assert list(demap.llr_bytes(np.array([-31, 31, 0, -1]))) == [0xE1, 0x1F, 0, 0xFF]

    data, words, reqs, flags = demap.demap(np.full(65, 100), np.full(65, -100), 20000,
                                           0x3000_0FC0, 3)
    assert len(data) == 130 and len(words) == 17
    assert words[16] == int.from_bytes(bytes(data[128:130]), 'little')
    assert words[0] == int.from_bytes(bytes(data[:8]), 'little')
    assert [(r.beats, r.pad_bytes, r.last) for r in reqs] == [(8, 0, 0), (9, 6, 1)]
    assert reqs[1].addr == 0x3000_1000
    assert sum(demap.request_bytes(r) for r in reqs) == 130
    reqs = demap.requests(0x3000_0000, 2487, 1)
    assert [r.beats for r in reqs] == [16] * 38 + [14]
    assert reqs[-1].pad_bytes == 2 and not flags.any()


def test_service_order_and_reads():
    assert acq.earliest({0: 500, 3: 400, 5: 400}) == 3
    assert acq.earliest({2: 0xFFFF_FFF0, 1: 0x10}) == 2
    assert acq.earliest({4: 7}) == 4
    assert trk.symbol_reads(10) == [8, 12]
    assert trk.symbol_reads(13) == [8, 12]
    assert trk.symbol_reads(1) == [0xFFFF_FFFC, 0]
    assert trk.hold_after(5 << 24) == 3


def test_track_burst_from_result():
    rng = np.random.default_rng(17)
    yi = rng.integers(-9000, 9000, 600)
    yq = rng.integers(-9000, 9000, 600)
    result = acq.AcqResult(found=1, start=20, frac=-5)
    direct = trk.track(yi, yq, 20, -5, 7, 16, 64 + 100 + 4)
    wrapped = trk.track_burst(yi, yq, result._replace(frac=59), 0x1007, 64, 100, 4, 64)
    assert np.array_equal(direct.i, wrapped.i) and direct.rate == wrapped.rate
    assert np.array_equal(direct.q, trk.track_burst(yi, yq, result, 0x1007, 64, 100, 4, 64).q)

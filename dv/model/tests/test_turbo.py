import numpy as np
import pytest

from scalar_siso import siso_scalar
from wfec_model.channel import awgn_llr, quantize
from wfec_model.crc import crc_pass
from wfec_model.encode import constituent_encode, turbo_circular_buffer
from wfec_model.params import interleaver, pick_arp, turbo_sizes
from wfec_model.ratematch import dematch, turbo_split
from wfec_model.stimulus import info_bits
from wfec_model.turbo import SisoState, siso_half_iteration, turbo_decode

POLY24 = 0x864CFB


def noisy_frames(k, frames, ebn0_db, seed, crc_len=2):
    rng = np.random.default_rng(seed)
    kn, f, m, ncb = turbo_sizes(k)
    p0, q = pick_arp(kn, rng)
    bits = info_bits(k, crc_len, POLY24, rng, frames=frames)
    cb = turbo_circular_buffer(bits, k, p0, q)
    llr = quantize(awgn_llr(cb, ebn0_db, k / ncb, rng))
    ys, y1, y2 = turbo_split(llr, kn, f)
    return bits, ys, y1, y2, p0, q


@pytest.mark.parametrize('k', [40, 100, 1658, 6144])
def test_round_trip_high_snr(k):
    bits, ys, y1, y2, p0, q = noisy_frames(k, 4, 3.0, k)
    r = turbo_decode(ys, y1, y2, k, p0, q, 4, 1, 2, POLY24)
    assert (r.decisions == bits).all()
    assert r.crc_checked.all() and r.crc_ok.all()
    assert ((r.iters_used >= 2) & (r.iters_used <= 8)).all()


def test_circulation_state():
    rng = np.random.default_rng(7)
    for kn in (48, 128, 1664, 6144):
        u = rng.integers(0, 2, (5, kn))
        _, start, end = constituent_encode(u)
        assert (start == end).all()


def test_crc_of_decisions_without_stop():
    bits, ys, y1, y2, p0, q = noisy_frames(200, 3, 4.0, 3)
    r = turbo_decode(ys, y1, y2, 200, p0, q, 3, 0, 2, POLY24)
    assert (r.iters_used == 6).all()
    assert r.crc_ok.all() and crc_pass(r.decisions, 24, POLY24).all()


def test_no_crc_flags():
    bits, ys, y1, y2, p0, q = noisy_frames(64, 1, 4.0, 4, crc_len=0)
    r = turbo_decode(ys[0], y1[0], y2[0], 64, p0, q, 2, 0, 0, 0)
    assert r.iters_used == 4 and not r.crc_checked and not r.crc_ok
    assert (r.decisions == bits[0]).all()


def to_state(raw):
    a_end, b_bound, b_start = raw
    return SisoState(np.array(a_end), np.array(b_bound).reshape(4, -1, 8),
                     np.array(b_start))


@pytest.mark.parametrize('m', [12, 32, 40, 76, 412])
def test_siso_matches_scalar(m):
    rng = np.random.default_rng(m)
    fast = slow = None
    for h in range(4):
        sys_llr = rng.integers(-31, 32, 4 * m)
        if h == 2:
            sys_llr = np.where(rng.random(4 * m) < 0.5, 31, -31)
        par = rng.integers(-31, 32, 4 * m)
        apri = rng.integers(-63, 64, 4 * m)
        e1, h1, fast = siso_half_iteration(sys_llr, par, apri, m, fast, h == 0)
        e2, h2, raw = siso_scalar(sys_llr, par, apri, m, slow, h == 0)
        slow = to_state(raw)
        assert (e1 == e2).all() and (h1 == h2).all()
        for x, y in zip(fast, slow):
            assert (x == y).all()


def test_siso_state_shapes():
    m = 100
    zeros = np.zeros(4 * m, dtype=np.int64)
    _, _, state = siso_half_iteration(zeros, zeros, zeros, m, None, True)
    assert state.a_end.shape == (4, 8)
    assert state.b_bound.shape == (4, 3, 8)
    assert state.b_start.shape == (4, 8)
    assert (state.a_end >= 0).all() and (state.a_end < 1024).all()


def scalar_decode(ys, y1, y2, k, p0, q, max_iter, stop_on_crc, crc_len, poly):
    kn, f, m, _ = turbo_sizes(k)
    pi = interleaver(kn, p0, q)
    ext = np.zeros(kn, dtype=np.int64)
    hd = np.zeros(kn, dtype=np.int64)
    states = [None, None]
    previous = False
    length = {0: 0, 1: 16, 2: 24}[crc_len]
    for h in range(1, 2 * max_iter + 1):
        dec = (h - 1) % 2
        index = np.arange(kn) if dec == 0 else pi
        par = y1 if dec == 0 else y2
        extr, hard, raw = siso_scalar(ys[index], par, ext[index], m,
                                      states[dec], h <= 2)
        states[dec] = to_state(raw)
        for i, bit in enumerate(index):
            ext[bit] = 63 if bit < f else extr[i]
            hd[bit] = 0 if bit < f else hard[i]
        now = bool(length) and bool(crc_pass(hd[f:], length, poly))
        if stop_on_crc and h >= 2 and previous and now:
            return hd[f:].copy(), h, now
        previous = now
    return hd[f:].copy(), 2 * max_iter, now


def test_decode_matches_scalar_and_batch():
    k = 120
    bits, ys, y1, y2, p0, q = noisy_frames(k, 6, 1.2, 11)
    batch = turbo_decode(ys, y1, y2, k, p0, q, 4, 1, 2, POLY24)
    assert len(set(batch.iters_used.tolist())) > 1
    for i in range(6):
        single = turbo_decode(ys[i], y1[i], y2[i], k, p0, q, 4, 1, 2, POLY24)
        assert (single.decisions == batch.decisions[i]).all()
        assert single.iters_used == batch.iters_used[i]
        assert single.crc_ok == batch.crc_ok[i]
        ref_bits, ref_iters, ref_ok = scalar_decode(
            ys[i], y1[i], y2[i], k, p0, q, 4, 1, 2, POLY24)
        assert (ref_bits == batch.decisions[i]).all()
        assert ref_iters == batch.iters_used[i] and ref_ok == batch.crc_ok[i]


def test_dematched_repetition_round_trip():
    rng = np.random.default_rng(5)
    k = 300
    kn, f, m, ncb = turbo_sizes(k)
    p0, q = pick_arp(kn, rng)
    bits = info_bits(k, 1, 0x1021, rng)
    cb = turbo_circular_buffer(bits, k, p0, q)[0]
    e, rv = 2 * ncb + 77, ncb - 5
    sent = cb[(rv + np.arange(e)) % ncb]
    llr = quantize(awgn_llr(sent, 2.0, k / e, rng))
    ys, y1, y2 = turbo_split(dematch(llr, rv, ncb), kn, f)
    r = turbo_decode(ys, y1, y2, k, p0, q, 4, 1, 1, 0x1021)
    assert (r.decisions == bits).all() and r.crc_ok

import math

import numpy as np

from wfec_dmd_model import frontend as fe
from wfec_dmd_model import mfilter as mf
from wfec_dmd_model import sbuf

MOD = 1 << 48


def literal_cic(values, r):
    """Integrators and combs as registers, modulo 2**48."""
    integ = [0] * 4
    delay = [0] * 4
    out = []
    for m, x in enumerate(values):
        integ = [(integ[0] + int(x)) % MOD, (integ[1] + integ[0]) % MOD,
                 (integ[2] + integ[1]) % MOD, (integ[3] + integ[2]) % MOD]
        if m % r == r - 1:
            value = integ[3]
            for k in range(4):
                comb = (value - delay[k]) % MOD
                delay[k] = value
                value = comb
            out.append(value - MOD if value >= MOD // 2 else value)
    return np.array(out, dtype=np.int64)


def test_cic_matches_register_chain():
    rng = np.random.default_rng(5)
    for r in (4, 5, 13):
        values = rng.integers(-23200, 23200, 40 * r)
        assert np.array_equal(fe.cic(values, r), literal_cic(values, r))
    values = np.full(20 * 256, 23199)
    assert np.array_equal(fe.cic(values, 256)[-3:], literal_cic(values, 256)[-3:])
    assert fe.cic(values, 256)[-1] == 23199 * 256**4


def test_nco_table_and_mixer():
    assert fe.SINE[0] == 101 and fe.SINE[255] == 32767
    phases = np.arange(0, 2**32, 2**22 * 7 + 12345, dtype=np.int64)
    s, k = fe.sine_cosine(phases)
    angle = 2 * np.pi * ((phases >> 22) + 0.5) / 1024
    assert np.max(np.abs(s - 32767 * np.sin(angle))) <= 0.5
    assert np.max(np.abs(k - 32767 * np.cos(angle))) <= 0.5

    assert list(fe.nco_phases(0x4000_0000, 6)) == [0, 2**30, 2**31, 3 * 2**30, 0, 2**30]
    words = np.array([5, 7, 2**32 - 1, 9])
    assert list(fe.nco_phases(words, 4)) == [0, 5, 12, 11]

    # a full-scale sample stays below 23,200 after mixing
    mi, mq = fe.mix(np.array([-2048, 2047]), np.array([-2048, -2048]),
                    np.array([2**29 - 1, 2**29 + 2**22]))
    assert np.all(np.abs(mi) < 23200) and np.all(np.abs(mq) < 23200)
    mi, mq = fe.mix(np.array([100]), np.array([0]), np.array([0]))
    assert (mi[0], mq[0]) == ((100 * 32767 + 2048) >> 12, (-100 * 101 + 2048) >> 12)


def test_gain_stage():
    assert list(fe.gain(np.array([5, -5, 6, -6]), 1, 1024)) == [3, -2, 3, -3]
    assert list(fe.gain(np.array([1 << 40]), 0, 2047)) == [32767]
    assert list(fe.gain(np.array([-(1 << 30)]), 4, 1024)) == [-32768]
    assert list(fe.gain(np.array([1000]), 0, 1536)) == [1500]


def test_filter_matches_sum():
    rng = np.random.default_rng(6)
    h = rng.integers(-32768, 32768, 16)
    x = rng.integers(-32768, 32768, 100)
    out = mf.matched_filter(x, h)
    padded = np.concatenate([np.zeros(40, dtype=np.int64), x])
    for n in range(50):
        newest = [int(padded[40 + 2 * n + 1 - k]) for k in range(32)]
        acc = sum(int(h[k]) * (newest[k] + newest[31 - k]) for k in range(16))
        assert out[n] == max(-32768, min(32767, (acc + 2**14) >> 15))


def impulse_response_at(r, n, m0):
    """Buffer sample n of a channel with a unit impulse at input sample m0."""
    h = 1000 * np.arange(1, 17)
    count = 2 * r * (n + 20)
    xi = np.zeros(count, dtype=np.int64)
    xi[m0] = 2000
    i, _ = fe.front_end(xi, np.zeros(count, dtype=np.int64), 0, r,
                        (6 << 11) | 1024)
    return mf.matched_filter(i, h)[n]


def test_group_delay():
    for r in (4, 6):
        n = 40
        centre = sbuf.sample_centre(0, r, n)
        assert centre.denominator == 1
        c = int(centre)
        for offset in (0, 3, 17, 2 * r + 5):
            assert impulse_response_at(r, n, c - offset) == \
                impulse_response_at(r, n, c + offset)
        peak = impulse_response_at(r, n, c)
        assert 1000 < peak < 32767
        assert peak > impulse_response_at(r, n, c + 1)
    r = 5
    c = sbuf.sample_centre(0, r, 30)
    assert c.denominator == 2
    low = math.floor(c)
    assert impulse_response_at(r, 30, low - 3) == impulse_response_at(r, 30, low + 4)
    assert sbuf.sample_time(0, r, 30) == low + 1


def test_buffer_rules():
    assert sbuf.in_history(512, 0, 512)
    assert not sbuf.in_history(516, 0, 516)
    assert not sbuf.in_history(512, 512, 512)
    assert sbuf.in_history(8, 2, 8)
    assert not sbuf.in_history(8, 0xFFFF_FFFC, 8)
    assert sbuf.in_history(4, 0xFFFF_FFFC + 4, 2**40)
    assert not sbuf.overrun(1000, 492)
    assert sbuf.overrun(1000, 491)
    assert sbuf.overrun(4, 0xFFFF_FE00)
    assert not sbuf.overrun(4, 0xFFFF_FE08)
    assert sbuf.late_at_arm(612, 100)
    assert not sbuf.late_at_arm(608, 100)
    assert not sbuf.late_at_arm(608, 103)
    assert sbuf.late_at_arm(612, 103)
    assert not sbuf.late_at_arm(4, 0xFFFF_FE08)
    assert sbuf.formed_after(0, 4) == 7


def test_lane_times_and_streams():
    from wfec_dmd_model import block, regs
    assert list(fe.lane_times(100, 4, 3)) == [103, 107, 111]
    settings = block.Settings(ch_enable=0b101)
    settings.channels[0] = block.ChannelSettings(r=4, gain=regs.gain_value(8, 1024))
    settings.channels[2] = block.ChannelSettings(r=6, gain=regs.gain_value(10, 1024),
                                                 nco=np.full(600, 12345), enable_time=7)
    xi = np.random.default_rng(7).integers(-2048, 2048, 600)
    lanes = block.lane_streams(settings, xi, -xi)
    assert sorted(lanes) == [0, 2]
    assert len(lanes[2][0]) == (600 - 7) // 6 and lanes[2][2][0] == 12
    i, q = fe.front_end(xi[7:], -xi[7:], 12345, 6, regs.gain_value(10, 1024))
    assert np.array_equal(lanes[2][0], i) and np.array_equal(lanes[2][1], q)
    streams = block.channel_streams(settings, xi, -xi)
    assert np.array_equal(streams[2][0], mf.matched_filter(i, np.zeros(16)))

import numpy as np
import pytest

from wfec_dmd_model import descriptor as dsc
from wfec_dmd_model import regs
from wfec_dmd_model import report as rpt
from wfec_dmd_model.sizes import ST_NO_UW

ALL_WRITTEN = [True] * 4


def burst(**over):
    fields = dict(channel=3, w=8, uw_index=1, uw_length=2, pl=8, pp=120,
                  gain_fixed=0, start=0x1234_5678, n=2487,
                  output=0x3000_0040)
    fields.update(over)
    return dsc.pack(**fields)


def test_descriptor_round_trip():
    rng = np.random.default_rng(1)
    for _ in range(200):
        values = {name: int(rng.integers(0, 1 << width))
                  for name, (_, _, width) in dsc.FIELDS.items()}
        words = dsc.pack(**values)
        assert dsc.unpack(words)._asdict() == values
        assert dsc.from_bytes(dsc.to_bytes(words)) == words
    words = burst()
    assert words[0] == 3 | 8 << 4 | 1 << 8 | 2 << 10 | 8 << 12 | 120 << 17
    assert words[1] == 0x1234_5678 and words[2] == 2487
    assert words[3] == 0x3000_0040 and words[4:] == [0] * 4
    with pytest.raises(ValueError):
        dsc.pack(n=1 << 14)


def test_descriptor_accepted():
    assert dsc.check(burst(), 0x08, ALL_WRITTEN) == 0
    assert dsc.check(burst(pl=0, pp=0), 0x08, ALL_WRITTEN) == 0
    assert dsc.check(burst(gain_fixed=1, gain=0x8000), 0x08, ALL_WRITTEN) == 0
    assert dsc.check(burst(w=0, n=64, pl=16, pp=1024), 0x08, ALL_WRITTEN) == 0
    assert dsc.check(burst(n=9216, pl=1, pp=16), 0x08, ALL_WRITTEN) == 0


def with_word(words, index, value):
    words = list(words)
    words[index] |= value
    return words


@pytest.mark.parametrize('words,number', [
    (with_word(burst(), 0, 1 << 3), 1),
    (with_word(burst(), 0, 1 << 29), 1),
    (with_word(burst(), 0, 1 << 31), 1),
    (with_word(burst(), 2, 1 << 14), 1),
    (with_word(burst(), 5, 1), 1),
    (with_word(burst(), 7, 1 << 31), 1),
    (burst(pl=0, pp=120), 1),
    (burst(gain=5), 1),
    (burst(channel=2), 2),
    (burst(w=9), 3),
    (burst(w=15), 3),
    (burst(uw_length=3), 4),
    (burst(uw_index=2), 5),
    (burst(n=63), 6),
    (burst(n=9217), 6),
    (burst(n=0), 6),
    (burst(pl=17), 7),
    (burst(pl=8, pp=15), 7),
    (burst(pl=8, pp=1025), 7),
    (burst(output=0x3000_0004), 8),
    (with_word(burst(w=9, output=1), 4, 1), 1),
    (burst(channel=0, w=9, n=1), 2),
    (burst(w=9, uw_length=3, output=2), 3),
])
def test_descriptor_illegal(words, number):
    written = [True, True, False, True]
    assert dsc.check(words, 0x08, written) == number


def test_nominal_is_nearest_sample():
    rng = np.random.default_rng(2)
    for _ in range(300):
        r = int(rng.integers(4, 257))
        enable = int(rng.integers(0, 1 << 40))
        start = enable + int(rng.integers(-4 * r, 20000 * r))
        d = dsc.unpack(burst(start=start & 0xFFFF_FFFF, w=int(rng.integers(0, 9))))
        t0 = enable - (31 * r) // 2 - 2
        n = np.arange(-5, 20010 + 5)
        distance = 2 * (t0 + 2 * r * n - start)
        best = n[np.argmin(np.where(distance > 0, 2 * distance - 1, -2 * distance))]
        result = dsc.convert(d, start - 1000, enable, r)
        if result is None:
            assert best - 2 * d.w - 3 < 0
            continue
        assert result.nominal == best
        assert result.span == 4 * d.w + 2 * 64 + 2 + 2 + 1
        assert result.span_end - result.span_start + 1 == result.span
        assert result.span_start == best - 2 * d.w - 3

        # the same rule written from the enable time
        alt = (start - enable + (33 * r) // 2 + 2) // (2 * r)
        assert alt == result.nominal


def test_start_time_wraps():
    enable, r = (1 << 33) + 17, 8
    now = (1 << 34) + 5
    start = now + 5000
    d = dsc.unpack(burst(start=start & 0xFFFF_FFFF, w=0))
    result = dsc.convert(d, now, enable, r)
    assert result.nominal == (start - (enable - 126) + r) // (2 * r)
    assert result.deadline == ((enable - 126) + 2 * r * (result.window + 512
                                                          - result.span)) % 2**32

    # a start behind the channel's first sample is late
    d = dsc.unpack(burst(start=(enable - 200) & 0xFFFF_FFFF, w=0))
    assert dsc.convert(d, enable, enable, r) is None


def test_report_round_trip():
    rng = np.random.default_rng(3)
    for _ in range(200):
        values = {}
        for name, (_, _, width, signed) in rpt.FIELDS.items():
            low = -(1 << (width - 1)) if signed else 0
            values[name] = int(rng.integers(low, low + (1 << width)))
        report = rpt.Report(**values)
        words = rpt.pack(report)
        assert rpt.unpack(words) == report
        assert rpt.unassigned_bits(words) == [0] * 8
    words = rpt.pack(rpt.Report(index=0x45, channel=5, status=ST_NO_UW,
                                detail=0x12, phase=1, offset=-1, rate=-2,
                                llr_bytes=4974, gain=0x1234))
    assert words[0] == 0x45 | 5 << 8 | 6 << 12 | 0x12 << 16 | 1 << 31
    assert words[3] == 0xFFFF and words[5] == 0xFFFE_0000
    assert words[6] == 4974 and words[7] == 0x1234
    assert rpt.ring_slot(0, 3) == (0, 1)
    assert rpt.ring_slot(9, 3) == (1, 0)
    assert rpt.ring_slot(16, 3) == (0, 1)


def test_register_tables():
    rng = np.random.default_rng(4)
    sets = rng.integers(-32768, 32768, (4, 16))
    words = regs.coef_words(sets)
    assert len(words) == 32
    assert words[9] == (int(sets[1, 2]) & 0xFFFF) | (int(sets[1, 3]) & 0xFFFF) << 16
    assert np.array_equal(regs.coef_sets(words), sets)

    table = rng.integers(0, 2, (4, 64, 2))
    words = sum((regs.uw_words(table[slot]) for slot in range(4)), [])
    assert len(words) == 16
    assert words[6] & 3 == table[1, 32, 0] | table[1, 32, 1] << 1
    for slot in range(4):
        assert np.array_equal(regs.uw_bits(words, slot, 48), table[slot, :48])
    ur, uq = regs.uw_symbols(np.array([[0, 1], [1, 0]]))
    assert list(ur) == [1, -1] and list(uq) == [-1, 1]

    assert regs.channel_register(5, regs.CH_NCO) == 0x15C
    assert regs.gain_fields(regs.gain_value(7, 1500)) == (7, 1500)
    assert regs.loop_gain_fields(regs.loop_gain_value(7, 16)) == (7, 16)
    assert regs.loop_gain_value(7, 16) == 0x1007


def test_load_rule():
    assert regs.load_figure(4) == 1 << 22
    assert regs.load_figure(3) == 1 << 24
    assert regs.load_figure(6) == 2796203
    assert not regs.enable_refused(0x0F, [4] * 8)
    assert regs.enable_refused(0x1F, [4] * 8)
    assert not regs.enable_refused(0xFF, [8] * 8)
    assert regs.enable_refused(0x3F, [6] * 8)
    assert regs.enable_refused(0x1F, [5] * 8)
    assert not regs.enable_refused(0x0F, [5] * 8)


def test_register_file_rules():
    from wfec_dmd_model.regfile import RegisterFile
    rf = RegisterFile()
    assert rf.read(regs.ID) == (0x5744_0100, 0)
    assert rf.read(regs.RING_SIZE) == (8, 0)
    assert rf.read(regs.channel_register(3, regs.CH_R)) == (4, 0)
    for address in (0x00C, 0x04C, 0x070, 0x180, 0x280, 0x340):
        assert rf.read(address) == (0, 1) and rf.write(address, 1) == 1
    assert rf.write(regs.ID, 0) == 1 and rf.write(regs.DESC_HEAD, 1) == 1
    assert rf.write(regs.THRESHOLD, 0x1234_0800, strobes=0x3) == 1
    assert rf.write(regs.THRESHOLD, 0x1234_0800) == 0
    assert rf.read(regs.THRESHOLD) == (0x0800, 0)
    assert rf.write(regs.ERR_INJECT, 7) == 1 and rf.write(regs.ERR_INJECT, 6) == 0

    # rings
    assert rf.write(regs.RING_SIZE, 0) == 1 and rf.write(regs.RING_SIZE, 9) == 1
    assert rf.write(regs.RING_SIZE, 3) == 0 and rf.read(regs.RING_SIZE) == (3, 0)
    assert rf.write(regs.DESC_BASE, 0x1000_003F) == 0
    assert rf.read(regs.DESC_BASE) == (0x1000_0020, 0)
    assert rf.write(regs.DESC_TAIL, 9) == 1 and rf.write(regs.DESC_TAIL, 8) == 0
    assert rf.write(regs.DESC_TAIL, 0x1F) == 1
    rf.write(regs.CTRL, 1)
    assert rf.write(regs.RPT_BASE, 0x2000_0000) == 1
    rf.write(regs.CTRL, 0)
    rf.busy = True
    assert rf.write(regs.RING_SIZE, 4) == 1
    rf.busy = False
    rf.rpt_tail = 5
    assert rf.write(regs.RPT_HEAD, 12) == 1 and rf.write(regs.RPT_HEAD, 13) == 0
    assert rf.read(regs.IRQ_STATUS) == (1, 0)

    # channels, load rule and tables
    assert rf.write(regs.channel_register(0, regs.CH_R), 3) == 1
    assert rf.write(regs.channel_register(0, regs.CH_R), 257) == 1
    for c in range(5):
        assert rf.write(regs.channel_register(c, regs.CH_R), 4) == 0
    assert rf.write(regs.CH_ENABLE, 0x1F) == 1 and rf.read(regs.IRQ_STATUS) == (1 | 8, 0)
    assert rf.read(regs.CH_ENABLE) == (0, 0)
    assert rf.write(regs.IRQ_STATUS, 8) == 0 and rf.read(regs.IRQ_STATUS) == (1, 0)
    rf.write(regs.channel_register(1, regs.CH_CSET), 2)
    assert rf.write(regs.CH_ENABLE, 0x0F) == 0
    assert rf.write(regs.channel_register(1, regs.CH_GAIN), 5) == 1
    assert rf.write(regs.channel_register(1, regs.CH_NCO), 5) == 0
    assert rf.write(regs.COEF_BASE + 4 * 17, 1) == 1
    assert rf.write(regs.COEF_BASE + 4 * 8, 1) == 0
    assert rf.write(regs.TIME_LO, 5) == 1

    rf.uw_in_use = {1}
    assert rf.write(regs.UW_BASE + 4 * 5, 1) == 1
    for word in range(4):
        assert rf.write(regs.UW_BASE + 4 * word, word) == 0
    assert rf.uw_written() == [True, False, False, False]

    rf.write(regs.CH_ENABLE, 0)
    rf.write(regs.TIME_HI, 0x1_ABCD)
    rf.write(regs.TIME_LO, 0x1234_5678)
    assert rf.read(regs.TIME_HI) == (0, 0)
    assert rf.read(regs.TIME_LO) == (0x1234_5678, 0)
    assert rf.read(regs.TIME_HI) == (0xABCD, 0)

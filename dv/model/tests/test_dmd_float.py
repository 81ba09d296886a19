import numpy as np
import pytest

from wfec_dmd_model import block, regs
from wfec_dmd_model import descriptor as dsc

try:
    from wfec_dmd_model import channel, float_rx
except ImportError as error:
    channel = float_rx = None
    MISSING = str(error)

R = 4
NCO = regs.nco_word(0.05)
N_DATA = 600
ESN0_DB = 10.0


def test_llr_signs_match_float_receiver():
    if float_rx is None:
        pytest.fail(f'the floating-point receiver cannot be imported: {MISSING}')
    rng = np.random.default_rng(31)
    table = channel.uw_table()
    bursts = [channel.Burst(start=3000.0 + 12000 * k + rng.uniform(-20, 20), n_data=N_DATA,
                            esn0_db=ESN0_DB, pilot_len=8, pilot_period=120,
                            phase=rng.uniform(0, 2 * np.pi), freq=rng.uniform(-0.01, 0.01),
                            ppm=rng.uniform(-100, 100))
              for k in range(3)]
    x, truths = channel.generate([channel.Carrier(NCO, R, bursts)], 40000, rng)
    xi, xq = channel.quantize12(x)

    # fixed-point chain with the float receiver's matched filter
    taps = float_rx.mf_taps()
    h = np.rint(taps[:16] / np.max(np.abs(taps)) * 16383).astype(np.int64)
    settings = block.Settings(ch_enable=1, threshold=0x0800,
                              loop_gain=regs.loop_gain_value(7, 16), ring_log2=3)
    settings.channels[0] = block.ChannelSettings(r=R, gain=regs.gain_value(9, 1024), nco=NCO)
    settings.coef_words = regs.coef_words([h])
    settings.uw_words = sum((regs.uw_words(table[slot]) for slot in range(4)), [])
    settings.uw_written = [True] * 4
    memory = block.Memory()
    for k, burst in enumerate(bursts):
        words = dsc.pack(channel=0, w=8, uw_index=0, uw_length=2, pl=8, pp=120,
                         start=int(round(burst.start)), n=N_DATA, output=0x1000 * k)
        memory.write(32 * k, dsc.to_bytes(words))
    results = block.run(settings, memory, xi, xq, 0, len(bursts))

    y = float_rx.channelize(xi + 1j * xq, NCO, R, taps)
    kinds, known = channel.burst_layout(N_DATA, 64, 8, 120)
    uw = channel.uw_symbols(0, 64, table)
    for burst, expected, truth in zip(bursts, results, truths[0]):
        nominal = int(round((burst.start - float_rx.stream_origin(R)) / (2 * R)))
        reference = float_rx.receive(y, [nominal], uw, 8, 0.25, kinds, known)
        assert reference.acq.detected[0]
        assert expected.report.status == 0
        mine = np.frombuffer(b''.join(bytes(d) for _, d in expected.writes),
                             dtype=np.int8).reshape(-1, 2)
        theirs = reference.llr[0]
        differ = np.sign(mine) != np.sign(theirs)
        assert np.mean(differ) <= 0.002
        assert np.all(np.abs(theirs[differ]) <= 2)
        mine_errors = np.sum((mine < 0) != truth['bits'])
        their_errors = np.sum((theirs < 0) != truth['bits'])
        assert mine_errors <= their_errors + 2

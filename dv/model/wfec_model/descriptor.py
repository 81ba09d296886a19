from typing import NamedTuple

from .params import arp_check, conv_ncb, turbo_sizes

TC_DEC, CC_DEC, TC_ENC, CC_ENC = 0, 1, 2, 3
OPCODES = {'TC_DEC': TC_DEC, 'CC_DEC': CC_DEC, 'TC_ENC': TC_ENC,
           'CC_ENC': CC_ENC}

# name: (word, lsb, width)
FIELDS = {
    'opcode': (0, 0, 3), 'harq_en': (0, 3, 1), 'max_iter': (0, 4, 4),
    'crc_poly': (0, 8, 24),
    'k': (1, 0, 13), 'e': (1, 13, 16), 'crc_len': (1, 29, 2),
    'stop_on_crc': (1, 31, 1),
    'rv_start': (2, 0, 15), 'cc_rate': (2, 15, 1), 'p0': (2, 16, 13),
    'harq_first': (2, 29, 1),
    'q0': (3, 0, 13), 'q1': (3, 16, 13),
    'g0': (3, 0, 9), 'g1': (3, 9, 9), 'g2': (3, 18, 9),
    'q2': (4, 0, 13), 'q3': (4, 16, 13),
    'source': (5, 0, 32), 'output': (6, 0, 32), 'harq': (7, 0, 32),
}

_COMMON = ['opcode', 'k', 'e', 'rv_start', 'source', 'output']
_TURBO = ['p0', 'q0', 'q1', 'q2', 'q3']
_CONV = ['cc_rate', 'g0', 'g1', 'g2']
ASSIGNED = {
    TC_DEC: _COMMON + _TURBO + ['harq_en', 'max_iter', 'crc_poly', 'crc_len',
                                'stop_on_crc', 'harq_first', 'harq'],
    CC_DEC: _COMMON + _CONV + ['max_iter'],
    TC_ENC: _COMMON + _TURBO,
    CC_ENC: _COMMON + _CONV,
}

class Descriptor(NamedTuple):
    opcode: int
    harq_en: int
    max_iter: int
    crc_poly: int
    k: int
    e: int
    crc_len: int
    stop_on_crc: int
    rv_start: int
    cc_rate: int
    p0: int
    harq_first: int
    q: tuple
    g: tuple
    source: int
    output: int
    harq: int


def _mask(word, names):
    mask = 0
    for name in names:
        w, lsb, width = FIELDS[name]
        if w == word:
            mask |= ((1 << width) - 1) << lsb
    return mask


def pack(**values):
    flat = {}
    for name, value in values.items():
        if name in ('q', 'g'):
            flat.update({f'{name}{i}': v for i, v in enumerate(value)})
        else:
            flat[name] = value
    words = [0] * 8
    for name, value in flat.items():
        w, lsb, width = FIELDS[name]
        if value < 0 or value >> width:
            raise ValueError(f'{name}={value} does not fit {width} bits')
        words[w] |= int(value) << lsb
    return words


def field(words, name):
    w, lsb, width = FIELDS[name]
    return (words[w] >> lsb) & ((1 << width) - 1)


def unpack(words):
    v = {name: field(words, name) for name in FIELDS}
    return Descriptor(
        opcode=v['opcode'], harq_en=v['harq_en'], max_iter=v['max_iter'],
        crc_poly=v['crc_poly'], k=v['k'], e=v['e'], crc_len=v['crc_len'],
        stop_on_crc=v['stop_on_crc'], rv_start=v['rv_start'],
        cc_rate=v['cc_rate'], p0=v['p0'], harq_first=v['harq_first'],
        q=(v['q0'], v['q1'], v['q2'], v['q3']), g=(v['g0'], v['g1'], v['g2']),
        source=v['source'], output=v['output'], harq=v['harq'])


def reserved_set(words, opcode, harq_en):
    names = ASSIGNED[opcode]
    for w in range(8):
        if w == 4 and opcode in (CC_DEC, CC_ENC):
            continue
        if w == 7 and not (opcode == TC_DEC and harq_en):
            continue
        if words[w] & ~_mask(w, names) & 0xFFFFFFFF:
            return True
    return False


def is_turbo(opcode):
    return opcode in (TC_DEC, TC_ENC)


def ncb_of(d):
    if is_turbo(d.opcode):
        return turbo_sizes(d.k)[3]
    return conv_ncb(d.k, d.cc_rate)


def admission(words):
    d = unpack(words)
    op = d.opcode
    if op > CC_ENC:
        return 1
    turbo = is_turbo(op)
    failed = []

    failed.append(reserved_set(words, op, d.harq_en))
    k_max = 6144 if turbo else 512
    failed.append(not 40 <= d.k <= k_max)
    failed.append(d.e == 0)
    failed.append(d.rv_start >= ncb_of(d))
    if op == TC_DEC:
        failed.append(not 1 <= d.max_iter <= 15)
    elif op == CC_DEC:
        failed.append(not 1 <= d.max_iter <= 4)
    else:
        failed.append(False)
    if op == TC_DEC:
        failed.append(d.crc_len == 3 or (d.stop_on_crc and d.crc_len == 0)
                      or (d.crc_len == 1 and d.crc_poly >> 16 != 0))
    else:
        failed.append(False)
    failed.append(bool(d.source & 7 or d.output & 7
                       or (d.harq_en and d.harq & 7)))
    failed.append(op == TC_DEC and d.harq_first and not d.harq_en)
    arp = arp_check(turbo_sizes(d.k)[0], d.p0, d.q) if turbo else 0
    for check in (10, 11, 12, 13):
        failed.append(arp == check)
    if turbo:
        failed.append(False)
    else:
        g0, g1, g2 = d.g
        failed.append(g0 == 0 or g1 == 0 or (d.cc_rate and g2 == 0)
                      or (not d.cc_rate and g2 != 0))

    for number, bad in enumerate(failed, start=2):
        if bad:
            return number
    return 0

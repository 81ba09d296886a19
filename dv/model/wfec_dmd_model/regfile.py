from . import regs
from .sizes import CHANNELS, ID_VALUE

WRITABLE_FLAT = {
    regs.CTRL: 0x1, regs.IRQ_ENABLE: 0xF, regs.WDOG_LIMIT: 0xFFFF_FFFF, regs.ERR_INJECT: 0xF,
    regs.THRESHOLD: 0xFFFF, regs.LOOP_GAIN: 0x3F3F,
}
READ_ONLY = {regs.ID, regs.STATUS, regs.DESC_HEAD, regs.RPT_TAIL, regs.FATAL_INFO,
             regs.FATAL_ADDR}
COUNTERS = (regs.LATE_COUNT, regs.MISSED_COUNT, regs.OVERRUN_COUNT)


class RegisterFile:
    """Register values and the APB refusal rules that do not depend on timing."""

    def __init__(self):
        self.values = {address: 0 for address in WRITABLE_FLAT}
        self.values.update({regs.DESC_BASE: 0, regs.RPT_BASE: 0})
        self.ring_log2 = 8
        self.desc_tail = self.desc_head = self.rpt_head = self.rpt_tail = 0
        self.irq_events = 0
        self.abort_writes = []
        self.fatal_info = self.fatal_addr = 0
        self.time = 0
        self.shadow = 0
        self.ch_enable = 0
        self.counters = {address: 0 for address in COUNTERS}
        self.channel = [{'r': 4, 'gain': 0, 'cset': 0, 'nco': 0} for _ in range(CHANNELS)]
        self.coef = [0] * 32
        self.uw = [0] * 16
        self.uw_seen = [set() for _ in range(4)]
        self.busy = False
        self.halted = False
        self.uw_in_use = set()

    def uw_written(self):
        """Written flags of the four UW slots."""
        return [len(seen) == 4 for seen in self.uw_seen]

    def _distance(self, a, b):
        return (b - a) % (2 << self.ring_log2)

    def _channel_register(self, address):
        if regs.CH_BASE <= address < regs.CH_BASE + regs.CH_STRIDE * CHANNELS:
            offset = address - regs.CH_BASE
            return offset // regs.CH_STRIDE, ('r', 'gain', 'cset', 'nco')[(offset % 16) // 4]
        return None

    def mapped(self, address):
        """True when the word address is in the register map."""
        address &= ~3
        return (address in self.values or address in READ_ONLY or address in COUNTERS
                or address in (regs.RING_SIZE, regs.DESC_TAIL, regs.RPT_HEAD,
                               regs.IRQ_STATUS, regs.ABORT, regs.TIME_LO, regs.TIME_HI,
                               regs.CH_ENABLE)
                or self._channel_register(address) is not None
                or regs.COEF_BASE <= address < regs.COEF_BASE + 4 * 32
                or regs.UW_BASE <= address < regs.UW_BASE + 4 * 16)

    def read(self, address):
        """APB read: (data, pslverr)."""
        address &= ~3
        if not self.mapped(address):
            return 0, 1
        pointer_mask = (2 << self.ring_log2) - 1
        if address == regs.ID:
            return ID_VALUE, 0
        if address == regs.STATUS:
            flight = self._distance(self.rpt_tail, self.desc_head)
            return (self.values[regs.CTRL] & 1 | int(self.busy) << 1 | int(self.halted) << 2
                    | flight << 8), 0
        if address == regs.RING_SIZE:
            return self.ring_log2, 0
        if address == regs.DESC_TAIL:
            return self.desc_tail & pointer_mask, 0
        if address == regs.DESC_HEAD:
            return self.desc_head & pointer_mask, 0
        if address == regs.RPT_HEAD:
            return self.rpt_head & pointer_mask, 0
        if address == regs.RPT_TAIL:
            return self.rpt_tail & pointer_mask, 0
        if address == regs.IRQ_STATUS:
            return int(self.rpt_tail != self.rpt_head) | self.irq_events, 0
        if address == regs.ABORT:
            return 0, 0
        if address == regs.FATAL_INFO:
            return self.fatal_info, 0
        if address == regs.FATAL_ADDR:
            return self.fatal_addr, 0
        if address == regs.TIME_LO:
            self.shadow = self.time >> 32 & 0xFFFF
            return self.time & 0xFFFF_FFFF, 0
        if address == regs.TIME_HI:
            return self.shadow, 0
        if address == regs.CH_ENABLE:
            return self.ch_enable, 0
        if address in COUNTERS:
            return self.counters[address], 0
        channel = self._channel_register(address)
        if channel is not None:
            return self.channel[channel[0]][channel[1]], 0
        if regs.COEF_BASE <= address < regs.COEF_BASE + 128:
            return self.coef[(address - regs.COEF_BASE) // 4], 0
        if regs.UW_BASE <= address < regs.UW_BASE + 64:
            return self.uw[(address - regs.UW_BASE) // 4], 0
        return self.values[address], 0

    def write(self, address, data, strobes=0xF):
        """APB write: pslverr, with the write applied only when it is 0."""
        address &= ~3
        data &= 0xFFFF_FFFF
        if not self.mapped(address) or address in READ_ONLY or strobes != 0xF:
            return 1
        if address in WRITABLE_FLAT:
            if address == regs.ERR_INJECT and data & 0xF > 6:
                return 1
            self.values[address] = data & WRITABLE_FLAT[address]
            return 0
        if address in (regs.DESC_BASE, regs.RPT_BASE, regs.RING_SIZE):
            return self._ring_write(address, data)
        if address == regs.DESC_TAIL:
            value = data & ((2 << self.ring_log2) - 1)
            if self._distance(self.desc_head, value) > 1 << self.ring_log2:
                return 1
            self.desc_tail = value
            return 0
        if address == regs.RPT_HEAD:
            value = data & ((2 << self.ring_log2) - 1)
            if self._distance(value, self.rpt_tail) > 1 << self.ring_log2:
                return 1
            self.rpt_head = value
            return 0
        if address == regs.IRQ_STATUS:
            self.irq_events &= ~(data & 0xE)
            return 0
        if address == regs.ABORT:
            self.abort_writes.append(data & 0xFFFF)
            return 0
        if address in (regs.TIME_LO, regs.TIME_HI):
            if self.ch_enable:
                return 1
            if address == regs.TIME_LO:
                self.time = (self.time & ~0xFFFF_FFFF) | data
            else:
                self.time = (self.time & 0xFFFF_FFFF) | (data & 0xFFFF) << 32
            return 0
        if address == regs.CH_ENABLE:
            value = data & 0xFF
            if regs.enable_refused(value, [ch['r'] for ch in self.channel]):
                self.irq_events |= 1 << 3
                return 1
            self.ch_enable = value
            return 0
        if address in COUNTERS:
            self.counters[address] = 0
            return 0
        channel = self._channel_register(address)
        if channel is not None:
            number, name = channel
            if name == 'nco':
                self.channel[number]['nco'] = data
                return 0
            if (self.ch_enable >> number) & 1:
                return 1
            if name == 'r':
                value = data & 0x1FF
                if not 4 <= value <= 256:
                    return 1
                self.channel[number]['r'] = value
            else:
                self.channel[number][name] = data & (0xFFFF if name == 'gain' else 3)
            return 0
        if regs.COEF_BASE <= address < regs.COEF_BASE + 128:
            word = (address - regs.COEF_BASE) // 4
            if any((self.ch_enable >> c) & 1 and self.channel[c]['cset'] == word // 8
                   for c in range(CHANNELS)):
                return 1
            self.coef[word] = data
            return 0
        word = (address - regs.UW_BASE) // 4
        if word // 4 in self.uw_in_use:
            return 1
        self.uw[word] = data
        self.uw_seen[word // 4].add(word % 4)
        return 0

    def _ring_write(self, address, data):
        if self.values[regs.CTRL] & 1 or self.busy:
            return 1
        if address == regs.RING_SIZE:
            if not 1 <= data & 0xF <= 8:
                return 1
            self.ring_log2 = data & 0xF
            self.desc_tail = self.desc_head = self.rpt_head = self.rpt_tail = 0
            self.halted = False
            return 0
        self.values[address] = data & 0xFFFF_FFE0
        return 0

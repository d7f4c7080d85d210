"""Front-end stream arithmetic written from doc/fe.rst, entry by entry."""
import math
from dataclasses import dataclass, field

RATE_2M = 0
RATE_4M = 1
RATE_20M = 2
RATE_OFF = 3

CIC_TAPS = (1, 3, 6, 10, 15, 18, 19, 18, 15, 10, 6, 3, 1)
HB_TAPS = (3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3)


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


COS_TABLE = [round_half_away(127 * math.cos(2 * math.pi * (p + 0.5) / 512)) for p in range(512)]
SIN_TABLE = [round_half_away(127 * math.sin(2 * math.pi * (p + 0.5) / 512)) for p in range(512)]


def code(raw, mode):
    """Significant bits [mode:0] of the port value as a two's complement number."""
    bits = mode + 1
    value = raw & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def level(raw, mode):
    return (2 * code(raw, mode) + 1) * (1 << (3 - mode))


def sat8(value):
    return max(-128, min(127, value))


def shift_round(value, bits):
    return (value + (1 << (bits - 1))) >> bits


@dataclass
class Entry:
    """One FIFO entry as one stream sees it."""
    tick: int
    valid: int
    raw_i: int = 0
    raw_q: int = 0
    mode: int = 3
    break_before: bool = False
    flush_before: bool = False


@dataclass
class Output:
    tick: int
    i: int
    q: int
    gap: int
    flush: int = 0


@dataclass
class StreamModel:
    rate: int
    freq: int = 0
    dc_shift: int = 0
    enabled: bool = True
    acc_i: int = 0
    acc_q: int = 0
    restart: bool = True
    count: int = 0
    mixed: list = field(default_factory=list)
    cic: list = field(default_factory=list)
    gap_pending: bool = False
    flush_cause: bool = True
    flush_pending: bool = False

    def dc(self, value, acc):
        if self.dc_shift == 0:
            return 16 * value, acc
        y = 16 * value - (acc >> 12)
        return y, acc + ((65536 * value - acc) >> self.dc_shift)

    def step(self, entry):
        """Returns an Output or None."""
        if entry.break_before:
            self.restart = True
        if entry.flush_before:
            self.restart = True
            self.flush_cause = True
        processed = entry.valid and self.enabled and self.rate != RATE_OFF
        if not processed:
            self.restart = True
            return None
        if self.restart:
            self.restart = False
            self.count = 0
            self.mixed = []
            self.cic = []
            self.gap_pending = True
            self.flush_pending = self.flush_pending or self.flush_cause
            self.flush_cause = False
        level_i = level(entry.raw_i, entry.mode)
        level_q = level(entry.raw_q, entry.mode)
        y_i, self.acc_i = self.dc(level_i, self.acc_i)
        y_q, self.acc_q = self.dc(level_q, self.acc_q)
        index = ((self.count * self.freq) % (1 << 32)) >> 23
        self.count += 1
        c, s = COS_TABLE[index], SIN_TABLE[index]
        m_i = (y_i * c + y_q * s + 64) >> 7
        m_q = (y_q * c - y_i * s + 64) >> 7
        if self.rate == RATE_20M:
            return self.emit(entry.tick, shift_round(m_i, 2), shift_round(m_q, 2))
        self.mixed.append((m_i, m_q))
        if entry.tick % 5 != 4:
            return None
        q_i = sum(g * self.mixed[-1 - j][0] for j, g in enumerate(CIC_TAPS) if j < len(self.mixed))
        q_q = sum(g * self.mixed[-1 - j][1] for j, g in enumerate(CIC_TAPS) if j < len(self.mixed))
        if self.rate == RATE_4M:
            return self.emit(entry.tick, shift_round(q_i, 7), shift_round(q_q, 7))
        self.cic.append((q_i, q_q))
        if entry.tick % 10 != 9:
            return None
        h_i = sum(h * self.cic[-1 - k][0] for k, h in enumerate(HB_TAPS) if k < len(self.cic))
        h_q = sum(h * self.cic[-1 - k][1] for k, h in enumerate(HB_TAPS) if k < len(self.cic))
        return self.emit(entry.tick, shift_round(h_i, 16), shift_round(h_q, 16))

    def emit(self, tick, value_i, value_q):
        gap = int(self.gap_pending)
        flush = int(self.flush_pending)
        self.gap_pending = False
        self.flush_pending = False
        return Output(tick, sat8(value_i), sat8(value_q), gap, flush)

    def run(self, entries):
        return [out for out in (self.step(entry) for entry in entries) if out is not None]


def histogram(entries):
    """Bin counts (I and Q) of the valid entries, bin v + 8 for code v."""
    counts_i = [0] * 16
    counts_q = [0] * 16
    for entry in entries:
        if entry.valid:
            counts_i[code(entry.raw_i, entry.mode) + 8] += 1
            counts_q[code(entry.raw_q, entry.mode) + 8] += 1
    return counts_i, counts_q

"""Notch chain of one stream, step by step as the front-end document gives it."""
import math

SHIFT_IN = 6


def _table_entry(p, sine):
    angle = 2 * math.pi * (p + 0.5) / 1024
    value = 32767 * (math.sin(angle) if sine else math.cos(angle))
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


COS10 = [_table_entry(p, False) for p in range(1024)]
SIN10 = [_table_entry(p, True) for p in range(1024)]


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd15(value):
    return sat((value + (1 << 14)) >> 15, 16)


def wrap32(value):
    return value & 0xFFFFFFFF


class Notch:
    def __init__(self):
        self.freq = 0
        self.phase = 0
        self.acc = (0, 0)
        self.count = 0
        self.signs = []
        self.engaged = False

    def seed(self, freq):
        self.pending = wrap32(freq)

    def step(self, u, engage, gap=False, shift=6, step=12, freeze=False, seed=None):
        """One sample; seed is a frequency that arrived before this sample, or None."""
        start = engage and (not self.engaged or seed is not None or gap)
        if seed is not None:
            self.phase = 0
            self.freq = wrap32(seed)
        self.engaged = engage
        if start:
            self.acc = (0, 0)
            self.count = 0
            self.signs = []
        n = self.count
        p = self.phase >> 22
        c, s = COS10[p], SIN10[p]
        ui, uq = u
        wi = rnd15(ui * c + uq * s)
        wq = rnd15(uq * c - ui * s)
        li = self.acc[0] >> shift
        lq = self.acc[1] >> shift
        ei, eq = wi - li, wq - lq
        di, dq = sat(ei, 16), sat(eq, 16)
        yi = rnd15(di * c - dq * s)
        yq = rnd15(dq * c + di * s)
        g = dq * sat(li, 16) - di * sat(lq, 16)
        if not engage:
            return u
        self.acc = (self.acc[0] + ei, self.acc[1] + eq)
        delta = 0
        if n >= 8 and not freeze:
            past = self.signs[n - 8]
            delta = (1 << step) if past > 0 else -(1 << step) if past < 0 else 0
        self.signs.append(g)
        self.phase = wrap32(self.phase + self.freq)
        self.freq = wrap32(self.freq + delta)
        self.count = n + 1
        return (yi, yq)


def output(u):
    return tuple(sat((part + 32) >> SHIFT_IN, 8) for part in u)

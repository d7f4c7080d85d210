"""Bit-accurate adaptive notches of one front-end stream, from the tap to the stream output."""
from dataclasses import dataclass, field

import numpy as np

NOTCHES = 4
MASK32 = (1 << 32) - 1
SIGN_DELAY = 8


def _round_away(values):
    return (np.sign(values) * np.floor(np.abs(values) + 0.5)).astype(np.int64)


_PHASES = 2.0 * np.pi * (np.arange(1024) + 0.5) / 1024.0
COS10 = _round_away(32767.0 * np.cos(_PHASES)).tolist()
SIN10 = _round_away(32767.0 * np.sin(_PHASES)).tolist()


def sat16(x):
    return -32768 if x < -32768 else 32767 if x > 32767 else x


def rnd15(x):
    return sat16((x + (1 << 14)) >> 15)


def sign(x):
    return (x > 0) - (x < 0)


@dataclass
class Notch:
    freq: int = 0
    phase: int = 0
    v_re: int = 0
    v_im: int = 0
    count: int = 0
    engaged: bool = False
    signs: list = field(default_factory=list)
    seed: int = None
    start: bool = False

    def restart(self):
        self.v_re = self.v_im = 0
        self.count = 0
        self.signs = []

    def step(self, u_re, u_im, gap, shift, step, freeze):
        """One sample through the notch; returns its output."""
        if self.seed is not None:
            self.freq, self.phase, self.seed = self.seed, 0, None
            self.start = True
        if not self.engaged:
            self.restart()
            self.start = False
            return u_re, u_im
        if self.start or gap:
            self.restart()
            self.start = False

        # mix down, high-pass, mix up
        p = self.phase >> 22
        c, s = COS10[p], SIN10[p]
        w_re = rnd15(u_re * c + u_im * s)
        w_im = rnd15(u_im * c - u_re * s)
        l_re = self.v_re >> shift
        l_im = self.v_im >> shift
        e_re, e_im = w_re - l_re, w_im - l_im
        d_re, d_im = sat16(e_re), sat16(e_im)
        self.v_re += e_re
        self.v_im += e_im
        y_re = rnd15(d_re * c - d_im * s)
        y_im = rnd15(d_im * c + d_re * s)

        # sign-sign frequency step from the sample eight back
        self.signs.append(sign(d_im * sat16(l_re) - d_re * sat16(l_im)))
        delta = 0
        if not freeze and self.count >= SIGN_DELAY:
            delta = self.signs[0] << step
        if len(self.signs) > SIGN_DELAY:
            del self.signs[0]
        self.phase = (self.phase + self.freq) & MASK32
        self.freq = (self.freq + delta) & MASK32
        self.count += 1
        return y_re, y_im


class NotchChain:
    """Four notches in cascade. Seeds and engage changes apply from the next sample on."""

    def __init__(self, shift=6, step=12, freeze=False):
        self.shift = shift
        self.step = step
        self.freeze = freeze
        self.notches = [Notch() for _ in range(NOTCHES)]

    def seed(self, t, freq):
        self.notches[t].seed = freq & MASK32

    def engage(self, t, on=True):
        notch = self.notches[t]
        if on and not notch.engaged:
            notch.start = True
        notch.engaged = on

    def freqs(self):
        return [notch.freq for notch in self.notches]

    def sample(self, s_re, s_im, gap=False):
        """One tap sample (8-bit parts) to one stream output sample."""
        u_re, u_im = 64 * s_re, 64 * s_im
        for notch in self.notches:
            u_re, u_im = notch.step(u_re, u_im, gap, self.shift, self.step, self.freeze)
        return min(127, max(-128, (u_re + 32) >> 6)), min(127, max(-128, (u_im + 32) >> 6))

    def run(self, tap_re, tap_im, gap=None, events=None):
        """Stream output for a run of tap samples.

        events maps a sample index to a list of calls, each ("seed", t, freq) or ("engage", t, on),
        made before that sample.
        """
        tap_re = np.asarray(tap_re, dtype=np.int64).tolist()
        tap_im = np.asarray(tap_im, dtype=np.int64).tolist()
        gap = [False] * len(tap_re) if gap is None else np.asarray(gap, dtype=bool).tolist()
        events = events or {}
        out_re = np.empty(len(tap_re), dtype=np.int64)
        out_im = np.empty(len(tap_re), dtype=np.int64)
        for n, (s_re, s_im, flag) in enumerate(zip(tap_re, tap_im, gap)):
            for kind, t, value in events.get(n, ()):
                getattr(self, kind)(t, value)
            out_re[n], out_im[n] = self.sample(s_re, s_im, flag)
        return out_re, out_im


def tone_power(x_re, x_im, freq):
    """Power of the part of x at freq (cycles per sample), |mean(x e^(-j2 pi freq n))|^2."""
    x = np.asarray(x_re, dtype=np.float64) + 1j * np.asarray(x_im, dtype=np.float64)
    n = np.arange(len(x))
    return float(np.abs(np.mean(x * np.exp(-2j * np.pi * freq * n))) ** 2)

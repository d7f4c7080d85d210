"""Bit-accurate front-end stream: mode decode, DC removal, mixer, CIC, half-band, ticks, gap and flush flags."""
import math
from dataclasses import dataclass

import numpy as np

from .tickorder import wrap

RATE_20M, RATE_4M, RATE_2M = 2, 1, 0
CIC_TAPS = np.array([1, 3, 6, 10, 15, 18, 19, 18, 15, 10, 6, 3, 1], dtype=np.int64)
HALF_BAND_TAPS = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3], dtype=np.int64)
# both filters are symmetric, so an output carries the input of its tick delayed by half its span
GROUP_DELAY_TICKS = {RATE_20M: 0, RATE_4M: 6, RATE_2M: 6 + 5 * 5}


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


COS_TABLE = np.array([round_away(127.0 * math.cos(2.0 * math.pi * (p + 0.5) / 512.0)) for p in range(512)], dtype=np.int64)
SIN_TABLE = np.array([round_away(127.0 * math.sin(2.0 * math.pi * (p + 0.5) / 512.0)) for p in range(512)], dtype=np.int64)


def sat8(x):
    return np.clip(x, -128, 127)


def decode(port, mode):
    """Port value to the odd level (2v + 1) * 2^(4 - b), b = mode + 1."""
    port = np.asarray(port, dtype=np.int64)
    bits = np.asarray(mode, dtype=np.int64) + 1
    low = port & ((1 << bits) - 1)
    code = np.where(low >> (bits - 1), low - (1 << bits), low)
    return (2 * code + 1) << (4 - bits)


@dataclass
class DcState:
    i: int = 0
    q: int = 0


def dc_removal(levels_i, levels_q, shift, state):
    """y = 16 L - floor(A / 4096) with A tracking 65536 L; A carries on across runs."""
    if shift == 0:
        return 16 * np.asarray(levels_i, dtype=np.int64), 16 * np.asarray(levels_q, dtype=np.int64)
    out_i = np.empty(len(levels_i), dtype=np.int64)
    out_q = np.empty(len(levels_q), dtype=np.int64)
    acc_i, acc_q = state.i, state.q
    for n, (level_i, level_q) in enumerate(zip(np.asarray(levels_i).tolist(), np.asarray(levels_q).tolist())):
        out_i[n] = 16 * level_i - (acc_i >> 12)
        out_q[n] = 16 * level_q - (acc_q >> 12)
        acc_i += (65536 * level_i - acc_i) >> shift
        acc_q += (65536 * level_q - acc_q) >> shift
    state.i, state.q = acc_i, acc_q
    return out_i, out_q


def mix(y_i, y_q, if_freq):
    """Rotate a run by minus the NCO phase, theta_n = n * F, and round to M."""
    n = np.arange(len(y_i), dtype=np.uint64)
    with np.errstate(over="ignore"):
        theta = (n * np.uint64(if_freq & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    p = (theta >> np.uint64(23)).astype(np.int64)
    cos, sin = COS_TABLE[p], SIN_TABLE[p]
    p_i = y_i * cos + y_q * sin
    p_q = y_q * cos - y_i * sin
    return (p_i + 64) >> 7, (p_q + 64) >> 7


def filter_run(values, taps):
    """Causal FIR over one run, samples before the run taken as zero."""
    return np.convolve(values, taps)[: len(values)]


@dataclass
class StreamOut:
    tick: np.ndarray
    i: np.ndarray
    q: np.ndarray
    gap: np.ndarray
    flush: np.ndarray = None


def process_run(ticks, levels_i, levels_q, rate, if_freq, dc_shift, dc_state):
    """One run of consecutive processed samples to output samples (ticks, i, q)."""
    y_i, y_q = dc_removal(levels_i, levels_q, dc_shift, dc_state)
    m_i, m_q = mix(y_i, y_q, if_freq)
    if rate == RATE_20M:
        return ticks, sat8((m_i + 2) >> 2), sat8((m_q + 2) >> 2)
    c_i, c_q = filter_run(m_i, CIC_TAPS), filter_run(m_q, CIC_TAPS)
    cic = ticks % 5 == 4
    c_ticks, c_i, c_q = ticks[cic], c_i[cic], c_q[cic]
    if rate == RATE_4M:
        return c_ticks, sat8((c_i + 64) >> 7), sat8((c_q + 64) >> 7)
    h_i, h_q = filter_run(c_i, HALF_BAND_TAPS), filter_run(c_q, HALF_BAND_TAPS)
    half = c_ticks % 10 == 9
    return c_ticks[half], sat8((h_i[half] + 32768) >> 16), sat8((h_q[half] + 32768) >> 16)


def run_stream(i_port, q_port, mode, valid, rate, if_freq=0, dc_shift=0, first_tick=0, restarts=(),
               flush_restarts=()):
    """Output of one stream for consecutive FIFO entries starting at first_tick.

    The first entry is taken as fresh (first after a reset), so it restarts the stream with the
    flush flag. ``restarts`` lists further entry numbers before which a register write restarts
    it, and ``flush_restarts`` those before which a write changes RATE, BAND or IF_FREQ.
    """
    valid = np.asarray(valid, dtype=bool)
    count = len(valid)
    # 48-bit ticks, whose residues modulo 5 and 10 the decimators follow across the wrap
    ticks = wrap(first_tick + np.arange(count, dtype=np.int64))
    levels_i = decode(i_port, mode)
    levels_q = decode(q_port, mode)
    breaks = np.zeros(count + 1, dtype=bool)
    flushes = np.zeros(count + 1, dtype=bool)
    breaks[0] = flushes[0] = True
    for entry in restarts:
        breaks[entry] = True
    for entry in flush_restarts:
        breaks[entry] = flushes[entry] = True
    breaks[:count] |= ~valid
    breaks[1:count] |= ~valid[:-1]

    # flush causes add up until a run gives its first output
    dc_state = DcState()
    pieces = []
    start = 0
    pending = False
    for entry in range(1, count + 1):
        if entry == count or breaks[entry]:
            pending |= bool(flushes[start])
            keep = np.nonzero(valid[start:entry])[0] + start
            if len(keep):
                t, out_i, out_q = process_run(ticks[keep], levels_i[keep], levels_q[keep], rate, if_freq, dc_shift, dc_state)
                gap = np.zeros(len(t), dtype=np.int64)
                flush = np.zeros(len(t), dtype=np.int64)
                if len(t):
                    gap[0] = 1
                    flush[0] = int(pending)
                    pending = False
                pieces.append((t, out_i, out_q, gap, flush))
            start = entry
    if not pieces:
        empty = np.zeros(0, dtype=np.int64)
        return StreamOut(empty, empty, empty, empty, empty)
    return StreamOut(*(np.concatenate([piece[k] for piece in pieces]) for k in range(5)))

"""Bit-accurate snapshot quantizer, word packing and window bookkeeping."""
import numpy as np

from .tickorder import TICK_HALF, diff, wrap

TICKS_PER_SAMPLE = {0: 10, 1: 5, 2: 1}
WORDS = 32768
LANES = 8


def quantize(values, thresh):
    """8-bit component to its 2-bit code: bit 1 sign, bit 0 for |x| >= THRESH."""
    values = np.asarray(values, dtype=np.int64)
    return ((values < 0).astype(np.int64) << 1) | (np.abs(values) >= thresh).astype(np.int64)


def pack_words(i_codes, q_codes):
    """Whole words of a session: lane k in bits [4k+3:4k], I low and Q high."""
    whole = len(i_codes) // LANES * LANES
    nibbles = (np.asarray(q_codes[:whole], dtype=np.int64) << 2) | np.asarray(i_codes[:whole], dtype=np.int64)
    lanes = nibbles.reshape(-1, LANES) << (4 * np.arange(LANES, dtype=np.int64))
    return lanes.sum(axis=1)


def window_start(request_tick, session_tick, rate):
    """First session sample at or after the request tick, or None for a gap error.

    The offset from the session's first tick is taken modulo 2^48, and an offset that is
    before zero in tick order reaches back before the session (doc/interface.rst, Tick order).
    """
    r = TICKS_PER_SAMPLE[rate]
    offset = wrap(request_tick - session_tick + r - 1)
    if offset >= TICK_HALF:
        return None
    return offset // r


def job_samples(out, thresh, start_tick, rate):
    """Snapshot codes from job sample 0 (first tick >= START_TICK with tick mod R = R - 1).

    ``out`` is a front-end stream output of one session (no gap after its first sample).
    """
    r = TICKS_PER_SAMPLE[rate]
    first = wrap(start_tick + ((r - 1 - start_tick) % r))
    # positions in tick order from the session's first sample, which may lie before a wrap
    begin = int(np.searchsorted(diff(np.asarray(out.tick, dtype=np.int64), int(out.tick[0])),
                                diff(first, int(out.tick[0])))) if len(out.tick) else 0
    if begin >= len(out.tick) or out.tick[begin] != first:
        raise ValueError(f"no captured sample at tick {first}")
    if out.gap[begin + 1 :].any():
        raise ValueError("the session restarts inside the job")
    return quantize(out.i[begin:], thresh), quantize(out.q[begin:], thresh)

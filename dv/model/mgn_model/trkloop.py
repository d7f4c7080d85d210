"""Closed tracking loops on the bit-accurate layer: a channel and the loop assist together."""
from dataclasses import dataclass

import numpy as np

from . import lpa, trk
from .tickorder import diff, wrap


@dataclass
class BusDump:
    """A dump as the loop assist receives it."""

    ch: int
    gen: int
    ms: int
    flags: int
    e_i: int
    e_q: int
    p_i: int
    p_q: int
    l_i: int
    l_q: int
    carr_freq: int
    code_freq: int
    epoch: int = None
    lost: bool = False
    tick: int = 0
    ve_i: int = 0
    ve_q: int = 0
    vl_i: int = 0
    vl_q: int = 0
    boc: bool = False

    @classmethod
    def from_sums(cls, channel, dump, carr_freq=0, code_freq=0, epoch_ms=1, boc=False):
        """From a dump with sums, ms (epochs), flags, gen and its closing epoch (the model's or the design's).

        The bus carries the length in ms, the epochs times EPOCH_MS, and the jump flag as flag [4].
        """
        s = dump.sums
        flags = dump.flags | int(getattr(dump, "jump", False)) << 4
        if (epoch_ms or 1) > 1:
            flags |= 2
        return cls(ch=channel, gen=dump.gen, ms=(dump.ms * (epoch_ms or 1)) & 0x1F, flags=flags, e_i=s[2], e_q=s[3],
                   p_i=s[4], p_q=s[5], l_i=s[6], l_q=s[7], carr_freq=carr_freq, code_freq=code_freq,
                   epoch=start_epoch(dump), tick=dump.tick, ve_i=s[0], ve_q=s[1], vl_i=s[8], vl_q=s[9], boc=boc)

    @classmethod
    def from_model(cls, channel, dump, boc=False):
        return cls.from_sums(channel, dump, dump.carr_freq, dump.code_freq, epoch_ms=dump.epoch_ms, boc=boc)


def start_epoch(dump):
    """The epoch at which the dump's first sample was taken (trk_dump_epoch), from its closing epoch."""
    return (dump.epoch - dump.ms) % 20


def carrier_coefficients(rate_hz, dump_s, pll_bn=15.0, fll_bn=0.0, shift=None):
    """CK1, CK2, CKF and CG for an FLL-aided second-order PLL (damping 0.707) at this stream rate.

    A phase error unit is 2^-16 cycle and an integrator unit 2^-24 NCO word, so
    one Hz is 2^32 / rate × 2^24 integrator units. Without a shift, the smallest
    one that keeps every coefficient in 16 bits is taken.
    """
    omega = pll_bn / 0.53
    gains = (2 * 0.707 * omega, omega * omega * dump_s, 4 * fll_bn)
    for trial in ([shift] if shift is not None else range(16)):
        unit = 2**32 / rate_hz * 2**24 / 2**16 / 2**trial
        values = [round(g * unit) for g in gains]
        if all(abs(v) <= 32767 for v in values):
            return values[0], values[1], values[2], trial
    raise ValueError("loop gains too large for the coefficient format")


def code_coefficients(rate_hz, dump_s, dll_bn=1.0, spacing_chips=0.5, shift=None):
    """DK1 (DK2 zero) for the normalized early-minus-late envelope at this spacing."""
    unit = 2**32 / rate_hz * 2**24
    chips_per_count = (1.0 - spacing_chips) / 32768.0
    for trial in ([shift] if shift is not None else range(16)):
        dk1 = round(4 * dll_bn * chips_per_count * unit / 2**trial)
        if abs(dk1) <= 32767:
            return dk1, 0, trial
    raise ValueError("code loop gain too large for the coefficient format")


def close_loop(channel, stream, assist, channel_index=0, latency_ticks=120, gen=1, max_dumps=None,
               jump_latency_ticks=20):
    """Run a channel with the loop assist writing its words back after each dump.

    Returns the dumps and, per dump, the loop assist's outcome. An update is in
    force from the first sample at or after the dump's last tick plus the latency,
    and a jump the side-peak monitor asks for begins at the dump's last tick plus
    its own latency.
    """
    boc = bool(channel.config.fields.get("boc_k", 0))
    ticks_all = np.asarray(stream.tick, dtype=np.int64)
    keep = channel.taken(ticks_all)
    ticks = ticks_all[keep]
    x_i = np.asarray(stream.i, dtype=np.int64)[keep]
    x_q = np.asarray(stream.q, dtype=np.int64)[keep]
    gap = np.asarray(stream.gap, dtype=np.int64)[keep]
    # distances from the start, in order across the tick wrap
    positions = diff(ticks, channel.start.tick)
    words = (channel.start.carr_freq, channel.start.code_freq)
    pending = []
    outcomes = []
    position = 0
    count = len(ticks)
    while position < count:
        end = count
        if pending:
            end = max(int(np.searchsorted(positions, diff(pending[0][0], channel.start.tick))), position)
            if end == position:
                words = pending.pop(0)[1:]
                channel.freq_changes.append((int(ticks[position]), words[0], words[1]))
                continue
        # compute no further than one dump ahead
        dump_ms = min(max(channel.config.dump_ms, 1), 20) + 1
        ahead = int(dump_ms * channel.epoch_len * 2**32 / max(words[1] & 0xFFFFFFFF, 1)) + 16
        end = min(end, position + ahead)
        before = len(channel.dumps)
        used = channel.feed(ticks[position:end], x_i[position:end], x_q[position:end], gap[position:end],
                            words[0], words[1], stop_at_dump=True)
        position += used
        for dump in channel.dumps[before:]:
            outcome = assist.handle(BusDump.from_model(channel_index, dump, boc=boc), gen)
            outcomes.append(outcome)
            if outcome.side_peak is not None and outcome.side_peak.jump is not None:
                channel.jump.requests.append((dump.tick + jump_latency_ticks, outcome.side_peak.jump[2]))
            if outcome.update is not None:
                pending.append((wrap(dump.tick + latency_ticks), outcome.update[0], outcome.update[1]))
            if outcome.bitsync is not None:
                channel.bitsync.append((wrap(dump.tick + latency_ticks), outcome.bitsync))
        if max_dumps is not None and len(channel.dumps) >= max_dumps:
            break
    return channel.dumps, outcomes

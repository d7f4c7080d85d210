"""Bit-accurate tracking channel: NCOs, carrier wipe, taps, epochs, dumps and latches."""
import math
from dataclasses import dataclass, field

import numpy as np

from . import cgen

MASK32 = 0xFFFFFFFF
MASK64 = 2**64 - 1
TAPS = ("VE", "E", "P", "L", "VL")
SLOT_BOTH, SLOT_CM, SLOT_CL = 0, 1, 2

SIN_TABLE = np.array([math.floor(127.0 * math.sin(2.0 * math.pi * m / 64.0) + 0.5) for m in range(64)],
                     dtype=np.int64)
COS_TABLE = SIN_TABLE[(np.arange(64) + 16) % 64]


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def hz_to_word(hz, rate_hz):
    """Frequency word in cycles (or chip steps) per sample × 2^32, rounded."""
    return int(round(hz / rate_hz * 2**32))


@dataclass
class ChannelConfig:
    """The channel registers that shape the arithmetic."""

    fields: dict
    l2c_sel: int = cgen.L2C_BOTH
    pilot_wipe: bool = False
    data_wipe: bool = False
    slot_sel: int = SLOT_BOTH
    dump_ms: int = 1
    start_period: int = 0
    epoch_steps: int = 0
    spacing_el: int = 128
    spacing_v: int = 256
    data_bits: int = 0

    def generator(self):
        return cgen.Generator(self.fields, self.l2c_sel)

    def ctrl_word(self, stream):
        return (stream | int(self.pilot_wipe) << 1 | int(self.data_wipe) << 2 | self.slot_sel << 4
                | self.dump_ms << 8 | self.start_period << 16)

    def gen_ctrl_word(self):
        f = self.fields
        return (f.get("gen_mode", 0) | f["g1_len"] << 4 | f.get("g2_len", 1) << 9 | f.get("ovl_len", 0) << 14
                | f.get("ovl_en", 0) << 19 | self.l2c_sel << 20)

    def register_writes(self, stream):
        """(name, value) pairs for the channel page, in the order firmware writes them."""
        f = self.fields
        return [
            ("GEN_CTRL", self.gen_ctrl_word()),
            ("GEN_LEN", f["gen_len"]),
            ("G1_TAPS", f["g1_taps"]),
            ("G1_INIT", f["g1_init"]),
            ("G2_TAPS", f.get("g2_taps", 0)),
            ("G2_INIT", f.get("g2_init", 0)),
            ("G1_RESET", f.get("g1_reset", 0)),
            ("OVERLAY", f.get("overlay", 0)),
            ("EPOCH_STEPS", self.epoch_steps),
            ("SPACING", self.spacing_el | self.spacing_v << 16),
            ("DATA_BITS", self.data_bits),
            ("CTRL", self.ctrl_word(stream)),
        ]


@dataclass
class Start:
    tick: int
    chip: int
    code_phase: int
    carr_phase: int
    carr_freq: int
    code_freq: int


@dataclass
class DumpOut:
    sums: tuple
    tick: int
    ms: int
    flags: int
    epoch: int
    gen: int
    carr_freq: int
    code_freq: int
    first_tick: int


@dataclass
class Latch:
    index: int
    slot: int
    period: int
    code: int
    cycles: int
    carr: int


@dataclass
class RunResult:
    dumps: list
    latches: dict
    sample_ticks: np.ndarray
    phases: dict = field(default_factory=dict)


class Channel:
    """One run of a channel from its start to its stop (or the end of the samples).

    ``freq_changes`` lists (tick, carr_freq, code_freq): the words in force for
    samples with that tick on. ``bitsync`` lists (tick, edge): bit sync set
    for the epochs that begin at or after that tick. ``gens`` lists (tick, gen):
    the generation from samples with that tick on. ``data_bits`` lists
    (tick, bits): the DATA_BITS register from that tick on.
    """

    def __init__(self, config, start, freq_changes=(), stop_tick=None, bitsync=(), gens=((0, 1),),
                 data_bits=None):
        self.config = config
        self.start = start
        self.freq_changes = sorted(freq_changes)
        self.stop_tick = stop_tick
        self.bitsync = sorted(bitsync)
        self.gens = sorted(gens)
        self.data_bits = sorted(data_bits) if data_bits is not None else [(0, config.data_bits)]
        self.generator = config.generator()
        both = self.generator.both
        self.both = both
        self.period_steps = self.generator.chips_per_period
        steps = config.epoch_steps
        self.epoch_len = self.period_steps if steps == 0 else steps
        chip = start.chip if start.chip <= config.fields["gen_len"] else 0
        self.start_position = 2 * chip if both else chip

    # positions
    def replica(self, positions):
        """Replica value (+1, -1 or 0) of absolute positions counted from the start period's index 0."""
        cpp = self.period_steps
        chips = _chips_at(self.generator, np.mod(positions, cpp))
        value = 1 - 2 * chips.astype(np.int64)
        f = self.config.fields
        if self.config.pilot_wipe and f.get("ovl_en", 0) and f.get("ovl_len", 0):
            period = np.mod(self.config.start_period + np.floor_divide(positions, cpp), f["ovl_len"])
            overlay = (f["overlay"] >> period) & 1
            value = value * (1 - 2 * overlay)
        if self.both and self.config.slot_sel in (SLOT_CM, SLOT_CL):
            slot = np.mod(positions, 2)
            drop = slot == (1 if self.config.slot_sel == SLOT_CM else 0)
            value = np.where(drop, 0, value)
        return value

    def overlay_period(self, positions):
        f = self.config.fields
        if not f.get("ovl_len", 0):
            return np.zeros_like(positions)
        return np.mod(self.config.start_period + np.floor_divide(positions, self.period_steps), f["ovl_len"])

    def index_slot(self, positions):
        wrapped = np.mod(positions, self.period_steps)
        if self.both:
            return wrapped >> 1, wrapped & 1
        return wrapped, np.zeros_like(wrapped)

    # run
    def taken(self, ticks):
        """Mask of the stream samples that are samples of the run."""
        keep = ticks >= self.start.tick
        if self.stop_tick is not None:
            keep &= ticks < self.stop_tick
        return keep

    def _piecewise(self, ticks, changes, initial):
        values = np.full(len(ticks), initial, dtype=np.int64)
        for tick, value in changes:
            values[ticks >= tick] = value
        return values

    def run(self, stream, epoch_ticks=()):
        """Process the stream samples (trksig.StreamSamples or fe.StreamOut)."""
        ticks_all = np.asarray(stream.tick, dtype=np.int64)
        keep = self.taken(ticks_all)
        ticks = ticks_all[keep]
        x_i = np.asarray(stream.i, dtype=np.int64)[keep]
        x_q = np.asarray(stream.q, dtype=np.int64)[keep]
        gap = np.asarray(stream.gap, dtype=np.int64)[keep]
        count = len(ticks)
        start = self.start

        # frequency words in force per sample
        carr_words = self._piecewise(ticks, [(t, c) for t, c, _ in self.freq_changes], start.carr_freq)
        code_words = self._piecewise(ticks, [(t, k) for t, _, k in self.freq_changes], start.code_freq)
        carr_signed = np.array([signed32(int(w)) for w in carr_words], dtype=np.int64) if count else carr_words
        code_unsigned = code_words & MASK32

        # carrier phase {C, theta} before each sample, modulo 2^64
        steps = np.concatenate([[0], np.cumsum(carr_signed[:-1])]) if count else carr_signed
        carrier = (np.uint64(start.carr_phase & MASK32) + steps.astype(np.uint64))
        theta = (carrier & np.uint64(MASK32)).astype(np.int64)
        cycles = ((carrier >> np.uint64(32)) & np.uint64(MASK32)).astype(np.int64)

        # code phase before each sample: prompt steps and fraction
        code_total = start.code_phase + (np.concatenate([[0], np.cumsum(code_unsigned[:-1])]) if count else code_unsigned)
        prompt = self.start_position + (code_total >> 32)
        frac = code_total & MASK32

        # carrier wipe
        m = theta >> 26
        sin, cos = SIN_TABLE[m], COS_TABLE[m]
        u_i = x_i * cos + x_q * sin
        u_q = x_q * cos - x_i * sin
        w_i = (u_i + 64) >> 7
        w_q = (u_q + 64) >> 7

        # epoch beginnings
        stepped = np.zeros(count, dtype=bool)
        if count > 1:
            stepped[1:] = prompt[1:] != prompt[:-1]
        in_period = np.mod(prompt, self.period_steps)
        begins = stepped & (np.mod(in_period, self.epoch_len) == 0)
        begin_at = np.flatnonzero(begins)
        numbers = (np.arange(len(begin_at)) + 1) % 20

        # dumps, epoch by epoch
        dump_ms = min(max(self.config.dump_ms, 1), 20)
        edges = []
        open_at = None
        held = 0
        for k, sample in enumerate(begin_at):
            tick = ticks[sample]
            sync = None
            for sync_tick, edge in self.bitsync:
                if sync_tick <= tick:
                    sync = edge
            if open_at is None:
                open_at, held = sample, 0
                open_number = numbers[k]
                open_aligned = sync is not None and numbers[k] == sync
                continue
            held += 1
            if held >= dump_ms or (sync is not None and numbers[k] == sync):
                edges.append((open_at, sample, held, numbers[k], open_aligned))
                open_at, held = sample, 0
                open_aligned = sync is not None and numbers[k] == sync

        # data wipe per sample: bit e of DATA_BITS copied at the dump's first sample
        sign = np.ones(count, dtype=np.int64)
        if self.config.data_wipe:
            epoch_index = np.cumsum(begins)
            for first, last, held, _, _ in edges:
                bits = self._data_bits_at(ticks[first])
                e = epoch_index[first:last] - epoch_index[first]
                sign[first:last] = 1 - 2 * ((bits >> e) & 1)
            if open_at is not None:
                bits = self._data_bits_at(ticks[open_at])
                e = epoch_index[open_at:] - epoch_index[open_at]
                sign[open_at:] = 1 - 2 * ((bits >> np.minimum(e, 31)) & 1)
        w_i = w_i * sign
        w_q = w_q * sign

        # taps
        offsets = {"VE": self.config.spacing_v, "E": self.config.spacing_el, "P": 0,
                   "L": -self.config.spacing_el, "VL": -self.config.spacing_v}
        top = frac >> 24
        products = []
        for name in TAPS:
            position = prompt + np.floor_divide(top + offsets[name], 256)
            r = self.replica(position)
            products.append((r * w_i, r * w_q))

        prefix = [(np.concatenate([[0], np.cumsum(p_i)]), np.concatenate([[0], np.cumsum(p_q)])) for p_i, p_q in products]
        gap_prefix = np.concatenate([[0], np.cumsum(gap)])
        dumps = []
        for first, last, held, number, aligned in edges:
            sums = []
            for p_i, p_q in prefix:
                sums.extend([int(p_i[last] - p_i[first]), int(p_q[last] - p_q[first])])
            since = 0 if not dumps else dumps[-1][1]
            gap_flag = int(gap_prefix[last] - gap_prefix[since] > 0)
            flags = (gap_flag | int(aligned) << 1 | int(self.config.data_wipe) << 2
                     | int(self.config.pilot_wipe) << 3)
            dumps.append((first, last, DumpOut(sums=tuple(sums), tick=int(ticks[last - 1]), ms=held, flags=flags,
                                               epoch=int(number), gen=self._gen_at(ticks[first]),
                                               carr_freq=int(carr_words[last]) & MASK32,
                                               code_freq=int(code_words[last]) & MASK32,
                                               first_tick=int(ticks[first]))))

        latches = {}
        index, slot = self.index_slot(prompt)
        period = self.overlay_period(prompt)
        for tick in epoch_ticks:
            hit = np.flatnonzero(ticks == tick)
            if len(hit):
                n = hit[0]
                latches[tick] = Latch(index=int(index[n]), slot=int(slot[n]), period=int(period[n]),
                                      code=int(frac[n]), cycles=int(cycles[n]), carr=int(theta[n]))
        result = RunResult(dumps=[d for _, _, d in dumps], latches=latches, sample_ticks=ticks)
        result.phases = dict(prompt=prompt, frac=frac, theta=theta, cycles=cycles)
        return result

    def _data_bits_at(self, tick):
        bits = self.data_bits[0][1]
        for at, value in self.data_bits:
            if at <= tick:
                bits = value
        return bits

    def _gen_at(self, tick):
        gen = self.gens[0][1]
        for at, value in self.gens:
            if at <= tick:
                gen = value
        return gen & 0xF


def _chips_at(gen, positions):
    """Generator chips at stream positions within one period (vectorized)."""
    positions = np.asarray(positions, dtype=np.int64)
    if gen.both:
        index, slot = positions >> 1, positions & 1
    else:
        index, slot = positions, np.zeros_like(positions)
    g1 = gen.g1[index % len(gen.g1)]
    g2 = gen.g2[index]
    if gen.mode == 0:
        return g1 ^ g2
    if gen.mode == 1:
        return g1
    if gen.l2c_sel == cgen.L2C_CL:
        return g2
    if gen.l2c_sel == cgen.L2C_CM:
        return g1
    return np.where(slot == 0, g1, g2).astype(np.uint8)


def start_for(signal, tick, rate_hz, both=False):
    """Start words that put the prompt and carrier on a generated signal at this tick.

    ``signal`` is a trksig.Signal. With ``both`` the code counts chip steps of the
    L2C multiplex, which trksig already uses as its chip unit.
    """
    chips = float(signal.code_chips([tick])[0])
    length = len(signal.components[0].code)
    whole = math.floor(chips)
    position = whole % length
    fraction = int((chips - whole) * 2**32) & MASK32
    chip = position // 2 if both else position
    if both and position % 2:
        # start on the slot-0 step before, one step of fraction back
        fraction = 0
        chip = (position + 1) // 2 % (length // 2)
    cycles = float(signal.carrier_cycles([tick])[0])
    carr_phase = int((cycles - math.floor(cycles)) * 2**32) & MASK32
    carr_freq = hz_to_word(signal.doppler_at(tick), rate_hz) & MASK32
    code_freq = hz_to_word(signal.chip_rate_at(tick), rate_hz) & MASK32
    return Start(tick=tick, chip=chip, code_phase=fraction, carr_phase=carr_phase, carr_freq=carr_freq,
                 code_freq=code_freq)

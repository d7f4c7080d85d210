"""Bit-accurate tracking channel: NCOs, carrier wipe, taps, epochs, dumps and latches."""
import math
from dataclasses import dataclass, field

import numpy as np

from . import boc, cgen
from .jump import JumpState, half_period
from .tickorder import at_or_after, diff, order_key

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
    epoch_ms: int = 1
    memory: object = None

    def generator(self):
        return cgen.Generator(self.fields, self.l2c_sel, self.memory)

    def ctrl_word(self, stream):
        return (stream | int(self.pilot_wipe) << 1 | int(self.data_wipe) << 2 | self.slot_sel << 4
                | self.dump_ms << 8 | self.start_period << 16 | (self.epoch_ms & 0x1F) << 27)

    def gen_ctrl_word(self):
        f = self.fields
        return (f.get("gen_mode", 0) | f["g1_len"] << 4 | f.get("g2_len", 1) << 9 | f.get("ovl_len", 0) << 14
                | f.get("ovl_en", 0) << 19 | self.l2c_sel << 20 | boc_ctrl_bits(f))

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
    jump: bool = False
    epoch_ms: int = 1

    @property
    def bus_ms(self):
        """trk_dump_ms: the dump's length in ms, its epochs times EPOCH_MS, in five bits."""
        return (self.ms * self.epoch_ms) & 0x1F

    @property
    def bus_flags(self):
        """trk_dump_flags: the page's four flags and the jump flag."""
        return self.flags | int(self.jump) << 4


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
    the generation from samples with that tick on (the start tick's, 1, when
    not given). ``data_bits`` lists (tick, bits): the DATA_BITS register from
    that tick on. Ticks are 48-bit and compared in tick order, so a run may
    cross the wrap at 2^48; the lists are kept in tick order from the start.

    ``run`` processes a whole stream; ``feed`` takes samples in pieces of
    constant frequency words, which a closed-loop run needs.
    """

    def __init__(self, config, start, freq_changes=(), stop_tick=None, bitsync=(), gens=None,
                 data_bits=None, jumps=()):
        self.config = config
        self.start = start
        order = order_key(start.tick)
        self.freq_changes = sorted(freq_changes, key=lambda change: order(change[0]))
        self.stop_tick = stop_tick
        self.bitsync = sorted(bitsync, key=lambda entry: order(entry[0]))
        self.gens = sorted(gens if gens is not None else [(start.tick, 1)], key=lambda entry: order(entry[0]))
        self.data_bits = (sorted(data_bits, key=lambda entry: order(entry[0])) if data_bits is not None
                          else [(start.tick, config.data_bits)])
        self.generator = config.generator()
        self.both = self.generator.both
        self.period_steps = self.generator.chips_per_period
        steps = config.epoch_steps
        self.epoch_len = self.period_steps if steps == 0 else steps
        chip = start.chip if start.chip <= config.fields["gen_len"] else 0
        self.start_position = 2 * chip if self.both else chip
        offsets = {"VE": config.spacing_v, "E": config.spacing_el, "P": 0, "L": -config.spacing_el,
                   "VL": -config.spacing_v}
        self.offsets = [offsets[name] for name in TAPS]

        # running state
        self.carrier = start.carr_phase & MASK64
        self.code_total = (self.start_position << 32) + (start.code_phase & MASK32)
        self.taken_count = 0
        self.last_prompt = None
        self.epoch_number = 0
        self.open = False
        self.held = 0
        self.aligned = False
        self.sums = [0] * 10
        self.gap_since = False
        self.first_tick = None
        self.dump_gen = None
        self.wipe_copy = False
        self.bits_copy = 0
        self.epoch_in_dump = 0
        self.dumps = []
        self.latches = {}
        self._setup_jumps(jumps)

    # code jumps
    def _setup_jumps(self, jumps):
        """Requests as (tick, direction). One before the start or at the stop finds the channel out of RUN."""
        self.jump = JumpState(half=half_period(self.config.fields.get("boc_k", 0)))
        self.jump_in_dump = False
        order = order_key(self.start.tick)
        for tick, direction in sorted(jumps, key=lambda request: order(request[0])):
            outside = (not at_or_after(tick, self.start.tick)
                       or (self.stop_tick is not None and at_or_after(tick, self.stop_tick)))
            (self.jump.refused if outside else self.jump.requests).append((tick, direction))

    @property
    def epoch_ms(self):
        return self.config.epoch_ms or 1

    # positions
    def replica(self, positions):
        """Replica value (+1, -1 or 0) of absolute positions counted from the start period's index 0."""
        cpp = self.period_steps
        chips = _chips_at(self.generator, np.mod(positions, cpp))
        value = 1 - 2 * chips.astype(np.int64)
        f = self.config.fields
        if self.config.pilot_wipe and f.get("ovl_en", 0) and self.generator.overlay_length:
            overlay = self.generator.overlay_of_period(self.overlay_period(positions))
            value = value * (1 - 2 * overlay.astype(np.int64))
        if self.both and self.config.slot_sel in (SLOT_CM, SLOT_CL):
            slot = np.mod(positions, 2)
            drop = slot == (1 if self.config.slot_sel == SLOT_CM else 0)
            value = np.where(drop, 0, value)
        return value

    def tap_replica(self, prompt, top, offset):
        """Replica of one tap: the chip of its position times the subcarrier at its own phase."""
        value = self.replica(prompt + np.floor_divide(top + offset, 256))
        if self.generator.boc_k:
            value = value * self.generator.subcarrier((top + offset) & 0xFF)
        return value

    def overlay_period(self, positions):
        length = self.generator.overlay_length
        if not length:
            return np.zeros_like(positions)
        return np.mod(self.config.start_period + np.floor_divide(positions, self.period_steps), length)

    def index_slot(self, positions):
        wrapped = np.mod(positions, self.period_steps)
        if self.both:
            return wrapped >> 1, wrapped & 1
        return wrapped, np.zeros_like(wrapped)

    def taken(self, ticks):
        """Mask of the stream samples that are samples of the run: at or after the start tick and
        before the stop tick, in tick order."""
        keep = at_or_after(ticks, self.start.tick)
        if self.stop_tick is not None:
            keep &= ~at_or_after(ticks, self.stop_tick)
        return keep

    @staticmethod
    def _at(schedule, tick, default):
        value = default
        for at, item in schedule:
            if at_or_after(tick, at):
                value = item
        return value

    # processing
    def _close_and_open(self, tick, carr_word, code_word):
        """An epoch begins at the sample with this tick."""
        self.epoch_number = (self.epoch_number + 1) % 20
        sync = self._at(self.bitsync, tick, None)
        on_edge = sync is not None and self.epoch_number == sync
        closed = None
        if self.open:
            self.held += 1
            dump_ms = min(max(self.config.dump_ms, 1), 20)
            if self.held >= dump_ms or on_edge:
                # epochs of more than 1 ms are symbols, so every such dump is aligned
                aligned = self.aligned or self.epoch_ms > 1
                flags = (int(self.gap_since) | int(aligned) << 1 | int(self.wipe_copy) << 2
                         | int(self.config.pilot_wipe) << 3)
                closed = DumpOut(sums=tuple(self.sums), tick=self.previous_tick, ms=self.held, flags=flags,
                                 epoch=self.epoch_number, gen=self.dump_gen, carr_freq=carr_word & MASK32,
                                 code_freq=code_word & MASK32, first_tick=self.first_tick, jump=self.jump_in_dump,
                                 epoch_ms=self.epoch_ms)
                self.dumps.append(closed)
                self.gap_since = False
                self.open = False
            else:
                self.epoch_in_dump += 1
        if not self.open:
            self.open = True
            self.held = 0
            self.aligned = on_edge
            self.sums = [0] * 10
            self.first_tick = tick
            self.dump_gen = self._at(self.gens, tick, 1) & 0xF
            self.wipe_copy = self.config.data_wipe
            self.bits_copy = self._at(self.data_bits, tick, 0)
            self.epoch_in_dump = 0
            self.jump_in_dump = False
        return closed

    def feed(self, ticks, x_i, x_q, gap, carr_word, code_word, latch_ticks=(), stop_at_dump=False):
        """Samples taken with constant words. Returns how many were consumed; with stop_at_dump
        the call ends with the sample that closed a dump."""
        count = len(ticks)
        if count == 0:
            return 0
        ticks = np.asarray(ticks, dtype=np.int64)
        x_i = np.asarray(x_i, dtype=np.int64)
        x_q = np.asarray(x_q, dtype=np.int64)
        gap = np.asarray(gap, dtype=np.int64)
        index = np.arange(count, dtype=np.uint64)

        # phases before each sample
        step = np.uint64(signed32(carr_word) & MASK64)
        carrier = np.uint64(self.carrier) + step * index
        theta = (carrier & np.uint64(MASK32)).astype(np.int64)
        cycles = ((carrier >> np.uint64(32)) & np.uint64(MASK32)).astype(np.int64)
        slew, slewed = self.jump.plan(ticks, code_word)
        slew_before = np.concatenate([[0], np.cumsum(slew)[:-1]])
        total = self.code_total + (code_word & MASK32) * np.arange(count, dtype=np.int64) + slew_before
        prompt = total >> 32
        frac = total & MASK32

        # epoch beginnings
        previous = np.concatenate([[prompt[0] if self.last_prompt is None else self.last_prompt], prompt[:-1]])
        begins = (prompt != previous) & (np.mod(np.mod(prompt, self.period_steps), self.epoch_len) == 0)
        if self.last_prompt is None:
            begins[0] = False

        # carrier wipe and tap products
        m = theta >> 26
        sin, cos = SIN_TABLE[m], COS_TABLE[m]
        w_i = (x_i * cos + x_q * sin + 64) >> 7
        w_q = (x_q * cos - x_i * sin + 64) >> 7
        top = frac >> 24
        prefix = []
        for offset in self.offsets:
            r = self.tap_replica(prompt, top, offset)
            prefix.append(np.concatenate([[0], np.cumsum(r * w_i)]))
            prefix.append(np.concatenate([[0], np.cumsum(r * w_q)]))
        gap_prefix = np.concatenate([[0], np.cumsum(gap)])

        def accumulate(first, last):
            if self.open and last > first:
                sign = -1 if self.wipe_copy and (self.bits_copy >> self.epoch_in_dump) & 1 else 1
                for k in range(10):
                    self.sums[k] += sign * int(prefix[k][last] - prefix[k][first])
                if slewed[first:last].any():
                    self.jump_in_dump = True
            if gap_prefix[last] > gap_prefix[first]:
                self.gap_since = True

        consumed = count
        segment = 0
        for b in np.flatnonzero(begins).tolist():
            accumulate(segment, b)
            if b > 0:
                self.previous_tick = int(ticks[b - 1])
            closed = self._close_and_open(int(ticks[b]), carr_word, code_word)
            segment = b
            if closed is not None and stop_at_dump:
                consumed = b + 1
                break
        accumulate(segment, consumed)
        self.previous_tick = int(ticks[consumed - 1])

        for tick in latch_ticks:
            hit = np.flatnonzero(ticks[:consumed] == tick)
            if len(hit):
                n = hit[0]
                position = np.array([prompt[n]])
                idx, slot = self.index_slot(position)
                self.latches[tick] = Latch(index=int(idx[0]), slot=int(slot[0]),
                                           period=int(self.overlay_period(position)[0]), code=int(frac[n]),
                                           cycles=int(cycles[n]), carr=int(theta[n]))

        self.carrier = (self.carrier + (signed32(carr_word) & MASK64) * consumed) & MASK64
        self.code_total += (code_word & MASK32) * consumed + int(slew[:consumed].sum())
        self.jump.plan(ticks[:consumed], code_word, commit=True)
        self.last_prompt = int(prompt[consumed - 1])
        self.taken_count += consumed
        return consumed

    def run(self, stream, epoch_ticks=()):
        """Process the stream samples (trksig.StreamSamples or fe.StreamOut) of the whole run."""
        ticks_all = np.asarray(stream.tick, dtype=np.int64)
        keep = self.taken(ticks_all)
        ticks = ticks_all[keep]
        x_i = np.asarray(stream.i, dtype=np.int64)[keep]
        x_q = np.asarray(stream.q, dtype=np.int64)[keep]
        gap = np.asarray(stream.gap, dtype=np.int64)[keep]
        words = [(self.start.tick, self.start.carr_freq, self.start.code_freq)] + self.freq_changes
        # the samples of the run are at or after the start, so their distances from it are in order
        position = diff(ticks, self.start.tick)
        cuts = ([0] + [int(np.searchsorted(position, diff(tick, self.start.tick))) for tick, _, _ in words[1:]]
                + [len(ticks)])
        for k, (_, carr, code) in enumerate(words):
            first, last = cuts[k], cuts[k + 1]
            if last > first:
                self.feed(ticks[first:last], x_i[first:last], x_q[first:last], gap[first:last], carr, code,
                          epoch_ticks)
        return RunResult(dumps=list(self.dumps), latches=dict(self.latches), sample_ticks=ticks)


def boc_ctrl_bits(fields):
    return fields.get("ovl_mem", 0) << 22 | fields.get("boc_k", 0) << 24 | fields.get("boc_cos", 0) << 28


def refusal(config, code_freq):
    """REFUSE reason of a start or hand-off of an IDLE channel, or 0 when it starts."""
    return boc.channel_refusal(config.fields, code_freq)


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

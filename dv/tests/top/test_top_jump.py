"""Firmware code jumps of channels without a subcarrier near one chip step per sample, through mgn_top against
the model."""
import math

import cocotb
import numpy as np

from mgn_watchdog import watchdog
from mgn_model import jump, lpa, trk, trksig
from test_top_boc import JUMP_TICK, OP_JUMP, REFUSE, BocChannel, seed
from test_top_trk import read_latch
from top_trk import PAGE, TRK_CMD, TRK_LATCH_VALID, TRK_REG, TrackingTop

WHOLE = 1 << 32
STEP_LIMIT = jump.SLEW_MAX
# an epoch well clear of the jump's last sample, and far enough ahead to be armed in time
LATCH_DELAY_SAMPLES = 150
LATCH_PERIOD = 1 << 24
CHANGE_AFTER_SAMPLES = 90


def word(steps):
    return int(round(steps * WHOLE)) & 0xFFFFFFFF


def slices_per_jump(code_freq, direction, half=WHOLE):
    """Samples a jump takes at a constant word, from the slice rule of the BOC document."""
    if direction == jump.TOWARD_VE:
        step = min(STEP_LIMIT, WHOLE - code_freq)
    else:
        step = min(STEP_LIMIT, code_freq)
    return math.ceil(half / step)


class FastChannel:
    """A BOC_K = 0 memory-code channel with the loops out, firmware moving its words and asking for jumps."""

    def __init__(self, top, rng, channel, steps):
        self.top = top
        self.bench = BocChannel(top, rng, channel=channel, boc_k=0, steps=steps, length=255)
        self.watched = self.bench.watched
        self.decimation = trksig.RATE_DECIMATION[top.rates[self.watched.stream]]
        self.latches = []
        self.plans = []

    async def set_code_freq(self, code):
        w = self.watched
        await self.top.trk_write(PAGE * w.channel + TRK_REG["CODE_FREQ"], code)
        await self.top.env.cycles(20)
        tick, carr, seen = await self.top.read_words(w.channel, w.stream)
        assert seen == code, f"CODE_FREQ reads {seen:#x} after a write of {code:#x}"
        w.words.append((tick, carr, code))

    async def request(self, direction):
        """One firmware jump; returns the tick of its first sample from JUMP_TICK."""
        w = self.watched
        before = await self.top.trk_read(PAGE * w.channel + JUMP_TICK)
        await self.top.trk_write(TRK_CMD, w.channel | OP_JUMP << 8 | direction << 12)
        await self.top.env.cycles(12 * self.decimation)
        low = await self.top.trk_read(PAGE * w.channel + JUMP_TICK)
        assert low != before, "JUMP_TICK did not move after a jump request"
        first = self.top.full_tick(w.stream, low, self.top.now_tick())
        w.jumps.append((first, direction))
        return first

    async def arm_latch(self, tick):
        await self.top.lpa_write("EPOCH_CTRL", 0)
        await self.top.lpa_write("EPOCH_PERIOD", LATCH_PERIOD)
        await self.top.lpa_write("EPOCH_START_LO", tick & 0xFFFFFFFF)
        await self.top.lpa_write("EPOCH_START_HI", tick >> 32)
        await self.top.lpa_write("EPOCH_CTRL", 1)
        return lpa.first_epoch(tick)

    async def jump_and_latch(self, direction, code_change=None):
        """A jump, an optional CODE_FREQ write while it runs, and a latch of the code phase after it."""
        top, w = self.top, self.watched
        code = w.words[-1][2]
        first = await self.request(direction)
        changed = None
        if code_change is not None:
            await top.env.cycles(3 * CHANGE_AFTER_SAMPLES * self.decimation)
            await self.set_code_freq(code_change)
            changed = w.words[-1][0]
        # the latch sits past the longest jump the words in force allow
        longest = max(slices_per_jump(c, direction) for c in {code, w.words[-1][2]})
        epoch = await self.arm_latch(first + (longest + LATCH_DELAY_SAMPLES) * self.decimation)
        count = await top.lpa_read("EPOCH_COUNT")
        await top.follow([w.channel], epoch + 40 * self.decimation, loops=False)
        assert await top.lpa_read("EPOCH_COUNT") == count + 1, "the latch epoch did not come"
        assert await top.trk_read(TRK_LATCH_VALID) >> w.channel & 1, "no latch at the epoch"
        self.latches.append((epoch, await read_latch(top, w.channel)))
        await top.lpa_write("EPOCH_CTRL", 0)
        self.plans.append(dict(first=first, direction=direction, code=code, change=changed, epoch=epoch))
        await top.follow([w.channel], top.now_tick() + 300 * self.decimation, loops=False)

    def plain_position(self, tick):
        """Code position × 2^32 before the sample of this tick: the start, every word over its samples and
        one whole chip step for every jump begun and ended before it, as the code NCO text adds them up."""
        w = self.watched
        ticks = self.top.outputs[w.stream].tick
        ticks = ticks[(ticks >= w.start.tick) & (ticks < tick)]
        total = (w.start.chip << 32) + w.start.code_phase
        changes = w.words + [(tick, 0, 0)]
        for (begin, _, code), (end, _, _) in zip(changes[:-1], changes[1:]):
            total += code * int(np.count_nonzero((ticks >= begin) & (ticks < end)))
        for first, direction in w.jumps:
            if first < tick:
                total += WHOLE if direction == jump.TOWARD_VE else -WHOLE
        return total % (255 << 32)

    def check(self):
        w = self.watched
        epochs = [epoch for epoch, _ in self.latches]
        channel = trk.Channel(w.config, w.start, freq_changes=list(w.words[1:]), gens=[(w.start.tick, w.gen)],
                              jumps=list(w.jumps))
        result = channel.run(self.top.outputs[w.stream], epochs)
        problems = self.top.compare_dumps(w, result.dumps)

        for plan, begun in zip(self.plans, channel.jump.begun):
            samples = (begun.end_tick - begun.tick) // self.decimation + 1
            if plan["change"] is None:
                want = slices_per_jump(plan["code"], plan["direction"])
                if samples != want:
                    problems.append(f"jump at {begun.tick}: the model slews {samples} samples, the rule gives {want}")
            elif not begun.tick < plan["change"] <= begun.end_tick:
                problems.append(f"jump from {begun.tick} to {begun.end_tick}: the new word came at {plan['change']}")
            flagged = [d.seq for d in w.dumps if d.jump]
            holding = [e_seq + 1 for e_seq, e in enumerate(result.dumps)
                       if e.first_tick <= begun.end_tick and begun.tick <= e.tick]
            missing = [s for s in holding if s not in flagged]
            if missing:
                problems.append(f"jump at {begun.tick}: dumps {missing} hold slewed samples but carry no JUMP flag")
        if len(channel.jump.begun) != len(self.plans) or channel.jump.refused:
            problems.append(f"model began {len(channel.jump.begun)} of {len(self.plans)} jumps, refused "
                            f"{channel.jump.refused}")

        for epoch, latch in self.latches:
            model = result.latches.get(epoch)
            if model != latch:
                problems.append(f"latch at {epoch}: design {latch}, model {model}")
            plain = self.plain_position(epoch)
            if (latch.index << 32 | latch.code) != plain:
                problems.append(f"latch at {epoch}: design position {latch.index}:{latch.code:#x}, the words and "
                                f"jumps give {plain >> 32}:{plain & 0xFFFFFFFF:#x}")
        self.top.check_problems(problems)
        return channel


async def run_jumps(tb, rate, steps, sequence, seed_offset):
    """One channel at `steps` chip steps per sample on stream A at `rate`; sequence lists
    (CODE_FREQ to write first or None, direction, CODE_FREQ to write during the jump or None)."""
    top = TrackingTop(tb)
    await top.start(rate_a=rate, rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 13 + seed_offset)
    fast = FastChannel(top, rng, channel=7, steps=steps)
    w = fast.watched
    await top.lpa_write("OVERRIDE", 1 << w.channel)
    await fast.bench.load()
    dump_samples = 255 / steps
    code = word(steps)
    longest = 0
    for before, direction, during in sequence:
        code = before if before is not None else code
        longest += max(slices_per_jump(c, direction) for c in (code, during or code))
        code = during if during is not None else code
    samples = int((longest + len(sequence) * 600 + 3 * dump_samples + 1_500) * fast.decimation)
    await top.play([fast.bench.signal], [], samples, rng)
    await fast.bench.start(1_000)
    # the OVERRIDE write and the start each bump the generation
    w.gen = 2
    refused = await top.trk_read(PAGE * w.channel + REFUSE) >> 8 & 0xFF
    await top.follow([w.channel], w.start.tick + int(1.5 * dump_samples) * fast.decimation, loops=False)
    for before, direction, during in sequence:
        if before is not None:
            await fast.set_code_freq(before)
            await top.follow([w.channel], top.now_tick() + 30 * fast.decimation, loops=False)
        await fast.jump_and_latch(direction, during)
    assert await top.trk_read(PAGE * w.channel + REFUSE) >> 8 & 0xFF == refused, "a jump was refused"
    channel = fast.check()
    spans = [(b.tick, (b.end_tick - b.tick) // fast.decimation + 1, direction)
             for b, (_, direction) in zip(channel.jump.begun, w.jumps)]
    top.env.log.info(f"{len(w.dumps)} dumps, {sum(d.jump for d in w.dumps)} flagged, and {len(fast.latches)} "
                     f"latches equal the model; jumps (first tick, samples, direction) {spans}")
    assert len(w.dumps) >= len(sequence) * 2, f"only {len(w.dumps)} dumps read"


@cocotb.test()
@watchdog(600_000)
async def jumps_near_one_step_20m(tb):
    """At 20.46 Msps: a jump each way at 0.98 chip steps per sample (slice 2^32 - F toward VE), at the
    slice bound 2^32 - 2^27 and one step past it (32 and 33 samples), and at 0.995 with CODE_FREQ written
    back to 0.9 while the jump runs, then toward VL at 0.9."""
    sequence = [
        (None, jump.TOWARD_VE, None),
        (None, jump.TOWARD_VL, None),
        (WHOLE - STEP_LIMIT, jump.TOWARD_VE, None),
        (WHOLE - STEP_LIMIT + 1, jump.TOWARD_VE, None),
        (word(0.995), jump.TOWARD_VE, word(0.9)),
        (None, jump.TOWARD_VL, None),
    ]
    await run_jumps(tb, trksig.RATE_20M, 0.98, sequence, 1)


@cocotb.test()
@watchdog(600_000)
async def jumps_near_one_step_2m(tb):
    """At 2.046 Msps: toward VE at 0.96 (below the bound, 32 samples), 0.99 and 0.999 (over a thousand
    samples, across several dumps), and toward VL at 0.999."""
    sequence = [
        (None, jump.TOWARD_VE, None),
        (word(0.99), jump.TOWARD_VE, None),
        (word(0.999), jump.TOWARD_VE, None),
        (None, jump.TOWARD_VL, None),
    ]
    await run_jumps(tb, trksig.RATE_2M, 0.96, sequence, 2)

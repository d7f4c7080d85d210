"""BOC tracking through mgn_top: the side-peak monitor and code jump, and symbol-length dumps, against the model."""
import os

import cocotb
import numpy as np

from mgn_watchdog import watchdog
from mgn_model import boc, jump, lpa, trk, trkloop, trksig
from test_top_trk import loop_coefficients
from top_trk import LPA_IRQ_DROP, PAGE, RATE_HZ, TRK_CMD, TRK_REG, TrackingTop, Watched, first_sample_tick

SPM_CFG, SPM_STATUS, CH_STATUS = 0x380, 0x400, 0x280
REFUSE, JUMP_TICK = 0x74, 0x78
LPA_IRQ_SIDE_PEAK = 1 << 9
OP_START, OP_STOP, OP_JUMP = 1, 2, 3
MEM_BASE = 0x0400
# request to first slewed sample: the dump reaches the queue within 24 cycles of its close, is taken 3
# cycles later, the monitor's request leaves 31 cycles after that and the jump waits 4 cycles for a sample
JUMP_LATENCY_CYCLES = 24 + 3 + 31 + 4


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class BocChannel:
    """A BOC(1,1) memory-code channel and its signal, with the model chain beside it."""

    def __init__(self, top, rng, channel, stream=0, length=255, steps=0.2, cn0=62.0, epoch_ms=1, boc_k=2,
                 spacing_el=32):
        self.top = top
        self.code = boc.random_chips(length, seed() * 31 + channel)
        self.memory = boc.Memory()
        self.words = self.memory.load(MEM_BASE + 16 * channel, self.code)
        fields = boc.memory_fields(length, MEM_BASE + 16 * channel, boc_k=boc_k)
        config = trk.ChannelConfig(fields=fields, memory=self.memory, dump_ms=1, epoch_ms=epoch_ms,
                                   spacing_el=spacing_el, spacing_v=256 // max(boc_k, 1) if boc_k else 128)
        self.watched = Watched(channel=channel, stream=stream, config=config, start=None)
        self.watched.jumps = []
        rate_hz = RATE_HZ[top.rates[stream]]
        self.signal = trksig.memory_code(self.code, boc_k=boc_k, chip_rate=steps * rate_hz, cn0_dbhz=cn0,
                                         doppler=float(rng.uniform(-2000, 2000)),
                                         code_phase=float(rng.uniform(0, length)), carrier_phase=float(rng.random()))
        self.boc = bool(boc_k)

    async def load(self):
        await self.top.env.write("cgen", "MEM_ADDR", min(self.words))
        for address in sorted(self.words):
            await self.top.env.write("cgen", "MEM_DATA", self.words[address])

    async def start(self, local_tick, chip_offset=0.0):
        """Start at the first sample at or after a tick counted from the play, chip_offset chips early."""
        top, w = self.top, self.watched
        rate = top.rates[w.stream]
        absolute = first_sample_tick(top.t0 + local_tick, rate)
        rate_hz = RATE_HZ[rate]
        start = trk.start_for(self.signal, absolute - top.t0, rate_hz)
        position = (start.chip << 32 | start.code_phase) + int(round(chip_offset * 2**32))
        position %= len(self.code) << 32
        start.chip, start.code_phase = position >> 32, position & 0xFFFFFFFF
        start.tick = absolute
        w.start = start
        await top.start_channel(w)

    async def jump_tick(self, near):
        low = await self.top.trk_read(PAGE * self.watched.channel + JUMP_TICK)
        return self.top.full_tick(self.watched.stream, low, near)

    def model_dumps(self):
        w = self.watched
        channel = trk.Channel(w.config, w.start, freq_changes=list(w.words[1:]), gens=[(0, w.gen)],
                              jumps=list(w.jumps))
        result = channel.run(self.top.outputs[w.stream])
        return result.dumps, channel

    def bus(self, dump, model_dump):
        return trkloop.BusDump.from_sums(self.watched.channel, dump, model_dump.carr_freq, model_dump.code_freq,
                                         epoch_ms=self.watched.config.epoch_ms, boc=self.boc)


async def tracking_top(tb, rate_a=trksig.RATE_20M):
    top = TrackingTop(tb)
    await top.start(rate_a=rate_a, rate_b=trksig.RATE_20M if rate_a != trksig.RATE_20M else trksig.RATE_4M)
    return top


async def set_monitor(top, channel, assist, window, margin, on=True):
    assist.monitor.configure(channel, on=on, window=window, margin=margin)
    await top.lpa_write(SPM_CFG + 4 * channel, assist.monitor.cfg_word(channel))


def replay(bench, assist, expected, gen):
    """The design's dumps through the model's loop assist: loop words and monitor events, in order."""
    updates, events = [], []
    for k, dump in enumerate(bench.watched.dumps):
        out = assist.handle(bench.bus(dump, expected[k]), gen)
        if out.update is not None:
            updates.append(out.update)
        if out.side_peak is not None:
            events.append((dump.tick, out.side_peak))
    return updates, events


def check_chain(top, bench, assist, gen=1):
    """Dumps against the model channel with the design's words and jump ticks, then loop words and events."""
    expected, _ = bench.model_dumps()
    problems = top.compare_dumps(bench.watched, expected)
    updates, events = replay(bench, assist, expected, gen)
    seen = [(c, k) for _, c, k in bench.watched.words[1:]]
    if seen != updates[:len(seen)]:
        problems.append(f"loop words {seen[:4]}..., model {updates[:4]}...")
    top.check_problems(problems)
    return expected, events


async def follow_jumps(top, bench, until_tick, stop_on_event=False, step=400):
    """Follow the channel, noting every new JUMP_TICK and the direction SPM_STATUS shows for the model."""
    w = bench.watched
    await top.lpa_write("IRQ_STATUS", LPA_IRQ_SIDE_PEAK)
    last = await top.trk_read(PAGE * w.channel + JUMP_TICK)
    while top.now_tick() < until_tick:
        await top.follow([w.channel], min(until_tick, top.now_tick() + step))
        low = await top.trk_read(PAGE * w.channel + JUMP_TICK)
        if low != last:
            tick = top.full_tick(w.stream, low, top.now_tick())
            status = await top.lpa_read(SPM_STATUS + 4 * w.channel)
            w.jumps.append((tick, status >> 8 & 1))
            last = low
        if stop_on_event and await top.lpa_read("IRQ_STATUS") & LPA_IRQ_SIDE_PEAK:
            return True
    return False


def check_events(top, bench, events, status):
    """Design jumps and SPM_STATUS against the monitor's events on the same dumps."""
    w = bench.watched
    requested = [(tick, e.jump[2]) for tick, e in events if e.jump is not None]
    assert [d for _, d in w.jumps] == [d for _, d in requested][:len(w.jumps)], \
        f"jumps {w.jumps}, monitor asked for {requested}"
    for (tick, _), (close, _) in zip(w.jumps, requested):
        bound = close + 1 + JUMP_LATENCY_CYCLES // 3 + 1
        assert close < tick <= bound, f"jump at tick {tick}, window closed by the dump ending {close}, bound {bound}"
    model_status = lpa.SpmStatus(events=min(len(events), 255), direction=events[-1][1].direction if events else 0,
                                 override=events[-1][1].override if events else False)
    assert status == model_status.word(), f"SPM_STATUS {status:#x}, model {model_status.word():#x}"


def on_main_peak(dump):
    s = dump.sums
    prompt = s[4] ** 2 + s[5] ** 2
    return prompt > s[0] ** 2 + s[1] ** 2 and prompt > s[8] ** 2 + s[9] ** 2


@cocotb.test()
@watchdog(600_000)
async def side_peak_start_corrected(tb):
    """A BOC(1,1) channel started half a chip off sits on a side peak. The monitor's first window asks for
    one jump toward the main peak, the channel ends there, and every dump, loop word, the jump's first sample
    and SPM_STATUS equal the model chain."""
    top = await tracking_top(tb)
    rng = np.random.default_rng(seed() * 11 + 1)
    bench = BocChannel(top, rng, channel=4)
    assist = lpa.LoopAssist()
    coefficients = loop_coefficients(top.rates[0], 0.2, length=255)
    assist.coefficients[4] = coefficients
    await top.set_coefficients(4, coefficients)
    await set_monitor(top, 4, assist, window=4, margin=64)
    await bench.load()
    samples = 40_000
    await top.play([bench.signal], [], samples, rng)
    offset = 0.5 if seed() % 2 else -0.5
    await bench.start(2_000, chip_offset=offset)
    await follow_jumps(top, bench, top.t0 + samples - 2_000)

    _, events = check_chain(top, bench, assist)
    status = await top.lpa_read(SPM_STATUS + 4 * 4)
    check_events(top, bench, events, status)
    # half a chip early puts VL on the main peak
    want = jump.TOWARD_VL if offset > 0 else jump.TOWARD_VE
    assert bench.watched.jumps and bench.watched.jumps[0][1] == want, f"jumps {bench.watched.jumps}, want {want}"
    assert len(bench.watched.jumps) == 1, f"{len(bench.watched.jumps)} jumps"
    assert all(on_main_peak(d) for d in bench.watched.dumps[-5:]), "the channel did not end on the main peak"
    assert any(d.jump for d in bench.watched.dumps), "no dump carries the JUMP flag"
    top.env.log.info(f"{len(bench.watched.dumps)} dumps and {len(bench.watched.words) - 1} loop words equal the model, "
                     f"jumps {bench.watched.jumps}, SPM_STATUS {status:#x}")


@cocotb.test()
@watchdog(600_000)
async def jump_then_override(tb):
    """Firmware sets OVERRIDE as soon as it sees the SIDE_PEAK status. The jump still slews exactly one
    half-period, CODE_FREQ is left as the loops last wrote it, and the dumps equal the model's."""
    top = await tracking_top(tb)
    rng = np.random.default_rng(seed() * 11 + 3)
    bench = BocChannel(top, rng, channel=10)
    assist = lpa.LoopAssist()
    coefficients = loop_coefficients(top.rates[0], 0.2, length=255)
    assist.coefficients[10] = coefficients
    await top.set_coefficients(10, coefficients)
    await set_monitor(top, 10, assist, window=4, margin=64)
    await bench.load()
    samples = 30_000
    await top.play([bench.signal], [], samples, rng)
    await bench.start(2_000, chip_offset=0.5)
    w = bench.watched
    seen = await follow_jumps(top, bench, top.t0 + samples - 10_000, stop_on_event=True, step=30)
    assert seen, "no SIDE_PEAK event"
    await top.lpa_write("OVERRIDE", 1 << 10)
    assist.override = 1 << 10
    await top.env.cycles(300)
    code_before = await top.trk_read(PAGE * 10 + TRK_REG["CODE_FREQ"])
    if not w.jumps:
        direction = (await top.lpa_read(SPM_STATUS + 4 * 10)) >> 8 & 1
        w.jumps.append((await bench.jump_tick(top.now_tick()), direction))
    await top.follow([10], top.t0 + samples - 2_000, loops=False)
    code_after = await top.trk_read(PAGE * 10 + TRK_REG["CODE_FREQ"])
    assert code_after == code_before, f"CODE_FREQ moved from {code_before:#x} to {code_after:#x} under override"

    # the bump of the OVERRIDE write makes the later dumps a new generation, so only sums, ticks and flags count
    expected, channel = bench.model_dumps()
    problems = []
    for dump in w.dumps:
        e = expected[dump.seq - 1]
        if (dump.sums, dump.tick, dump.flags, dump.jump) != (e.sums, e.tick, e.flags, e.jump):
            problems.append(f"dump {dump.seq}: design {dump.tick} {dump.jump}, model {e.tick} {e.jump}")
    top.check_problems(problems)
    assert len(w.jumps) == 1 and channel.jump.begun[0].end_tick is not None, f"jumps {w.jumps}"
    assert any(d.jump for d in w.dumps), "no dump carries the JUMP flag"
    assert all(on_main_peak(d) for d in w.dumps[-5:]), "the channel did not end on the main peak"
    top.env.log.info(f"{len(w.dumps)} dumps equal the model, jump {w.jumps}, CODE_FREQ {code_after:#x} kept")


@cocotb.test()
@watchdog(600_000)
async def jump_with_full_queue(tb):
    """HOLD keeps 40 dumps of a side-peak start in the loop assist. On release the monitor asks for its jump
    late, mgn_trk slews one half-period from JUMP_TICK, and the dumps, jumps and SPM_STATUS equal the model
    chain fed the same dumps in queue order."""
    top = await tracking_top(tb)
    rng = np.random.default_rng(seed() * 11 + 4)
    bench = BocChannel(top, rng, channel=13)
    assist = lpa.LoopAssist()
    # The drain after HOLD sends a loop word every dump within a few hundred cycles, too fast to read back,
    # so the loop coefficients stay at zero and every word equals the start words.
    await set_monitor(top, 13, assist, window=4, margin=64)
    await bench.load()
    samples = 80_000
    await top.play([bench.signal], [], samples, rng)
    await top.lpa_write("CTRL", 1)
    await bench.start(2_000, chip_offset=0.5)
    await top.follow([13], top.t0 + 2_000 + 40 * 1275, loops=False)
    queued = await top.lpa_read("QUEUE") & 0x3F
    assert queued == 32, f"QUEUE {queued} under HOLD"
    await top.lpa_write("CTRL", 0)
    held = len(bench.watched.dumps)
    # every jump's first sample is needed, and the queued windows can ask for them a few hundred ticks apart
    await follow_jumps(top, bench, top.t0 + samples - 2_000, step=40)

    expected, _ = bench.model_dumps()
    problems = top.compare_dumps(bench.watched, expected)
    top.check_problems(problems)
    queue = lpa.DumpQueue()
    events = []
    for k, dump in enumerate(bench.watched.dumps):
        if k < held:
            queue.push(bench.bus(dump, expected[k]))
            continue
        while (entry := queue.take()) is not None:
            out = assist.handle(entry, 1)
            if out.side_peak is not None:
                events.append((entry.tick, out.side_peak))
        queue.push(bench.bus(dump, expected[k]))
    status = await top.lpa_read(SPM_STATUS + 4 * 13)
    top.env.log.info(f"{held} dumps held, design jumps {bench.watched.jumps}, model events "
                     f"{[(t, e.direction) for t, e in events]}, SPM_STATUS {status:#x}")
    assert [d for _, d in bench.watched.jumps] == [e.jump[2] for _, e in events if e.jump][:len(bench.watched.jumps)]
    assert status & 0xFF == min(len(events), 255), f"SPM_STATUS {status:#x}, model events {len(events)}"
    assert all(on_main_peak(d) for d in bench.watched.dumps[-5:]), \
        f"the channel did not end on the main peak after jumps {bench.watched.jumps}"


@cocotb.test()
@watchdog(400_000)
async def stop_cancels_pending_jump(tb):
    """A firmware jump followed at once by a stop on a 2.046 Msps channel: the jump never begins, JUMP_TICK
    keeps its value, and a restart runs as the model without a jump. A jump asked for before the start and a
    second one during a jump are refused with reason JUMP."""
    top = TrackingTop(tb)
    await top.start(rate_a=trksig.RATE_2M, rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 11 + 5)
    bench = BocChannel(top, rng, channel=19, boc_k=0, steps=0.3, length=255)
    await top.lpa_write("OVERRIDE", 1 << 19)
    await bench.load()
    samples = 70_000
    await top.play([bench.signal], [], samples, rng)
    w = bench.watched
    base = PAGE * 19

    await top.trk_write(TRK_CMD, 19 | OP_JUMP << 8)
    refuse = await top.trk_read(base + REFUSE)
    assert refuse & 0xF == jump.REFUSE_JUMP and refuse >> 8 & 0xFF == 1, f"REFUSE {refuse:#x} after a jump to IDLE"

    await bench.start(1_000)

    # The channel takes the sample of tick T some L cycles after the player's cycle for T. Four jumps
    # written at different phases of the 30-cycle sample period bound L, so that the jump and the stop
    # can then be written inside one gap between samples. Each jump is one chip, alternately each way.
    low, high = -10**9, 10**9
    tick = first_sample_tick(top.t0 + 4_000, trksig.RATE_2M)
    for k, offset in enumerate((0, 7, 15, 22)):
        await top.wait_tick(tick)
        await top.env.cycles(max(1, top.cycle_of(tick) + offset - top.env.now_cycles()))
        begin = top.env.now_cycles()
        await top.trk_write(TRK_CMD, 19 | OP_JUMP << 8 | (k & 1) << 12)
        end = top.env.now_cycles()
        await top.env.cycles(60)
        first = await bench.jump_tick(top.now_tick())
        w.jumps.append((first, k & 1))
        low = max(low, begin + 5 - top.cycle_of(first))
        high = min(high, end + 34 - top.cycle_of(first))
        tick += 400
    assert high - low <= 20, f"sample latency only bounded to {low} to {high} cycles"

    before = await top.trk_read(base + JUMP_TICK)
    await top.trk_write(0xC0C, 0)
    await top.trk_write(0xC10, 0)
    await top.wait_tick(tick)
    await top.env.cycles(max(1, top.cycle_of(tick) + high - 4 - top.env.now_cycles()))
    cycles = [top.env.now_cycles()]
    await top.trk_write(TRK_CMD, 19 | OP_JUMP << 8 | 1 << 12)
    cycles.append(top.env.now_cycles())
    await top.trk_write(TRK_CMD, 19 | OP_STOP << 8)
    cycles.append(top.env.now_cycles())
    await top.env.cycles(200)
    after = await top.trk_read(base + JUMP_TICK)
    top.env.log.info(f"sample latency {low} to {high} cycles; jump write {cycles[0]} to {cycles[1]}, stop write to "
                     f"{cycles[2]}, sample {tick} taken from cycle {top.cycle_of(tick) + low}, the next from "
                     f"{top.cycle_of(tick) + 30 + low}; JUMP_TICK {before} before, {after} after")
    assert cycles[2] < top.cycle_of(tick) + 30 + low, "the stop could not be placed before the next sample"
    assert after == before, "a jump cancelled by the stop began"
    state = await top.trk_read(base + TRK_REG["STATUS"]) & 3
    assert state == 0, f"channel state {state} after the stop"

    # OVERRIDE, the first start, the stop and the restart each bump the generation
    w.gen = 4
    w.dumps = []
    await bench.start(tick + 4_000 - top.t0)
    await top.follow([19], tick + 30_000, loops=False)
    await top.trk_write(TRK_CMD, 19 | OP_JUMP << 8)
    # 60 cycles is two samples, so the first jump has begun and runs 32 samples
    await top.env.cycles(60)
    await top.trk_write(TRK_CMD, 19 | OP_JUMP << 8)
    await top.env.cycles(40)
    tick = await bench.jump_tick(top.now_tick())
    refuse = await top.trk_read(base + REFUSE)
    assert refuse & 0xF == jump.REFUSE_JUMP and refuse >> 8 & 0xFF == 2, f"REFUSE {refuse:#x} after a jump in a jump"
    w.jumps = [(tick, jump.TOWARD_VE)]
    await top.follow([19], top.t0 + samples - 2_000, loops=False)
    expected, channel = bench.model_dumps()
    assert w.dumps, "no dump after the restart"
    top.check_problems(top.compare_dumps(w, expected, first_seq=w.dumps[0].seq))
    assert channel.jump.begun and channel.jump.begun[0].tick == tick
    top.env.log.info(f"{len(w.dumps)} dumps after the restart equal the model, jump at {tick}, REFUSE {refuse:#x}")


async def start_filler(top, bench, local_tick, epoch_tick):
    """Start a channel at the chip that puts its epochs, and so its dump closes, on epoch_tick modulo a period."""
    w = bench.watched
    rate = top.rates[w.stream]
    absolute = first_sample_tick(top.t0 + local_tick, rate)
    start = trk.start_for(bench.signal, absolute - top.t0, RATE_HZ[rate])
    length = len(bench.code)
    position = -((epoch_tick - absolute) * start.code_freq / 2**32) % length
    start.chip = int(position) % length
    start.code_phase = int((position - int(position)) * 2**32) & 0xFFFFFFFF
    start.tick = absolute
    w.start = start
    await top.start_channel(w)


async def read_jump(top, bench, last):
    """A new JUMP_TICK becomes a jump of the model channel, with the side SPM_STATUS shows."""
    w = bench.watched
    low = await top.trk_read(PAGE * w.channel + JUMP_TICK)
    if low != last:
        status = await top.lpa_read(SPM_STATUS + 4 * w.channel)
        w.jumps.append((top.full_tick(w.stream, low, top.now_tick()), status >> 8 & 1))
    return low


@cocotb.test()
@watchdog(600_000)
async def jump_dump_dropped(tb):
    """The dump that holds the monitor's jump is dropped at a full queue. The channel's next queued dump
    carries the JUMP flag and the lost mark, ends the monitor's wait, and the window after it asks for the
    second jump, so every dump, word, jump, DROP_COUNT and SPM_STATUS equal the model chain."""
    top = await tracking_top(tb)
    rng = np.random.default_rng(seed() * 11 + 6)
    jumper = BocChannel(top, rng, channel=13)
    fillers = [BocChannel(top, rng, channel=c) for c in (14, 15)]
    benches = [jumper] + fillers
    # Loop coefficients stay at zero, so the words the drain sends equal the start words and the channels
    # run open loop. One chip off puts the prompt between the peaks and a side on a side peak, so a window
    # of one dump wins twice, half a chip at a time.
    spm_word = 1 | 1 << 8 | 64 << 16
    for bench in benches:
        await bench.load()
    samples = 32_000
    await top.play([jumper.signal], [], samples, rng)
    offset = 1.0 if seed() % 2 else -1.0
    await jumper.start(2_000, chip_offset=offset)
    closes = [d.tick for d in jumper.model_dumps()[0]]
    period = closes[1] - closes[0]

    # The fillers close a third and two thirds of a period after the jumper, so from the held dump on the
    # queue gets J, F1, F2 in turn. The held dump and ten periods make 31 entries. A HOLD pulse of two
    # writes lets the engine take the held dump alone, because it handles one dump at a time for over 100
    # cycles. That leaves 30, F1 and F2 fill the queue, and the jumper's next dump, which holds the jump,
    # is the 33rd.
    for k, bench in enumerate(fillers, 1):
        await start_filler(top, bench, 2_100 + 100 * k, closes[0] + k * period // 3)
    for bench in fillers:
        ends = [d.tick for d in bench.model_dumps()[0]]
        gap = min(abs((e - closes[0] + period // 2) % period - period // 2) for e in ends)
        assert gap > period // 4, f"channel {bench.watched.channel} closes {gap} ticks from the jumper"
    held, pulsed = 2, 12
    channels = [b.watched.channel for b in benches]

    await top.follow(channels, closes[held] - period // 6, loops=False)
    queued = await top.lpa_read("QUEUE") & 0x3F
    assert queued == 0, f"QUEUE {queued} before HOLD"
    hold_tick = top.now_tick()
    await top.lpa_write("CTRL", 1)
    await top.lpa_write(SPM_CFG + 4 * 13, spm_word)
    await top.lpa_write("IRQ_STATUS", LPA_IRQ_DROP | LPA_IRQ_SIDE_PEAK)
    last_jump = await top.trk_read(PAGE * 13 + JUMP_TICK)

    await top.follow(channels, closes[pulsed] + 30, loops=False)
    before_pulse = await top.lpa_read("QUEUE") & 0x3F
    pulse_tick = top.now_tick()
    await top.lpa_write("CTRL", 0)
    await top.lpa_write("CTRL", 1)
    pulse_end = top.now_tick()
    after_pulse = await top.lpa_read("QUEUE") & 0x3F
    await top.env.cycles(120)
    last_jump = await read_jump(top, jumper, last_jump)

    await top.follow(channels, closes[pulsed + 1] + period // 2, loops=False)
    before_release = await top.lpa_read("QUEUE")
    drops_held = await top.lpa_read("DROP_COUNT")
    release_tick = top.now_tick()
    await top.lpa_write("CTRL", 0)
    while top.now_tick() < top.t0 + samples - 1_000:
        await top.follow(channels, min(top.t0 + samples - 1_000, top.now_tick() + 200), loops=False)
        last_jump = await read_jump(top, jumper, last_jump)
    await top.env.cycles(1_500)
    drops = await top.lpa_read("DROP_COUNT")
    irq = await top.lpa_read("IRQ_STATUS")
    status = await top.lpa_read(SPM_STATUS + 4 * 13)
    words = {}
    for c in channels:
        carrier = await top.trk_read(PAGE * c + TRK_REG["CARR_FREQ"])
        words[c] = (carrier, await top.trk_read(PAGE * c + TRK_REG["CODE_FREQ"]))
    top.env.log.info(f"QUEUE {before_pulse} before the pulse, {after_pulse} after, {before_release & 0x3F} at the "
                     f"release (largest {before_release >> 8 & 0x3F}); DROP_COUNT {drops_held} held, {drops} at the "
                     f"end; jumps {jumper.watched.jumps}; SPM_STATUS {status:#x}")

    # dumps against the model channels, with the design's jump ticks
    problems, expected = [], {}
    for bench in benches:
        w = bench.watched
        seqs = [d.seq for d in w.dumps]
        if seqs != list(range(1, len(seqs) + 1)):
            problems.append(f"channel {w.channel}: the bench missed a dump ({seqs[:3]}...)")
        expected[w.channel], _ = bench.model_dumps()
        problems += top.compare_dumps(w, expected[w.channel])
    top.check_problems(problems)

    # the queue and the loop assist in arrival order, with HOLD, the pulse and the release where they came
    timeline = [(tick, 0, name) for tick, name in ((hold_tick, "hold"), (pulse_tick, "pulse"),
                                                    (release_tick, "release"))]
    for bench in benches:
        w = bench.watched
        timeline += [(d.tick, 1, bench.bus(d, expected[w.channel][k])) for k, d in enumerate(w.dumps)]
    timeline.sort(key=lambda item: item[:2])
    queue, assist = lpa.DumpQueue(), lpa.LoopAssist()
    taken, dropped, updates = [], [], {}

    def take():
        entry = queue.take()
        out = assist.handle(entry, 1)
        taken.append((entry, out.side_peak))
        if out.update is not None:
            updates[entry.ch] = out.update
        return entry

    for tick, _, item in timeline:
        if item == "hold":
            queue.hold = True
            assist.monitor.configure(13, on=True, window=1, margin=64)
        elif item == "pulse":
            queue.hold = False
            take()
            queue.hold = True
        elif item == "release":
            queue.hold = False
        elif not queue.push(item):
            dropped.append(item)
        if not queue.hold:
            while queue.entries:
                take()

    # the plan: one held dump of the jumper asks for the jump, and its jump dump is dropped
    own = [(entry, event) for entry, event in taken if entry.ch == 13]
    events = [(entry, event) for entry, event in own if event is not None]
    flagged = [d for d in jumper.watched.dumps if d.jump]
    assert (before_pulse, after_pulse, before_release & 0x3F, before_release >> 8 & 0x3F) == (31, 30, 32, 32), \
        "QUEUE does not follow the plan"
    assert len(events) == 2 and events[0][0].tick == closes[held], f"model events at {[e.tick for e, _ in events]}"
    assert flagged and flagged[0].seq == pulsed + 2, f"first flagged dump {flagged[:1]}"
    assert [(d.ch, d.tick, bool(d.flags & 0x10)) for d in dropped if d.ch == 13] == [(13, flagged[0].tick, True)]
    carried = next(entry for entry, _ in own if entry.tick > flagged[0].tick)
    assert carried.lost and carried.flags & 0x10 and not next(
        d for d in jumper.watched.dumps if d.tick == carried.tick).jump, "the next dump carries no JUMP flag"
    after = own[[entry for entry, _ in own].index(carried) + 1][0]
    assert events[1][0] is after, f"second window closed by the dump ending {events[1][0].tick}, not {after.tick}"

    # the design against the model
    requested = [event.jump[2] for _, event in events if event.jump is not None]
    assert [d for _, d in jumper.watched.jumps] == requested, f"jumps {jumper.watched.jumps}, model {requested}"
    # the channel takes a sample some cycles after the player sends it, so only the upper bound uses the pulse
    first, held_close = jumper.watched.jumps[0][0], jumper.watched.dumps[pulsed].tick
    assert held_close < first <= pulse_end + (3 + 31 + 4) // 3 + 2, \
        f"first jump at {first}, dump {pulsed + 1} closed at {held_close}, pulse {pulse_tick} to {pulse_end}"
    assert jumper.watched.jumps[1][0] > after.tick, "the second jump began before its window closed"
    model_status = assist.monitor.status[13].word()
    assert status == model_status, f"SPM_STATUS {status:#x}, model {model_status:#x}"
    assert drops_held == drops == queue.dropped == 2, f"DROP_COUNT {drops_held} then {drops}, model {queue.dropped}"
    assert irq & LPA_IRQ_DROP, "DROP status not set"
    assert words == updates, f"words {words}, model {updates}"
    want = jump.TOWARD_VL if offset > 0 else jump.TOWARD_VE
    assert all(d == want for _, d in jumper.watched.jumps), f"jumps {jumper.watched.jumps}, want {want}"
    assert all(on_main_peak(d) for d in jumper.watched.dumps[-3:]), "the channel did not end on the main peak"
    top.env.log.info(f"{sum(len(b.watched.dumps) for b in benches)} dumps equal the model, dropped "
                     f"{[(d.ch, d.tick) for d in dropped]}, carried JUMP on the dump ending {carried.tick}, "
                     f"second window closed by {after.tick}")

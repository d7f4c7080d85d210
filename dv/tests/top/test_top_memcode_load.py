"""Code memory under its heaviest load through mgn_top: every requester reading in the same cycles."""
import dataclasses

import cocotb
import numpy as np

import top_fe
import top_memcode
from mgn_model import boc, trk, trksig
from mgn_model import firmware as model_fw
from mgn_model import job as model_job
from mgn_model import lpa
from mgn_watchdog import watchdog
from test_top_jobs import DUMP_BASE, check_report, compare_dump, seed
from test_top_memcode_trk import start_period
from test_top_trk import loop_coefficients
from top_trk import TRK_CMD, TRK_CMD_CARR_PHASE, TRK_CMD_CHIP, TRK_CMD_CODE_PHASE, TRK_CMD_TICK_HI, TRK_CMD_TICK_LO
from top_trk import PAGE, TRK_REG, TRK_RUNNING, TrackingTop, Watched

LENGTH = 97
OVERLAY_BITS = 65
STEPS = 0.97
DUMP_MS = 20
PERIODS_PER_BLOCK = 42
OP_START, OP_STOP = 1, 2
FREE_BASE = 0x1800
# The unit answers MEM_DATA within 13 cycles of its register bus request, and the APB side adds two wait
# states to every unit answer (control unit, Register access).
MEM_DATA_WAITS = 13 + 2


class LoopWaits(dict):
    """The bench's table of loop words due, which never takes a channel held under OVERRIDE (its words
    never change, so polling for them would only load the register bus)."""

    def __init__(self, held):
        super().__init__()
        self.held = set(held)

    def __setitem__(self, channel, due):
        if channel not in self.held:
            super().__setitem__(channel, due)


def position(start, samples):
    """Chip, code phase and completed code periods after this many samples on one code word."""
    total = (start.chip << 32 | start.code_phase) + samples * start.code_freq
    return (total >> 32) % LENGTH, total & 0xFFFFFFFF, (total >> 32) // LENGTH


def wrap_ticks(start, first, last):
    """Ticks of the samples whose prompt leaves the last, one-chip word for chip 0."""
    n = np.arange(first - start.tick, last - start.tick, dtype=np.int64)
    chips = ((start.chip << 32 | start.code_phase) + n * start.code_freq) >> 32
    steps = np.nonzero(np.diff(chips // LENGTH))[0] + 1
    return [int(start.tick + n[k]) for k in steps]


class Traffic:
    """Back-to-back MEM_DATA reads of the words the generators use and loads of free words."""

    def __init__(self, env, image, rng):
        self.env = env
        self.image = image
        self.rng = rng
        self.running = True
        self.paused = False
        self.written = {}
        self.waits = []
        self.errors = []
        self.next_free = FREE_BASE
        self.slow = []
        self.previous = None

    async def access(self, write, data=0):
        rdata, error, wait = await self.env.apb.access(top_memcode.MEM_DATA, write, data)
        self.waits.append(wait)
        self.slow.append((wait, "write" if write else "read", self.env.now_cycles(), self.previous))
        self.slow = sorted(self.slow, reverse=True)[:6]
        self.previous = "write" if write else "read"
        if error:
            self.errors.append(f"pslverr on a MEM_DATA {self.previous}")
        return rdata

    async def run(self):
        used = sorted(self.image)
        while self.running:
            if self.paused:
                await self.env.cycles(4)
                continue
            await self.env.apb.write(top_memcode.MEM_ADDR, used[0])
            for address in used:
                rdata = await self.access(False)
                if rdata != self.image[address]:
                    self.errors.append(f"word {address:#06x} read {rdata:#010x}, loaded {self.image[address]:#010x}")
            first = self.next_free
            words = [int(w) for w in self.rng.integers(0, 2**32, 8)]
            await self.env.apb.write(top_memcode.MEM_ADDR, first)
            for word in words:
                await self.access(True, word)
            self.written.update(zip(range(first, first + 8), words))
            self.next_free = FREE_BASE + (self.next_free + 8 - FREE_BASE) % 0x400

    async def check(self):
        back, _ = await top_memcode.read_memory(self.env, FREE_BASE, 0x400)
        wrong = [f"{address:#06x}: {word:#010x} read, {self.written[address]:#010x} written"
                 for address, word in zip(range(FREE_BASE, FREE_BASE + 0x400), back)
                 if address in self.written and word != self.written[address]]
        return self.errors + wrong


async def read_and_clear_waits(top, phase, seen):
    waits = await top_memcode.read_waits(top.env)
    await top.env.apb.write(top_memcode.MEM_WAIT, 0xFFFFFFFF)
    seen[phase] = waits
    top.env.log.info("MEM_WAIT %s: %s", phase, dict(zip(top_memcode.WAIT_FIELDS, waits)))


async def shared_start_words(top, start):
    await top.trk_write(TRK_CMD_TICK_LO, start.tick & 0xFFFFFFFF)
    await top.trk_write(TRK_CMD_TICK_HI, start.tick >> 32)
    await top.trk_write(TRK_CMD_CHIP, start.chip)
    await top.trk_write(TRK_CMD_CODE_PHASE, start.code_phase)
    await top.trk_write(TRK_CMD_CARR_PHASE, start.carr_phase)


def memory_job(base, start_tick, tag, dump_addr):
    """A 97-chip memory code, 42 periods in a 4,096-point code block, so the generator leaves the one-chip word
    42 times a block at 0.995 chip steps a point."""
    return model_fw.Job(code_length=LENGTH, chip_rate=10.23e6, rate=model_fw.RATE_20M, log2n=12,
                        detector=model_fw.DET_PCND, passes=1, nrot=1, periods_per_block=PERIODS_PER_BLOCK,
                        generator=boc.memory_fields(LENGTH, base, boc_k=0), dump=True, dump_addr=dump_addr,
                        start_tick=start_tick, tag=tag, thresh_db=6.0)


def compare_runs(top, channel, runs):
    """Dumps of a channel that was restarted, each against the model run of its own generation."""
    problems = []
    dumps = [d for w in runs for d in w.dumps]
    ends = [run.start.tick for run in runs[1:]] + [None]
    for run, end in zip(runs, ends):
        expected = {e.tick: e for e in top.model_run(run).dumps}
        # the 4-bit generation repeats after eight restarts, so the run is told by its ticks as well
        mine = [d for d in dumps if d.gen == run.gen and d.tick >= run.start.tick and (end is None or d.tick < end)]
        for dump in mine:
            e = expected.get(dump.tick)
            seen = (dump.sums, dump.ms, dump.flags, dump.epoch, dump.jump)
            if e is None:
                problems.append(f"channel {channel} generation {run.gen}: dump at tick {dump.tick} not in the model")
            elif seen != (e.sums, e.ms, e.flags, e.epoch, e.jump):
                problems.append(f"channel {channel} dump {dump.seq}: design {seen}, model "
                                f"{(e.sums, e.ms, e.flags, e.epoch, e.jump)}")
        run.dumps = mine
    left = len(dumps) - sum(len(run.dumps) for run in runs)
    if left:
        problems.append(f"channel {channel}: {left} dumps belong to no run")
    return problems


@cocotb.test()
@watchdog(900_000)
async def every_requester_at_once(tb):
    """All 24 channels on one 97-chip memory code (32 x 3 + 1) with a 65-bit memory overlay, one start tick
    and one code word of 0.97 chip steps a sample, so every channel leaves a word on the same sample and, at
    the code wrap, raises two reads one sample apart. The eight slot-2 channels are restarted together nine
    times, in lockstep with the others, at wraps where the overlay enters a new word too, so every lane's seek
    engine fetches while its other channels raise code and overlay reads.
    Two memory-code jobs read through their wraps beside them and MEM_DATA reads and loads run back to back.

    Every dump, loop word, job report and job dump equals the model, every word read back is the one loaded,
    and MEM_WAIT stays within every bound of the code memory access table."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 81)
    codes = top_memcode.CodeSet(base=0x0300)
    chips, code_base = codes.code(LENGTH, seed() * 100 + 81)
    overlay = boc.overlay_like(OVERLAY_BITS, seed() * 100 + 82)
    overlay_base = codes.place(overlay)
    _, job_base = codes.code(LENGTH, seed() * 100 + 83)
    await top_memcode.load_memory(top.env, codes.image)

    # slot-2 channels are held and restarted, the others run their carrier loops with the code loop open
    held = [c for c in range(24) if c % 3 == 2]
    looped = [c for c in range(24) if c % 3 != 2]
    await top.lpa_write("OVERRIDE", sum(1 << c for c in held))
    assist = lpa.LoopAssist()
    coefficients = dataclasses.replace(loop_coefficients(top.rates[0], STEPS, length=LENGTH * DUMP_MS), dk1=0, dk2=0)
    for channel in looped:
        assist.coefficients[channel] = coefficients
        await top.set_coefficients(channel, coefficients)

    rate_hz = trksig.TICK_HZ
    signal = trksig.memory_code(chips, boc_k=0, overlay=overlay, chip_rate=STEPS * rate_hz, cn0_dbhz=58.0,
                                doppler=rng.uniform(-2000, 2000), code_phase=rng.uniform(0, LENGTH),
                                carrier_phase=rng.random())
    samples = 44_000
    await top.play([signal], [], samples, rng)

    # every page first, then one set of command words and 24 starts back to back
    fields = boc.memory_fields(LENGTH, code_base, overlay_base, OVERLAY_BITS, boc_k=0)
    configs = {}
    watched = {}
    for channel in range(24):
        configs[channel] = trk.ChannelConfig(fields=fields, dump_ms=DUMP_MS, epoch_steps=0, spacing_el=32,
                                             spacing_v=128, pilot_wipe=True, epoch_ms=1, memory=codes.memory)
        watched[channel] = Watched(channel=channel, stream=0, config=configs[channel], start=None,
                                   gen=2 if channel in held else 1)
    local = top.now_tick() - top.t0 + 2_400
    start = trk.start_for(signal, local, rate_hz)
    start.tick = top.t0 + local
    period = start_period(watched[0], signal, top, local)
    for channel, w in watched.items():
        w.config.start_period = period
        w.start = start
        w.words = [(start.tick, start.carr_freq, start.code_freq)]
        await top.program(w)
        top.watched[channel] = w
    await shared_start_words(top, start)
    for channel in range(24):
        await top.trk_write(TRK_CMD, channel | OP_START << 8)
    assert top.now_tick() < start.tick - 600, "the starts ran past the start tick"
    seen = {}
    await top.wait_tick(start.tick + 300)
    running = await top.trk_read(TRK_RUNNING)
    status = await top.trk_read(TRK_REG["STATUS"])
    assert running == 0xFFFFFF, f"RUNNING {running:#08x} after the common start tick, channel 0 STATUS {status:#x}"
    await read_and_clear_waits(top, "after 24 starts", seen)

    # dumps and loop words from here to the end
    top.waiting = LoopWaits(held)
    end = top.t0 + samples - 1500
    follower = cocotb.start_soon(top.follow(list(range(24)), end))
    traffic = Traffic(top.env, codes.image, rng)
    loader = cocotb.start_soon(traffic.run())

    codes_i, codes_q = top_fe.snapshot_codes(top.ports[0], top.setup.threshold)
    jobs = []

    async def push_job(tag, dump_addr):
        offset = top.now_tick() - top.t0 - 2_500
        job = memory_job(job_base, top.t0 + offset, tag, dump_addr)
        desc = job.descriptor()
        result = await top.fw.push(desc)
        assert result.accepted, f"memory-code job refused with reason {result.reason}"
        jobs.append((desc, result.seq, dump_addr, offset))

    await push_job(0xD1, DUMP_BASE)
    await top.env.cycles(6_000)
    await read_and_clear_waits(top, "steady, a job and MEM_DATA", seen)

    # Restarts of the slot-2 channels at code wraps where the overlay also enters a new word. There the
    # lane's two running channels raise two code reads each and then an overlay read, and a seek fetch
    # waits for all six.
    runs = {c: [watched[c]] for c in held}
    offsets = tuple(range(-120, 60, 20))
    wraps = []
    for wrap in wrap_ticks(start, top.now_tick() + 1_200, top.now_tick() + 1_200 + 4_000 * len(offsets)):
        new_word = (period + position(start, wrap - start.tick)[2]) % OVERLAY_BITS % 32 == 0
        if new_word and (not wraps or wrap - wraps[-1] >= 1_000):
            wraps.append(wrap)
    assert len(wraps) >= len(offsets) and wraps[len(offsets) - 1] < end - 6_000, "too few overlay word changes"
    await push_job(0xD2, DUMP_BASE + 0x20000)
    for k, offset in enumerate(offsets):
        wrap = wraps[k]
        await top.wait_tick(wrap - 400)
        # a stop tick already passed stops the channel at its next sample
        stop_tick = (top.now_tick() - 100) % 2**48
        traffic.paused = True
        await top.trk_write(TRK_CMD_TICK_LO, stop_tick & 0xFFFFFFFF)
        await top.trk_write(TRK_CMD_TICK_HI, stop_tick >> 32)
        for channel in held:
            await top.trk_write(TRK_CMD, channel | OP_STOP << 8)
        again = wrap + 300
        chip, phase, periods = position(start, again - start.tick)
        restart = trk.Start(tick=again, chip=chip, code_phase=phase, carr_phase=0, carr_freq=start.carr_freq,
                            code_freq=start.code_freq)
        config = dataclasses.replace(configs[held[0]], start_period=(period + periods) % OVERLAY_BITS)
        for channel in held:
            await top.trk_write(PAGE * channel + TRK_REG["CTRL"], config.ctrl_word(0))
        await shared_start_words(top, restart)
        traffic.paused = False
        delay = top.cycle_of(wrap) + offset - top.env.now_cycles()
        assert delay > 0, f"restart {k} is late by {-delay} cycles"
        await top.env.cycles(delay)
        traffic.paused = True
        for channel in held:
            await top.trk_write(TRK_CMD, channel | OP_START << 8)
        traffic.paused = False
        for channel in held:
            # the stop and the start each bump the generation
            run = Watched(channel=channel, stream=0, config=config, start=restart,
                          gen=(runs[channel][-1].gen + 2) % 16)
            run.words = [(restart.tick, restart.carr_freq, restart.code_freq)]
            runs[channel].append(run)
            top.watched[channel] = run
        await top.wait_tick(again + 300)
        running = await top.trk_read(TRK_RUNNING)
        assert running == 0xFFFFFF, f"RUNNING {running:#08x} after restart {k}"
        await read_and_clear_waits(top, f"restart {k}, {offset:+d} cycles from the wrap", seen)

    traffic.running = False
    await loader
    await follower
    await read_and_clear_waits(top, "to the end", seen)

    # jobs
    for desc, seq, dump_addr, offset in jobs:
        (report,) = await top.fw.wait_reports(1, timeout_cycles=300_000)
        await top.fw.consume(1)
        expected = model_job.run(desc, codes_i[offset:], codes_q[offset:], memory=codes.memory)
        check_report(report, expected, desc, seq)
        compare_dump(top.env.mem.qwords(dump_addr, len(expected.dump)), expected.dump, desc)
    top.env.log.info("%d memory-code job reports and dumps equal the model", len(jobs))

    # channels
    problems = []
    for channel in held:
        problems += compare_runs(top, channel, runs[channel])
    top.check_problems(problems)
    for channel in held:
        counts = [len(r.dumps) for r in runs[channel]]
        assert counts[0] >= 1 and counts[-1] >= 2, f"channel {channel}: dumps per run {counts}"
    top.check_closed_loops([watched[c] for c in looped], assist, min_dumps=5)
    top.env.log.info("restarted channels: %s dumps per run", [len(r.dumps) for r in runs[held[0]]])

    problems = await traffic.check()
    top.check_problems(problems, "MEM_DATA problems")
    highest = [max(w[k] for w in seen.values()) for k in range(4)]
    top.env.log.info("highest MEM_WAIT: %s, bounds %s", dict(zip(top_memcode.WAIT_FIELDS, highest)),
                     dict(zip(top_memcode.WAIT_FIELDS, top_memcode.WAIT_BOUNDS)))
    for waits in seen.values():
        top_memcode.check_waits(waits)
    assert all(highest), f"a requester class saw no wait: {highest}"

    _, _, plain = await top.env.apb.access(top_memcode.CGEN, False)
    assert plain == 3, f"the code generator's STATUS, answered the cycle after its request, took {plain} wait states"
    late = sum(wait > MEM_DATA_WAITS for wait in traffic.waits)
    top.env.log.info("%d MEM_DATA accesses, %d words loaded, longest answer %d wait states (bound %d)",
                     len(traffic.waits), len(traffic.written), max(traffic.waits), MEM_DATA_WAITS)
    top.env.log.info("longest MEM_DATA answers (wait states, access, end cycle, access before): %s", traffic.slow)
    assert not late, f"{late} MEM_DATA answers after more than {MEM_DATA_WAITS} wait states"

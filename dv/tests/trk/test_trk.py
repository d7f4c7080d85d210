"""Tracking unit bench: every dump, latch and phase against the bit-accurate model."""
import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, SimTimeoutError, Timer, with_timeout

from mgn_model import boc, cgen, codes, trk, trksig
from mgn_watchdog import watchdog
from trk_env import CLOCK_PS, TrkEnv
from trk_plan import (CMD, CMD_CARR_PHASE, CMD_CHIP, CMD_CODE_PHASE, CMD_DIR, CMD_TICK_HI, CMD_TICK_LO, DUMP_READY,
                      EPOCH_TICK_HI, EPOCH_TICK_LO, IRQ_ENABLE, IRQ_STATUS, LATCH_CARR, LATCH_CHIP, LATCH_CODE,
                      LATCH_CYCLES, LATCH_PERIOD, LATCH_VALID, OP_JUMP, OP_START, OP_STOP, RATE_HZ, RUNNING, Plan,
                      code_rate_word, command, compare_dumps, nh_bits, program, read_dump, reg, short_fields,
                      short_signal, standard_fields, start)

RATES = (trksig.RATE_20M, trksig.RATE_4M, trksig.RATE_2M)
DRAIN = 200


def check_problems(env, problems, kind):
    for text in problems[:20]:
        env.log.error(text)
    assert not problems, f"{len(problems)} {kind}, first: {problems[0]}"


def latch_from(chip, code, cycles, carr):
    return trk.Latch(index=chip & 0xFFFFF, slot=chip >> 20 & 1, period=chip >> 24 & 0x1F, code=code, cycles=cycles,
                     carr=carr)


async def read_latch(env, channel):
    """The four latch words of a channel, LATCH_CARR last, with the whole overlay period from LATCH_PERIOD."""
    chip = await env.read(LATCH_CHIP + 4 * channel)
    latch = latch_from(chip, await env.read(LATCH_CODE + 4 * channel), await env.read(LATCH_CYCLES + 4 * channel),
                       await env.read(LATCH_CARR + 4 * channel))
    period = await env.read(LATCH_PERIOD + 4 * channel)
    assert period & 0x1F == latch.period and period < 2048, \
        f"channel {channel}: LATCH_PERIOD {period} against LATCH_CHIP period {latch.period}"
    latch.period = period
    return latch


async def pulse_handoff(env, channel, s):
    """Offers a hand-off to a channel for one cycle; returns the cycle it was offered in."""
    dut = env.dut
    values = dict(lpa_ho_ch=channel, lpa_ho_tick=s.tick, lpa_ho_chip=s.chip, lpa_ho_code_phase=s.code_phase,
                  lpa_ho_code_freq=s.code_freq, lpa_ho_carr_freq=s.carr_freq, lpa_ho_carr_phase=s.carr_phase)
    for name, value in values.items():
        getattr(dut, name).value = value
    dut.lpa_ho_valid.value = 1
    sent = env.now()
    await FallingEdge(env.clk)
    dut.lpa_ho_valid.value = 0
    return sent


async def handoff_answer(env, limit):
    """The error code of the next hand-off answer, within limit cycles."""
    dut = env.dut
    await with_timeout(RisingEdge(dut.trk_ho_ack), limit * CLOCK_PS, "ps")
    await ReadOnly()
    err = int(dut.trk_ho_err.value)
    await FallingEdge(env.clk)
    return err


class Scenario:
    """Streams, plans and the run of one test."""

    def __init__(self, env, first_tick, last_tick):
        self.env = env
        self.first_tick = first_tick
        self.last_tick = last_tick
        self.streams = {0: None, 1: None}
        self.rates = {0: None, 1: None}
        self.plans = []
        self.base = 0
        self.placed = None
        self.epoch_ticks = []
        self.latches = {}

    def add_stream(self, index, signals, rate, rng, sigma=16.0):
        self.streams[index] = trksig.stream_samples(signals, rate, self.first_tick, self.last_tick, rng, sigma)
        self.rates[index] = rate

    def tick_cycle(self, tick):
        """Approximate core cycle at which the player delivers this tick."""
        return self.base + 3 * (tick - self.first_tick) + 12

    async def wait_tick(self, tick):
        delay = self.tick_cycle(tick) - self.env.now()
        if delay > 0:
            await self.env.cycles(delay)

    def sample_near(self, stream, low32, cycle):
        """Full tick of the stream sample whose low 32 bits are low32, nearest to the cycle."""
        ticks = self.streams[stream].tick
        hits = ticks[(ticks & 0xFFFFFFFF) == low32]
        assert len(hits), f"FREQ_TICK {low32} is not a tick of stream {stream}"
        approx = self.first_tick + (cycle - self.base) / 3
        return int(hits[np.argmin(np.abs(hits - approx))])

    def delivered_cycle(self, stream, tick):
        ticks = self.streams[stream].tick
        return self.base + 1 + int(self.placed[stream][np.searchsorted(ticks, tick)])

    async def program_and_start(self, plans=None, limit=40_000):
        """Program and start the channels, then wait until every seek has finished."""
        for plan in plans or self.plans:
            await program(self.env, plan)
            await start(self.env, plan)
        waited = 0
        for plan in plans or self.plans:
            while (await self.env.read(reg(plan.channel, "STATUS"))) & 3 != 2:
                assert waited < limit, f"channel {plan.channel} not armed {limit} cycles after its start"
                await self.env.cycles(100)
                waited += 100

    def play(self, delays=(0, 0)):
        env = self.env
        self.base = env.now()
        self.placed = env.play(self.first_tick, self.last_tick, self.streams[0], self.rates[0], self.streams[1],
                               self.rates[1], delays=delays)

    async def finish(self):
        limit = 3 * (self.last_tick - self.first_tick) + 4000
        await self.env.wait_played(limit)
        await self.env.cycles(DRAIN)

    def check_dumps(self, plans=None, minimum=1):
        dumps, _, _ = self.env.events()
        problems = []
        for plan in plans or self.plans:
            expected = plan.model().run(self.streams[plan.stream]).dumps
            assert len(expected) >= minimum, f"channel {plan.channel}: model gives only {len(expected)} dumps"
            problems += compare_dumps(dumps, expected, plan.channel, plan.config.fields.get("boc_k", 0))
        check_problems(self.env, problems, "dump mismatches")
        self.env.log.info(f"{len(dumps)} dumps of {len(plans or self.plans)} channels equal the model")
        return dumps

    async def epoch(self, tick, channels):
        """Arm a measurement epoch, wait for its completion and read the latches."""
        dut = self.env.dut
        await FallingEdge(self.env.clk)
        dut.lpa_epoch_tick.value = tick
        dut.lpa_epoch_arm.value = 1
        bound = max(self.tick_cycle(tick) - self.env.now(), 0) + 400
        await with_timeout(RisingEdge(dut.trk_epoch_done), bound * CLOCK_PS, "ps")
        await FallingEdge(self.env.clk)
        valid = await self.env.read(LATCH_VALID)
        seen = {}
        for channel in channels:
            if valid >> channel & 1:
                seen[channel] = await read_latch(self.env, channel)
        low = await self.env.read(EPOCH_TICK_LO)
        high = await self.env.read(EPOCH_TICK_HI)
        assert low | high << 32 == tick, f"EPOCH_TICK {low | high << 32}, armed {tick}"
        self.latches[tick] = (valid, seen)
        dut.lpa_epoch_arm.value = 0
        return valid, seen

    def check_latches(self, plans=None, latches=None, silent_plans=()):
        """Latches against the model for every plan, except that the channels of silent_plans never latch."""
        latches = self.latches if latches is None else latches
        problems = []
        for plan in plans or self.plans:
            model = {} if plan in silent_plans else plan.model().run(self.streams[plan.stream],
                                                                     list(latches)).latches
            for tick, (valid, seen) in latches.items():
                if tick in model:
                    if plan.channel not in seen:
                        problems.append(f"channel {plan.channel}: no latch at tick {tick}")
                    elif seen[plan.channel] != model[tick]:
                        problems.append(f"channel {plan.channel} tick {tick}: latch {seen[plan.channel]}, "
                                        f"model {model[tick]}")
                elif valid >> plan.channel & 1:
                    problems.append(f"channel {plan.channel}: latch valid at tick {tick} without a sample")
        check_problems(self.env, problems, "latch mismatches")


async def open_scenario(dut, name, salt, first_tick, last_tick):
    """A started bench, the test's generator and its scenario over the given ticks."""
    env = TrkEnv(dut)
    await env.start(name)
    return env, np.random.default_rng(env.seed * 11 + salt), Scenario(env, first_tick, last_tick)


def short_plan(channel, stream, rate, rng, start_tick, length=127, steps=None, dump_ms=1, pilot=False,
               cn0=55.0, epoch_steps=0, spacing=None):
    """A test-code channel on a signal that it starts aligned to."""
    rate_hz = RATE_HZ[rate]
    steps = rng.uniform(0.2, 0.9) if steps is None else steps
    overlay = tuple(int(b) for b in rng.integers(0, 2, 5)) if pilot else None
    fields = short_fields(length, overlay=overlay)
    signal = short_signal(fields, steps * rate_hz, rng, cn0=cn0, overlay=overlay)
    s = trk.start_for(signal, start_tick, rate_hz)
    s.code_freq = code_rate_word(steps)
    el, v = spacing if spacing is not None else (int(rng.integers(0, 256)), int(rng.integers(256, 512)))
    config = trk.ChannelConfig(fields=fields, pilot_wipe=pilot, dump_ms=dump_ms, epoch_steps=epoch_steps,
                               spacing_el=el, spacing_v=v, start_period=0)
    if pilot:
        # the signal's overlay period at the start chip
        period = int(np.floor(signal.code_chips([start_tick])[0] / length)) % len(overlay)
        config.start_period = period
    return Plan(channel=channel, stream=stream, config=config, start=s, gens=[(0, 1)]), signal


@cocotb.test()
@watchdog(4_000)
async def registers(dut):
    """Reset values, read-back, refused writes and commands, unmapped offsets."""
    env = TrkEnv(dut)
    await env.start("registers")
    assert await env.read(RUNNING) == 0
    assert await env.read(DUMP_READY) == 0
    assert await env.read(IRQ_STATUS) == 0
    for channel in (0, 13, 23):
        for name in ("CTRL", "STATUS", "CARR_FREQ", "CODE_FREQ", "GEN_CTRL", "DUMP_SEQ", "P_I", "VL_Q"):
            assert await env.read(reg(channel, name)) == 0, f"channel {channel} {name} not zero after reset"
    await env.write(reg(5, "SPACING"), 0xFFFFFFFF)
    assert await env.read(reg(5, "SPACING")) == 0x01FF01FF
    await env.write(reg(5, "CARR_FREQ"), 0x80000001)
    assert await env.read(reg(5, "CARR_FREQ")) == 0x80000001
    await env.write(IRQ_ENABLE, 0xFF)
    assert await env.read(IRQ_ENABLE) == 0x3F
    for offset, write in ((reg(2, "STATUS") & ~0x7F | 0x7C, False), (0xC34, False), (reg(3, "P_I"), True),
                          (reg(3, "FREQ_TICK"), True), (RUNNING, True)):
        _, err = await env.access(offset, write, 1)
        assert err == 1, f"offset {offset:#x} ({'write' if write else 'read'}) was not refused"
    # every read-only register of the common block refuses a write and keeps its value
    for offset in (RUNNING, DUMP_READY, EPOCH_TICK_LO, EPOCH_TICK_HI, LATCH_VALID, LATCH_CHIP, LATCH_CHIP + 4 * 23,
                   LATCH_CODE + 4 * 5, LATCH_CYCLES + 4 * 17, LATCH_CARR + 4 * 10, LATCH_PERIOD + 4 * 7,
                   reg(4, "REFUSE"), reg(9, "JUMP_TICK")):
        _, err = await env.access(offset, True, 0xFFFFFFFF)
        assert err == 1, f"write to read-only offset {offset:#x} was not refused"
        assert await env.read(offset) == 0, f"read-only offset {offset:#x} changed by a refused write"
    for value in (24 | OP_START << 8, 3, 24 | OP_JUMP << 8):
        _, err = await env.access(CMD, True, value)
        assert err == 1, f"CMD {value:#x} was not refused"
    assert await env.read(RUNNING) == 0
    assert await env.read(reg(3, "REFUSE")) == 0, "REFUSE set by commands the bus refused"


@cocotb.test()
@watchdog(150_000)
async def all_channels(dut):
    """24 channels at once on both streams, test codes, every stream rate, dumps bit-exact."""
    env, rng, scenario = await open_scenario(dut, "all_channels", 1, 1000, 1000 + 36_000)
    rate_b = RATES[1 + env.seed % 2]
    signals = {0: [], 1: []}
    for channel in range(24):
        stream = 0 if channel % 3 != 2 else 1
        rate = trksig.RATE_20M if stream == 0 else rate_b
        start_tick = 1200 + int(rng.integers(0, 400))
        steps = rng.uniform(0.3, 0.9) if stream == 0 else rng.uniform(0.6, 0.95)
        plan, signal = short_plan(channel, stream, rate, rng, start_tick, length=(127, 255)[channel % 2],
                                  steps=steps, pilot=channel % 4 == 1)
        scenario.plans.append(plan)
        signals[stream].append(signal)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], rate_b, rng)
    await scenario.program_and_start()
    running = await env.read(RUNNING)
    assert running == 0, f"channels running before their start tick: {running:#x}"
    scenario.play()
    await scenario.wait_tick(20_000)
    assert await env.read(RUNNING) == 0xFFFFFF
    await scenario.finish()
    scenario.check_dumps(minimum=2)


@cocotb.test()
@watchdog(700_000)
async def standard_codes(dut):
    """L1 C/A on stream A, L5 I5 with NH10 and Q5 with NH20 pilot wipe on stream B, 1 ms dumps."""
    _, rng, scenario = await open_scenario(dut, "standard_codes", 2, 0, 3 * 20460 + 8000)
    rate_hz = trksig.TICK_HZ
    ca = [trksig.l1ca(prn, cn0_dbhz=50.0, doppler=rng.uniform(-3000, 3000), code_phase=rng.uniform(0, 1023),
                      carrier_phase=rng.random(), data=np.array([0, 1])) for prn in (3, 17)]
    l5 = trksig.l5(9, cn0_dbhz=52.0, doppler=rng.uniform(-3000, 3000), code_phase=rng.uniform(0, 10230),
                   carrier_phase=rng.random())
    scenario.add_stream(0, ca, trksig.RATE_20M, rng)
    scenario.add_stream(1, [l5], trksig.RATE_20M, rng)
    start_tick = 1500
    for channel, signal in enumerate(ca):
        fields, sel = standard_fields("ca", (3, 17)[channel])
        config = trk.ChannelConfig(fields=fields, l2c_sel=sel, dump_ms=1, epoch_steps=1023, spacing_el=128,
                                   spacing_v=384)
        scenario.plans.append(Plan(channel=3 * channel, stream=0, config=config,
                                   start=trk.start_for(signal, start_tick, rate_hz)))
    for channel, quadrature in ((10, False), (14, True)):
        fields, sel = standard_fields("q5" if quadrature else "i5", 9)
        period_chips = l5.code_chips([start_tick])[0]
        config = trk.ChannelConfig(fields=fields, pilot_wipe=True, dump_ms=1, epoch_steps=10230, spacing_el=256,
                                   spacing_v=511, start_period=int(period_chips // codes.L5_LENGTH)
                                   % len(nh_bits(quadrature)))
        scenario.plans.append(Plan(channel=channel, stream=1, config=config,
                                   start=trk.start_for(l5, start_tick, rate_hz)))
    await scenario.program_and_start()
    scenario.play()
    await scenario.wait_tick(start_tick + 20460 + 500)
    await scenario.epoch(start_tick + 20460 + 1009, [p.channel for p in scenario.plans])
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=2)
    scenario.check_latches()
    q5 = [d for d in dumps if d.ch == 14]
    assert abs(q5[-1].p_q) > 4 * abs(q5[-1].e_q - q5[-1].l_q), "Q5 prompt does not dominate with pilot wipe"


@cocotb.test()
@watchdog(600_000)
async def l2c_cm_cl(dut):
    """L2C with both codes at 2.046 Msps: CM slots, CL slots and both, 1 ms epochs."""
    env, rng, scenario = await open_scenario(dut, "l2c_cm_cl", 3, 0, 2 * 20460 + 4000)
    rate = trksig.RATE_2M
    rate_hz = RATE_HZ[rate]
    signal = trksig.l2c(7, cl_chips=4 * codes.CM_LENGTH, cn0_dbhz=52.0, doppler=rng.uniform(-2000, 2000),
                        code_phase=2 * 200 + 0.4, carrier_phase=rng.random())
    scenario.add_stream(1, [signal], rate, rng)
    start_tick = 2009
    fields, _ = standard_fields("l2c", 7)
    for channel, slot_sel in ((4, trk.SLOT_BOTH), (5, trk.SLOT_CM), (6, trk.SLOT_CL)):
        config = trk.ChannelConfig(fields=fields, l2c_sel=cgen.L2C_BOTH, slot_sel=slot_sel, dump_ms=1,
                                   epoch_steps=1023, spacing_el=256, spacing_v=511)
        scenario.plans.append(Plan(channel=channel, stream=1, config=config,
                                   start=trk.start_for(signal, start_tick, rate_hz, both=True)))
    await scenario.program_and_start()
    scenario.play()
    await scenario.finish()
    for plan in scenario.plans:
        env.log.info(f"channel {plan.channel} STATUS {await env.read(reg(plan.channel, 'STATUS')):#x}")
    scenario.check_dumps(minimum=1)


@cocotb.test()
@watchdog(400_000)
async def dump_lengths_and_bit_sync(dut):
    """Dumps of 1, 5, 10 and 20 epochs, then bit sync moves every dump onto the bit edge."""
    env, rng, scenario = await open_scenario(dut, "dump_lengths", 4, 0, 60_000)
    signals = []
    for channel, dump_ms in zip((0, 7, 15, 22), (1, 5, 10, 20)):
        plan, signal = short_plan(channel, 0, trksig.RATE_20M, rng, 900, steps=0.95, dump_ms=dump_ms)
        scenario.plans.append(plan)
        signals.append(signal)
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    await scenario.program_and_start()
    scenario.play()

    # bit sync mid-epoch for two channels: 20 ms dumps on edge 7, 5 ms dumps on edge 3
    sync_tick = 30_000 + 60
    await scenario.wait_tick(sync_tick)
    dut.lpa_bitsync_ch.value = 22
    dut.lpa_bitsync_ms.value = 7
    dut.lpa_bitsync_valid.value = 1
    await FallingEdge(env.clk)
    dut.lpa_bitsync_ch.value = 7
    dut.lpa_bitsync_ms.value = 3
    await FallingEdge(env.clk)
    dut.lpa_bitsync_valid.value = 0
    await env.cycles(3)
    status = await env.read(reg(22, "STATUS"))
    assert status >> 2 & 1 and status >> 3 & 0x1F == 7, f"channel 22 STATUS {status:#x} after bit sync"
    # the pulse lands a sample or two after the tick, far from an epoch boundary
    scenario.plans[3].bitsync = [(sync_tick + 30, 7)]
    scenario.plans[1].bitsync = [(sync_tick + 30, 3)]
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=2)
    twenty = [d for d in dumps if d.ch == 22]
    aligned = [d for d in twenty if d.flags & 2]
    assert aligned and all(d.ms == 20 for d in aligned[1:]), "20-epoch dumps after bit sync are not whole bits"


@cocotb.test()
@watchdog(250_000)
async def reprogram_frequency(dut):
    """Frequency words change at random sample boundaries by register and by loop update; the
    latched phases equal the integral of the words at every epoch."""
    env, rng, scenario = await open_scenario(dut, "reprogram", 5, 0, 40_000)
    signals = {0: [], 1: []}
    rate_b = trksig.RATE_4M
    for channel, stream in ((1, 0), (2, 1), (9, 0), (20, 1)):
        rate = trksig.RATE_20M if stream == 0 else rate_b
        plan, signal = short_plan(channel, stream, rate, rng, 500, steps=rng.uniform(0.1, 0.6))
        scenario.plans.append(plan)
        signals[stream].append(signal)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], rate_b, rng)
    await scenario.program_and_start()
    scenario.play()

    words = {plan.channel: [plan.start.carr_freq, plan.start.code_freq] for plan in scenario.plans}

    async def boundary(plan, request):
        """Tick from which the newest word is in force, checked against the write cycle."""
        await env.cycles(30)
        low = await env.read(reg(plan.channel, "FREQ_TICK"))
        tick = scenario.sample_near(plan.stream, low, request)
        delivered = scenario.delivered_cycle(plan.stream, tick)
        assert request + 4 <= delivered + 8 and delivered <= request + 40, \
            f"channel {plan.channel}: new word from tick {tick}, delivered at cycle {delivered}, " \
            f"written at cycle {request}"
        return tick

    epoch_tick = 2009
    while epoch_tick < scenario.last_tick - 3000:
        await scenario.wait_tick(epoch_tick - 1500 + int(rng.integers(0, 600)))
        # one change per channel, by register or by loop update, at a random cycle
        for plan in scenario.plans:
            carr = int(rng.integers(-2**31, 2**31)) >> 6 & 0xFFFFFFFF
            code = code_rate_word(rng.uniform(0.05, 0.9))
            current = words[plan.channel]
            if rng.random() < 0.5:
                await env.cycles(int(rng.integers(1, 7)))
                request = env.now()
                await env.write(reg(plan.channel, "CARR_FREQ"), carr)
                current[0] = carr
                plan.freq_changes.append((await boundary(plan, request), current[0], current[1]))
                request = env.now()
                await env.write(reg(plan.channel, "CODE_FREQ"), code)
                current[1] = code
                plan.freq_changes.append((await boundary(plan, request), current[0], current[1]))
            else:
                await env.cycles(int(rng.integers(1, 7)))
                stale = rng.random() < 0.25
                dut.lpa_nco_ch.value = plan.channel
                dut.lpa_nco_gen.value = (plan.gens[-1][1] + (3 if stale else 0)) & 0xF
                dut.lpa_nco_carr_freq.value = carr
                dut.lpa_nco_code_freq.value = code
                dut.lpa_nco_valid.value = 1
                request = env.now()
                await FallingEdge(env.clk)
                dut.lpa_nco_valid.value = 0
                if stale:
                    await env.cycles(30)
                    continue
                current[0], current[1] = carr, code
                plan.freq_changes.append((await boundary(plan, request), carr, code))
        await scenario.epoch(epoch_tick, [p.channel for p in scenario.plans])
        epoch_tick += 3000
    await scenario.finish()
    scenario.check_latches()
    scenario.check_dumps()


@cocotb.test()
@watchdog(150_000)
async def overrun_and_dump_page(dut):
    """Unread dumps are superseded and counted; the dump page matches the model, VE and VL included."""
    env, rng, scenario = await open_scenario(dut, "overrun", 6, 0, 30_000)
    plan, signal = short_plan(11, 0, trksig.RATE_20M, rng, 700, steps=0.9)
    scenario.plans.append(plan)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    await env.write(IRQ_ENABLE, 0x3)
    await scenario.program_and_start()
    scenario.play()
    expected = plan.model().run(scenario.streams[0]).dumps

    # let several dumps close unread
    await scenario.wait_tick(12_000)
    # firmware repeats the reads when a dump closed between the two DUMP_SEQ reads
    for _ in range(3):
        status = await env.read(reg(11, "STATUS"))
        page = await read_dump(env, 11)
        if page is not None:
            break
    assert page is not None, "a dump closed between the two DUMP_SEQ reads three times running"
    seq = page["seq"]
    assert seq >= 4, f"only {seq} dumps closed by tick 12000"
    overruns = status >> 16
    assert overruns in (seq - 1, seq - 2), f"OVR_COUNT {overruns} with dump {seq} the newest"
    assert status >> 8 & 1, "OVERRUN status not set"
    assert (await env.read(IRQ_STATUS)) & 3 == 3
    assert int(dut.trk_irq.value) == 1
    model = expected[seq - 1]
    assert page["sums"] == model.sums, f"dump {seq} page sums {page['sums']}, model {model.sums}"
    assert (page["tick"], page["ms"], page["flags"], page["epoch"], page["gen"]) == \
        (model.tick, model.ms, model.flags, model.epoch, model.gen)

    # clear and read every dump in time: the count stays
    await env.write(reg(11, "STATUS"), 1 << 8)
    await env.write(IRQ_STATUS, 0x3F)
    assert int(dut.trk_irq.value) == 0 or (await env.read(IRQ_STATUS)) & 1
    held = (await env.read(reg(11, "STATUS"))) >> 16
    last_seq = seq
    for _ in range(8):
        while True:
            ready = await env.read(DUMP_READY)
            if ready >> 11 & 1:
                break
            await env.cycles(40)
        page = await read_dump(env, 11)
        if page is None:
            continue
        assert page["seq"] == last_seq + 1, f"dump {page['seq']} read after {last_seq}"
        assert page["sums"] == expected[page["seq"] - 1].sums
        last_seq = page["seq"]
    status = await env.read(reg(11, "STATUS"))
    assert status >> 16 == held, f"OVR_COUNT moved from {held} to {status >> 16} with every dump read"
    assert not status >> 8 & 1
    await scenario.finish()
    scenario.check_dumps()


@cocotb.test()
@watchdog(200_000)
async def restart_while_others_run(dut):
    """One channel is stopped at a tick and restarted on the other stream while five run on; a gap
    on stream A is flagged in the next dump."""
    env, rng, scenario = await open_scenario(dut, "restart", 7, 0, 45_000)
    signals = {0: [], 1: []}
    for channel, stream in ((0, 0), (4, 0), (5, 1), (12, 0), (18, 1), (23, 0)):
        rate = trksig.RATE_20M if stream == 0 else trksig.RATE_4M
        plan, signal = short_plan(channel, stream, rate, rng, 600, steps=rng.uniform(0.2, 0.5) if stream == 1
                                  else rng.uniform(0.5, 0.9))
        scenario.plans.append(plan)
        signals[stream].append(signal)
    second, signal_b = short_plan(4, 1, trksig.RATE_4M, rng, 25_004, steps=0.3)
    signals[1].append(signal_b)
    second.gens = [(0, 3)]
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], trksig.RATE_4M, rng)
    gap_tick = 30_001
    scenario.streams[0].gap[np.searchsorted(scenario.streams[0].tick, gap_tick)] = 1
    await scenario.program_and_start()
    scenario.play()

    first_run = scenario.plans[1]
    stop_tick = 20_000 + int(rng.integers(0, 50))
    first_run.stop_tick = stop_tick
    await scenario.wait_tick(stop_tick - 100)
    await command(env, 4, OP_STOP, stop_tick)
    await scenario.wait_tick(stop_tick + 200)
    status = await env.read(reg(4, "STATUS"))
    assert status & 3 == 0, f"channel 4 state {status & 3} after its stop tick"
    assert status >> 12 & 0xF == 2, f"channel 4 generation {status >> 12 & 0xF} after start and stop"
    await program(env, second)
    await start(env, second)
    assert (await env.read(reg(4, "STATUS"))) >> 12 & 0xF == 3
    await scenario.finish()

    dumps, _, _ = env.events()
    problems = []
    for plan in scenario.plans:
        if plan.channel != 4:
            problems += compare_dumps(dumps, plan.model().run(scenario.streams[plan.stream]).dumps, plan.channel)
    expected = first_run.model().run(scenario.streams[0]).dumps + second.model().run(scenario.streams[1]).dumps
    problems += compare_dumps(dumps, expected, 4)
    check_problems(env, problems, "dump mismatches")
    flagged = [d for d in dumps if d.ch in (0, 12, 23) and d.flags & 1 and d.tick >= gap_tick]
    assert len(flagged) == 3, f"gap on stream A flagged in {len(flagged)} of 3 channels"
    assert (await env.read(reg(0, "STATUS"))) >> 11 & 1
    assert (await env.read(IRQ_STATUS)) >> 4 & 1


@cocotb.test()
@watchdog(120_000)
async def handoff(dut):
    """A hand-off starts a channel with its own words; a busy channel and a missed start are refused."""
    env, rng, scenario = await open_scenario(dut, "handoff", 8, 0, 25_000)
    plan, signal = short_plan(8, 0, trksig.RATE_20M, rng, 6_000, length=255, steps=0.7)
    plan.gens = [(0, 1)]
    late, late_signal = short_plan(16, 0, trksig.RATE_20M, rng, 9_000, length=255, steps=0.7)
    scenario.plans.append(plan)
    scenario.add_stream(0, [signal, late_signal], trksig.RATE_20M, rng)
    for name, value in plan.config.register_writes(0) + [("CARR_FREQ", 0x1234), ("CODE_FREQ", 0x5678)]:
        await env.write(reg(8, name), value)
    for name, value in late.config.register_writes(0):
        await env.write(reg(16, name), value)
    scenario.play()

    async def hand_off(channel, s):
        await FallingEdge(env.clk)
        return await pulse_handoff(env, channel, s)

    await scenario.wait_tick(4_000)
    watch = cocotb.start_soon(handoff_answer(env, 3 * 2000 + 2000))
    await hand_off(8, plan.start)
    assert await watch == 0
    await env.cycles(2)
    _, handoffs, _ = env.events()
    delivered = scenario.delivered_cycle(0, plan.start.tick)
    assert 0 <= handoffs[-1][0] - delivered <= 12, \
        f"hand-off answered at cycle {handoffs[-1][0]}, sample 0 delivered at {delivered}"
    assert await env.read(reg(8, "CARR_FREQ")) == plan.start.carr_freq
    assert await env.read(reg(8, "CODE_FREQ")) == plan.start.code_freq

    watch = cocotb.start_soon(handoff_answer(env, 8))
    sent = await hand_off(8, plan.start)
    assert await watch == 1, "hand-off to a running channel not refused as busy"
    await env.cycles(2)
    _, handoffs, _ = env.events()
    assert handoffs[-1][0] - sent in (1, 2), f"busy answer {handoffs[-1][0] - sent} cycles after the hand-off"
    assert (await env.read(reg(8, "STATUS"))) >> 10 & 1

    # start tick already behind the stream and a long seek: missed
    missed = trk.Start(tick=scenario.first_tick + 100, chip=200, code_phase=0, carr_phase=0, carr_freq=0,
                       code_freq=code_rate_word(0.5))
    watch = cocotb.start_soon(handoff_answer(env, 600))
    await hand_off(16, missed)
    assert await watch == 2, "hand-off with a passed start tick not answered as missed"
    status = await env.read(reg(16, "STATUS"))
    assert status & 3 == 0 and status >> 9 & 1, f"channel 16 STATUS {status:#x} after a missed start"
    await scenario.finish()
    scenario.check_dumps(minimum=3)


@cocotb.test()
@watchdog(150_000)
async def data_wipe(dut):
    """Five-epoch dumps with the data wipe on: the bits of DATA_BITS undo the signal's data epoch by
    epoch, so the prompt adds coherently, bit-exact to the model."""
    _, rng, scenario = await open_scenario(dut, "data_wipe", 9, 0, 30_000)
    bits = (0, 1, 1, 0, 1)
    plan, signal = short_plan(10, 0, trksig.RATE_20M, rng, 700, steps=0.8, dump_ms=5, cn0=58.0)
    period = int(np.floor(signal.code_chips([700])[0] / 127)) + 1
    data = np.array([bits[(p - period) % 5] for p in range(period + 400)], dtype=np.int64)
    signal.components[0].data = data
    signal.components[0].data_chips = 127
    plan.config.data_wipe = True
    plan.config.data_bits = sum(b << k for k, b in enumerate(bits))
    unwiped, _ = short_plan(11, 0, trksig.RATE_20M, rng, 700, steps=0.8, dump_ms=5)
    unwiped.config = trk.ChannelConfig(**{**plan.config.__dict__, "data_wipe": False})
    unwiped.start = plan.start
    scenario.plans += [plan, unwiped]
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    await scenario.program_and_start()
    scenario.play()
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=5)
    wiped = [abs(d.p_i) + abs(d.p_q) for d in dumps if d.ch == 10][1:]
    plain = [abs(d.p_i) + abs(d.p_q) for d in dumps if d.ch == 11][1:]
    assert all(d.flags & 4 for d in dumps if d.ch == 10), "data wipe flag missing"
    assert np.mean(wiped) > 2.5 * np.mean(plain), f"wiped prompt {np.mean(wiped):.0f}, unwiped {np.mean(plain):.0f}"


@cocotb.test()
@watchdog(120_000)
async def latch_valid_rule(dut):
    """LATCH_VALID stays set after the epoch until LATCH_CARR is read after LATCH_CHIP, and an epoch end
    clears only the channels that did not latch at it."""
    env, rng, scenario = await open_scenario(dut, "latch_valid", 10, 0, 16_000)
    signals = []
    for channel in (3, 7):
        plan, signal = short_plan(channel, 0, trksig.RATE_20M, rng, 500, steps=rng.uniform(0.3, 0.8))
        scenario.plans.append(plan)
        signals.append(signal)
    stopped = scenario.plans[1]
    stopped.stop_tick = 7_000
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    scenario.add_stream(1, [], trksig.RATE_4M, rng)
    await scenario.program_and_start()
    scenario.play()
    await env.read(LATCH_CHIP + 4 * 7)

    # first epoch: both channels latch
    await scenario.wait_tick(3_000)
    await FallingEdge(env.clk)
    dut.lpa_epoch_tick.value = 4_009
    dut.lpa_epoch_arm.value = 1
    await with_timeout(RisingEdge(dut.trk_epoch_done), (scenario.tick_cycle(4_009) - env.now() + 400) * CLOCK_PS,
                       "ps")
    await FallingEdge(env.clk)
    dut.lpa_epoch_arm.value = 0
    assert await env.read(LATCH_VALID) == 1 << 3 | 1 << 7
    first_words = [await env.read(offset + 4 * 3) for offset in (LATCH_CHIP, LATCH_CODE, LATCH_CYCLES)]
    assert await env.read(LATCH_VALID) == 1 << 3 | 1 << 7, "LATCH_VALID changed by reads before LATCH_CARR"
    first_words.append(await env.read(LATCH_CARR + 4 * 3))
    assert await env.read(LATCH_VALID) == 1 << 7, "LATCH_CARR3 read did not clear bit 3 alone"
    for offset in (LATCH_CODE, LATCH_CYCLES, LATCH_CARR):
        await env.read(offset + 4 * 7)
    assert await env.read(LATCH_VALID) == 1 << 7, "LATCH_CARR7 read cleared a latch newer than the LATCH_CHIP7 read"

    # channel 7 stops before the second epoch, so its older words lose their valid bit at the epoch end
    await command(env, 7, OP_STOP, stopped.stop_tick)
    await scenario.wait_tick(8_000)
    await FallingEdge(env.clk)
    dut.lpa_epoch_tick.value = 9_009
    dut.lpa_epoch_arm.value = 1
    await env.cycles(4)
    assert await env.read(LATCH_VALID) == 1 << 7, "arming an epoch changed LATCH_VALID"
    await with_timeout(RisingEdge(dut.trk_epoch_done), (scenario.tick_cycle(9_009) - env.now() + 400) * CLOCK_PS,
                       "ps")
    await FallingEdge(env.clk)
    dut.lpa_epoch_arm.value = 0
    assert await env.read(LATCH_VALID) == 1 << 3, "epoch end kept the valid bit of a channel that did not latch"
    second = await read_latch(env, 3)
    assert await env.read(LATCH_VALID) == 0
    await scenario.finish()

    model = scenario.plans[0].model().run(scenario.streams[0], [4_009, 9_009]).latches
    first = latch_from(*first_words)
    assert first == model[4_009], f"latch at 4009 {first}, model {model[4_009]}"
    assert second == model[9_009], f"latch at 9009 {second}, model {model[9_009]}"
    scenario.check_dumps(plans=scenario.plans[:1], minimum=2)


# Entry ticks past an epoch tick after which a stream with no sample at or after it is silent for that epoch
# (trk.rst, Measurement epochs).
SILENT_TICKS = 64
EPOCH_PERIOD_TICKS = 300


async def held_epochs(scenario, first_tick, count, channels):
    """Arms epoch ticks 300 ticks apart and holds each one until 200 ticks past it, as the loop assist
    holds its tick until the next; returns LATCH_VALID and the latches read after each epoch end.

    Every armed tick must end within the bound of the rule, and nothing may latch at a tick
    once its end has been reported.
    """
    env = scenario.env
    dut = env.dut
    results = {}
    await FallingEdge(env.clk)
    dut.lpa_epoch_arm.value = 1
    for index in range(count):
        tick = first_tick + index * EPOCH_PERIOD_TICKS
        dut.lpa_epoch_tick.value = tick
        bound = max(scenario.tick_cycle(tick + SILENT_TICKS) - env.now(), 0) + 400
        try:
            await with_timeout(RisingEdge(dut.trk_epoch_done), bound * CLOCK_PS, "ps")
        except SimTimeoutError:
            raise AssertionError(f"no epoch end for tick {tick} within {bound} cycles of arming it") from None
        await FallingEdge(env.clk)
        valid = await env.read(LATCH_VALID)
        seen = {channel: await read_latch(env, channel) for channel in channels if valid >> channel & 1}
        low = await env.read(EPOCH_TICK_LO)
        high = await env.read(EPOCH_TICK_HI)
        assert low | high << 32 == tick, f"EPOCH_TICK {low | high << 32}, armed {tick}"
        await scenario.wait_tick(tick + 200)
        late = await env.read(LATCH_VALID)
        assert late == 0, f"LATCH_VALID {late:#x} after the end of epoch {tick}: a channel latched after it"
        results[tick] = (valid, seen)
    await FallingEdge(env.clk)
    dut.lpa_epoch_arm.value = 0
    return results


def one_stream_plans(scenario, rng, channels_a, channels_b, rate_b):
    """Test-code channels on stream A at 20.46 Msps and on stream B; returns the signals per stream."""
    signals = {0: [], 1: []}
    for channels, stream, rate in ((channels_a, 0, trksig.RATE_20M), (channels_b, 1, rate_b)):
        for channel in channels:
            start_tick = 600 + int(rng.integers(0, 200))
            plan, signal = short_plan(channel, stream, rate, rng, start_tick, steps=rng.uniform(0.3, 0.8))
            scenario.plans.append(plan)
            signals[stream].append(signal)
    return signals


@cocotb.test()
@watchdog(60_000)
async def epochs_stream_b_empty(dut):
    """Stream B delivers no sample at all, as when it is disabled or at RATE 3: an epoch ends for every
    tick armed 300 ticks apart, the stream-A channels latch as the model does and the channel set to
    stream B, which never starts, does not."""
    env, rng, scenario = await open_scenario(dut, "epochs_b_empty", 23, 0, 6_000)
    signals = one_stream_plans(scenario, rng, (0, 4, 13), (5,), trksig.RATE_20M)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    await scenario.program_and_start()
    scenario.play()
    await scenario.wait_tick(2_500)
    assert await env.read(RUNNING) == 1 << 0 | 1 << 4 | 1 << 13, "channels running other than those on A"
    results = await held_epochs(scenario, 3_009, 8, [p.channel for p in scenario.plans])
    await scenario.finish()
    _, _, epochs = env.events()
    assert len(epochs) == len(results), f"{len(epochs)} epoch ends for {len(results)} armed ticks"
    scenario.check_latches(latches=results, silent_plans=scenario.plans[3:])
    scenario.check_dumps(plans=scenario.plans[:3], minimum=2)


@cocotb.test()
@watchdog(60_000)
async def epochs_stream_b_stops(dut):
    """Stream B at 4.092 Msps stops delivering while two channels run on it: epochs before the stop
    latch on both streams, and after it every armed tick still ends, with only the A channels latched."""
    env, rng, scenario = await open_scenario(dut, "epochs_b_stops", 24, 0, 6_000)
    signals = one_stream_plans(scenario, rng, (0, 4), (5, 18), trksig.RATE_4M)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], trksig.RATE_4M, rng)
    stream_b = scenario.streams[1]
    kept = stream_b.tick < 3_700
    scenario.streams[1] = trksig.StreamSamples(tick=stream_b.tick[kept], i=stream_b.i[kept], q=stream_b.q[kept],
                                               gap=stream_b.gap[kept])
    await scenario.program_and_start()
    scenario.play()
    await scenario.wait_tick(2_500)
    assert await env.read(RUNNING) == 1 << 0 | 1 << 4 | 1 << 5 | 1 << 18
    results = await held_epochs(scenario, 3_009, 8, [p.channel for p in scenario.plans])
    assert await env.read(RUNNING) == 1 << 0 | 1 << 4 | 1 << 5 | 1 << 18, "channels left RUN"
    await scenario.finish()
    _, _, epochs = env.events()
    assert len(epochs) == len(results), f"{len(epochs)} epoch ends for {len(results)} armed ticks"
    latched_b = [tick for tick, (valid, _) in results.items() if valid >> 5 & 1]
    assert latched_b == [3_009, 3_309, 3_609], f"channel 5 latched at {latched_b}"
    scenario.check_latches(latches=results)
    scenario.check_dumps(minimum=2)


@cocotb.test()
@watchdog(60_000)
async def epochs_stream_b_late(dut):
    """Stream B delivers each sample 120 ticks after its entry, past the silent bound, so it is silent at
    every epoch: the epochs end on stream A alone, and the B channels, which do take the sample of each
    epoch tick later, never latch. Their dumps still equal the model."""
    env, rng, scenario = await open_scenario(dut, "epochs_b_late", 25, 0, 6_000)
    signals = one_stream_plans(scenario, rng, (0, 4), (5, 18), trksig.RATE_20M)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], trksig.RATE_20M, rng)
    await scenario.program_and_start()
    scenario.play(delays=(0, 3 * 120))
    await scenario.wait_tick(2_500)
    assert await env.read(RUNNING) == 1 << 0 | 1 << 4 | 1 << 5 | 1 << 18
    results = await held_epochs(scenario, 3_009, 8, [p.channel for p in scenario.plans])
    await scenario.finish()
    _, _, epochs = env.events()
    assert len(epochs) == len(results), f"{len(epochs)} epoch ends for {len(results)} armed ticks"
    scenario.check_latches(latches=results, silent_plans=scenario.plans[2:])
    scenario.check_dumps(minimum=2)


@cocotb.test()
@watchdog(60_000)
async def handoff_both_codes(dut):
    """A hand-off to a channel in mode 2 with both codes is refused with error 3 and leaves the channel
    idle; the same channel set to CM only is started."""
    env, rng, scenario = await open_scenario(dut, "handoff_both", 11, 0, 12_000)
    plan, signal = short_plan(20, 0, trksig.RATE_20M, rng, 6_000, length=255, steps=0.7)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    writes = dict(plan.config.register_writes(0))
    for name, value in writes.items():
        await env.write(reg(20, name), value)
    await env.write(reg(20, "CARR_FREQ"), 0x1234)
    scenario.play()

    async def hand_off(s):
        await FallingEdge(env.clk)
        await pulse_handoff(env, 20, s)

    gen_ctrl = writes["GEN_CTRL"] & ~(3 | 3 << 20)
    await env.write(reg(20, "GEN_CTRL"), gen_ctrl | 2)
    await scenario.wait_tick(2_000)
    watch = cocotb.start_soon(handoff_answer(env, 8))
    await hand_off(plan.start)
    assert await watch == 3, "hand-off to a both-codes channel not refused with error 3"
    status = await env.read(reg(20, "STATUS"))
    assert status & 3 == 0 and status >> 10 & 1, f"channel 20 STATUS {status:#x} after the refusal"
    assert status >> 12 & 0xF == 0, "a refused hand-off changed the generation"
    assert await env.read(reg(20, "CARR_FREQ")) == 0x1234, "a refused hand-off wrote the frequency words"
    assert (await env.read(IRQ_STATUS)) >> 3 & 1

    # CM only (L2C_SEL 1) in mode 2 is started
    await env.write(reg(20, "GEN_CTRL"), gen_ctrl | 2 | 1 << 20)
    watch = cocotb.start_soon(handoff_answer(env, 3 * 5000))
    await hand_off(plan.start)
    assert await watch == 0, "hand-off to a CM-only channel not taken"
    assert await env.read(reg(20, "CARR_FREQ")) == plan.start.carr_freq
    await scenario.finish()


@cocotb.test()
@watchdog(60_000)
async def handoff_meets_gen_ctrl_write(dut):
    """A hand-off that arrives in the cycle a GEN_CTRL write to its channel is decoded sees the new mode: a
    switch from CM only to both codes in that cycle refuses the hand-off."""
    env, rng, scenario = await open_scenario(dut, "handoff_gen_ctrl", 12, 0, 12_000)
    plan, signal = short_plan(20, 0, trksig.RATE_20M, rng, 6_000, length=255, steps=0.7)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    writes = dict(plan.config.register_writes(0))
    for name, value in writes.items():
        await env.write(reg(20, name), value)
    gen_ctrl = writes["GEN_CTRL"] & ~(3 | 3 << 20)
    await env.write(reg(20, "GEN_CTRL"), gen_ctrl | 2 | 1 << 20)
    scenario.play()
    await scenario.wait_tick(2_000)

    answers = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if int(dut.trk_ho_ack.value):
                answers.append(int(dut.trk_ho_err.value))
                return

    cocotb.start_soon(watch())

    # request in one cycle, decode and hand-off in the next
    await FallingEdge(env.clk)
    dut.ctl_rb_addr.value = reg(20, "GEN_CTRL")
    dut.ctl_rb_write.value = 1
    dut.ctl_rb_wdata.value = gen_ctrl | 2
    dut.ctl_rb_req.value = 1
    await FallingEdge(env.clk)
    dut.ctl_rb_req.value = 0
    await pulse_handoff(env, 20, plan.start)
    for _ in range(20):
        if answers:
            break
        await FallingEdge(env.clk)

    assert answers == [3], f"hand-off answers {answers}, expected the refusal 3"
    assert await env.read(reg(20, "GEN_CTRL")) & (3 | 3 << 20) == 2, "GEN_CTRL write lost"
    assert await env.read(reg(20, "STATUS")) & 3 == 0, "channel started by a refused hand-off"
    await scenario.finish()


# REFUSE reasons and the BOC rate limit (the specification's refusal table)
REFUSE_BUSY, REFUSE_BOTH, REFUSE_MEM_RANGE, REFUSE_MEM_OVL, REFUSE_BOC_RATE, REFUSE_JUMP = range(1, 7)
HO_CONFIG = 4


def boc_rate_refused(boc_k, code_freq):
    return boc_k * code_freq > boc.CHANNEL_BOC_RATE_MAX


async def refuse_of(env, channel):
    word = await env.read(reg(channel, "REFUSE"))
    return word & 0xF, word >> 8 & 0xFF


@cocotb.test()
@watchdog(60_000)
async def refusals(dut):
    """Start, hand-off and jump refusals: REFUSE reason and count, and a refused start changes nothing.
    BOC_RATE is tried at its limit and one step past it for BOC_K 2 and 15, by firmware and by hand-off,
    and BOC(1,1) starts with a code rate a few steps above a quarter of a chip per sample."""
    env = TrkEnv(dut)
    await env.start("refusals")
    channel = 7
    fields = cgen.test127_fields()
    config = trk.ChannelConfig(fields=fields)
    for name, value in config.register_writes(0):
        await env.write(reg(channel, name), value)
    gen_ctrl = config.gen_ctrl_word()
    far = 1 << 40
    count = 0

    async def expect(reason, what):
        nonlocal count
        count += 1
        seen = await refuse_of(env, channel)
        assert seen == (reason, count), f"{what}: REFUSE reason and count {seen}, expected {(reason, count)}"

    async def state():
        return await env.read(reg(channel, "STATUS")) & 3

    async def stop():
        await command(env, channel, OP_STOP, 0)
        await env.cycles(10)
        assert await state() == 0, "channel not idle after a stop"

    # BOC(1,1) at 4.092 Msps with a positive code Doppler
    await env.write(reg(channel, "GEN_CTRL"), gen_ctrl | 2 << 24)
    await env.write(reg(channel, "CODE_FREQ"), (1 << 30) + 5)
    await command(env, channel, OP_START, far)
    await env.cycles(4)
    assert await state() != 0, "BOC(1,1) start at CODE_FREQ 2^30 + 5 refused"
    assert await refuse_of(env, channel) == (0, 0), "an accepted start moved REFUSE"
    await stop()

    for boc_k in (2, 15):
        await env.write(reg(channel, "GEN_CTRL"), gen_ctrl | boc_k << 24)
        limit = boc.CHANNEL_BOC_RATE_MAX // boc_k
        assert not boc_rate_refused(boc_k, limit) and boc_rate_refused(boc_k, limit + 1)

        # one step past the limit: refused, and nothing else changes
        await env.write(reg(channel, "CODE_FREQ"), limit + 1)
        before = await env.read(reg(channel, "STATUS"))
        await command(env, channel, OP_START, far)
        await expect(REFUSE_BOC_RATE, f"firmware start, BOC_K {boc_k}, CODE_FREQ one past the limit")
        status = await env.read(reg(channel, "STATUS"))
        assert status & 3 == 0 and status >> 10 & 1, f"STATUS {status:#x} after a refused start"
        assert status >> 12 & 0xF == before >> 12 & 0xF, "a refused start changed the generation"
        assert await env.read(reg(channel, "CODE_FREQ")) == limit + 1

        # at the limit: started
        await env.write(reg(channel, "STATUS"), 1 << 10)
        await env.write(reg(channel, "CODE_FREQ"), limit)
        await command(env, channel, OP_START, far)
        await env.cycles(4)
        assert await state() != 0, f"start at the BOC rate limit of BOC_K {boc_k} refused"
        assert await refuse_of(env, channel) == (REFUSE_BOC_RATE, count), "an accepted start moved REFUSE"

        # a start to a channel that is not idle, then a jump to a channel that is not running
        await command(env, channel, OP_START, far)
        await expect(REFUSE_BUSY, "start of a seeking channel")
        await env.write(CMD, channel | OP_JUMP << 8)
        await env.cycles(2)
        await expect(REFUSE_JUMP, "jump of a channel that is not running")
        await stop()

        # hand-offs one past the limit and at it
        ho = trk.Start(tick=far, chip=0, code_phase=0, carr_phase=0, carr_freq=0x1000 + boc_k, code_freq=limit + 1)
        watch = cocotb.start_soon(handoff_answer(env, 8))
        await FallingEdge(env.clk)
        await pulse_handoff(env, channel, ho)
        assert await watch == HO_CONFIG, "hand-off past the BOC rate limit not refused with error 4"
        await expect(REFUSE_BOC_RATE, f"hand-off, BOC_K {boc_k}, one past the limit")
        assert await state() == 0
        assert await env.read(reg(channel, "CARR_FREQ")) != ho.carr_freq, "a refused hand-off wrote the frequency words"
        ho.code_freq = limit
        await FallingEdge(env.clk)
        await pulse_handoff(env, channel, ho)
        await env.cycles(4)
        assert await state() != 0, f"hand-off at the BOC rate limit of BOC_K {boc_k} refused"
        assert await env.read(reg(channel, "CODE_FREQ")) == limit
        watch = cocotb.start_soon(handoff_answer(env, 200))
        await stop()
        assert await watch == 2, "a stopped hand-off was not answered as missed"
        assert await refuse_of(env, channel) == (REFUSE_BOC_RATE, count), "an accepted hand-off moved REFUSE"

    # no subcarrier: any code rate starts
    await env.write(reg(channel, "GEN_CTRL"), gen_ctrl)
    await env.write(reg(channel, "CODE_FREQ"), 0xFFFFFFFF)
    await command(env, channel, OP_START, far)
    await env.cycles(4)
    assert await state() != 0, "start without a subcarrier refused at a high code rate"
    await stop()

    # a hand-off to a both-codes channel
    await env.write(reg(channel, "GEN_CTRL"), 2 | fields["g1_len"] << 4)
    watch = cocotb.start_soon(handoff_answer(env, 8))
    await FallingEdge(env.clk)
    await pulse_handoff(env, channel, trk.Start(tick=far, chip=0, code_phase=0, carr_phase=0, carr_freq=0,
                                                code_freq=0))
    assert await watch == 3
    await expect(REFUSE_BOTH, "hand-off to a both-codes channel")
    assert await refuse_of(env, 6) == (0, 0) and await refuse_of(env, 8) == (0, 0), "REFUSE of another channel"


def boc_plan(channel, stream, rate, rng, start_tick, boc_k, cosine=False, steps=0.2, dump_ms=1, epoch_ms=1,
             length=127):
    """A test-code channel with a sine or cosine subcarrier, VE and VL one half-period out."""
    rate_hz = RATE_HZ[rate]
    fields = short_fields(length)
    if boc_k:
        fields.update(boc_k=boc_k, boc_cos=int(cosine))
    gen = cgen.Generator(fields)
    code = gen.chips(0, gen.chips_per_period)
    component = trksig.Component(code=np.asarray(code, dtype=np.uint8), boc_k=boc_k, boc_cos=cosine)
    signal = trksig.Signal(components=[component], chip_rate=steps * rate_hz, carrier_hz=trksig.L1_HZ,
                           cn0_dbhz=55.0, doppler=rng.uniform(-4000, 4000), code_phase=rng.uniform(0, length),
                           carrier_phase=rng.random())
    s = trk.start_for(signal, start_tick, rate_hz)
    s.code_freq = code_rate_word(steps)
    config = trk.ChannelConfig(fields=fields, dump_ms=dump_ms, epoch_ms=epoch_ms, spacing_el=64,
                               spacing_v=256 // boc_k if boc_k else 256)
    return Plan(channel=channel, stream=stream, config=config, start=s, gens=[(0, 1)]), signal


@cocotb.test()
@watchdog(80_000)
async def boc_taps(dut):
    """BOC(1,1) channels with sine and cosine phasing and a BOC(6,1)-like one on test codes: every tap
    takes the subcarrier at its own phase, dumps bit-exact with the model, trk_dump_boc set."""
    env, rng, scenario = await open_scenario(dut, "boc_taps", 13, 0, 20_000)
    signals = {0: [], 1: []}
    for channel, stream, boc_k, cosine, steps in ((0, 0, 2, False, 0.2), (1, 0, 2, True, 0.22),
                                                   (14, 0, 12, True, 0.04), (22, 1, 0, False, 0.5)):
        rate = trksig.RATE_20M if stream == 0 else trksig.RATE_4M
        plan, signal = boc_plan(channel, stream, rate, rng, 1000 + int(rng.integers(0, 300)), boc_k, cosine,
                                steps, length=(127, 255)[channel % 2])
        scenario.plans.append(plan)
        signals[stream].append(signal)
    scenario.add_stream(0, signals[0], trksig.RATE_20M, rng)
    scenario.add_stream(1, signals[1], trksig.RATE_4M, rng)
    await scenario.program_and_start()
    scenario.play()
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=3)
    assert all(d.boc == (d.ch != 22) for d in dumps), "trk_dump_boc differs from the channels' BOC_K"


async def jump_boundary(env, scenario, plan, request, what):
    """Full tick of the first slewed sample, checked against the cycle the request was made in."""
    await env.cycles(30)
    low = await env.read(reg(plan.channel, "JUMP_TICK"))
    tick = scenario.sample_near(plan.stream, low, request)
    delivered = scenario.delivered_cycle(plan.stream, tick)
    assert request + 4 <= delivered + 8 and delivered <= request + 40, \
        f"{what}: jump from tick {tick}, delivered at cycle {delivered}, requested at cycle {request}"
    return tick


async def pulse_jump(env, channel, gen, direction):
    dut = env.dut
    await FallingEdge(env.clk)
    dut.lpa_jump_ch.value = channel
    dut.lpa_jump_gen.value = gen
    dut.lpa_jump_dir.value = direction
    dut.lpa_jump_valid.value = 1
    request = env.now()
    await FallingEdge(env.clk)
    dut.lpa_jump_valid.value = 0
    return request


@cocotb.test()
@watchdog(120_000)
async def code_jump(dut):
    """Firmware jumps toward VE and toward VL and a loop-assist jump on a BOC(1,1) channel: the code phase
    latched after them, every dump and its JUMP flag equal the model's; CODE_FREQ is unchanged; a stale
    request is dropped and a request during a jump is refused."""
    env, rng, scenario = await open_scenario(dut, "code_jump", 14, 0, 30_000)
    plan, signal = boc_plan(3, 0, trksig.RATE_20M, rng, 1000, 2, steps=0.2)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    scenario.add_stream(1, [], trksig.RATE_4M, rng)
    scenario.plans.append(plan)
    await scenario.program_and_start()
    scenario.play()
    channel = plan.channel
    assert await refuse_of(env, channel) == (0, 0)

    # firmware, toward VE then toward VL
    for at, direction in ((6_000, 0), (11_000, 1)):
        await scenario.wait_tick(at + int(rng.integers(0, 200)))
        request = env.now()
        await env.write(CMD, channel | OP_JUMP << 8 | direction << CMD_DIR)
        tick = await jump_boundary(env, scenario, plan, request, f"firmware jump {direction}")
        plan.jumps.append((tick, direction))

    # loop assist: a stale generation is dropped, the current one jumps, a second request meanwhile is refused
    gen = (await env.read(reg(channel, "STATUS"))) >> 12 & 0xF
    before = await env.read(reg(channel, "JUMP_TICK"))
    await scenario.wait_tick(16_000)
    await pulse_jump(env, channel, (gen - 1) & 0xF, 0)
    await env.cycles(60)
    assert await env.read(reg(channel, "JUMP_TICK")) == before, "a stale loop-assist jump was taken"
    assert await refuse_of(env, channel) == (0, 0), "a stale loop-assist jump was counted as a refusal"
    await scenario.wait_tick(20_000)
    request = await pulse_jump(env, channel, gen, 0)
    await env.write(CMD, channel | OP_JUMP << 8 | 1 << CMD_DIR)
    assert await refuse_of(env, channel) == (REFUSE_JUMP, 1), "a jump during a jump was not refused"
    plan.jumps.append((await jump_boundary(env, scenario, plan, request, "loop-assist jump"), 0))

    await scenario.epoch(24_009, [channel])
    assert await env.read(reg(channel, "CODE_FREQ")) == plan.start.code_freq, "a jump changed CODE_FREQ"
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=20)
    scenario.check_latches()
    flagged = [d for d in dumps if d.ch == channel and d.flags >> 4 & 1]
    assert len(flagged) >= 3, f"only {len(flagged)} dumps carry the JUMP flag"


@cocotb.test()
@watchdog(80_000)
async def symbol_dumps(dut):
    """Symbol-length dumps of 4 and 10 ms (one test-code period per epoch), 12 ms dumps of three 4 ms
    epochs, and DUMP_MS above the 20 ms limit, which closes after floor(20 / EPOCH_MS) epochs."""
    env, rng, scenario = await open_scenario(dut, "symbol_dumps", 15, 0, 16_000)
    signals = []
    setups = ((4, 2, 1, 4, 1), (5, 2, 1, 10, 1), (6, 0, 3, 4, 3), (7, 0, 5, 10, 2))
    for channel, boc_k, dump_ms, epoch_ms, _ in setups:
        plan, signal = boc_plan(channel, 0, trksig.RATE_20M, rng, 800 + int(rng.integers(0, 300)), boc_k,
                                steps=0.2 if boc_k else 0.5, dump_ms=dump_ms, epoch_ms=epoch_ms)
        scenario.plans.append(plan)
        signals.append(signal)
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    await scenario.program_and_start()
    scenario.play()
    await scenario.wait_tick(9_000)
    page = await read_dump(env, 4)
    assert page is not None and page["ms"] == 1 and page["flags"] & 2, f"channel 4 dump page {page}"
    await scenario.finish()

    # the model runs channel 7 with the epochs that the limit leaves
    for plan, (_, _, _, _, epochs) in zip(scenario.plans, setups):
        plan.config.dump_ms = epochs
    dumps = scenario.check_dumps(minimum=3)
    for channel, _, _, epoch_ms, epochs in setups:
        lengths = {d.ms for d in dumps if d.ch == channel}
        assert lengths <= {epochs * epoch_ms}, f"channel {channel}: dump lengths {lengths}"
        assert all(d.flags & 2 for d in dumps if d.ch == channel), f"channel {channel}: dump not aligned"


async def load_memory(env, words):
    """Words into the bench's code memory, one a cycle pair."""
    memory = env.dut.memory
    for address, word in words.items():
        await FallingEdge(env.clk)
        memory.write_addr.value = address
        memory.write_data.value = word
        memory.write.value = 1
        await FallingEdge(env.clk)
        memory.write.value = 0


def memory_plan(channel, rng, start_tick, cosine, length=300, overlay_len=7, base=0x100, overlay_base=0x40,
                steps=0.2):
    """A BOC(1,1) memory code with a memory overlay, and the words it needs."""
    rate_hz = RATE_HZ[trksig.RATE_20M]
    code = boc.random_chips(length, int(rng.integers(1 << 30)))
    overlay = boc.random_chips(overlay_len, int(rng.integers(1 << 30)))
    image = boc.Memory()
    words = image.load(base, code)
    words.update(image.load(overlay_base, overlay))
    # start well into the overlay, so that a long one has its period above 31
    periods = int(rng.integers(overlay_len // 2, overlay_len)) if overlay_len > 32 else 0
    signal = trksig.memory_code(code, boc_k=2, boc_cos=cosine, overlay=overlay, chip_rate=steps * rate_hz,
                                cn0_dbhz=55.0, doppler=rng.uniform(-4000, 4000),
                                code_phase=rng.uniform(0, length) + periods * length, carrier_phase=rng.random())
    s = trk.start_for(signal, start_tick, rate_hz)
    s.code_freq = code_rate_word(steps)
    fields = boc.memory_fields(length, base, overlay_base, overlay_len, boc_k=2, boc_cos=cosine)
    period = int(np.floor(signal.code_chips([start_tick])[0] / length)) % overlay_len
    config = trk.ChannelConfig(fields=fields, pilot_wipe=True, spacing_el=64, spacing_v=128, start_period=period,
                               memory=image)
    return Plan(channel=channel, stream=0, config=config, start=s, gens=[(0, 1)]), signal, words


@cocotb.test()
@watchdog(80_000)
async def boc_memory_code(dut):
    """BOC(1,1) memory codes with memory overlays, sine and cosine, dumps bit-exact with the model, and an
    overlay of 100 bits whose period, above 31, is latched whole."""
    env, rng, scenario = await open_scenario(dut, "boc_memory", 16, 0, 16_000)
    signals = []
    for channel, cosine, base, overlay_base, overlay_len in ((9, False, 0x100, 0x40, 7),
                                                             (17, True, 0x1F00, 0x1FF0, 100)):
        plan, signal, words = memory_plan(channel, rng, 900 + int(rng.integers(0, 200)), cosine, base=base,
                                          overlay_base=overlay_base, overlay_len=overlay_len)
        await load_memory(env, words)
        scenario.plans.append(plan)
        signals.append(signal)
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    scenario.add_stream(1, [], trksig.RATE_4M, rng)
    await scenario.program_and_start()
    scenario.play()
    await scenario.epoch(12_009, [9, 17])
    assert scenario.latches[12_009][1][17].period > 31, "the long overlay's latched period is not above 31"
    await scenario.finish()
    scenario.check_dumps(minimum=5)
    scenario.check_latches()


def tiny_plan(channel, rng, start_tick, length, steps):
    """A shift-register code cut to a few chips, with a five-bit overlay and the pilot wipe, dumps of about 20
    chips. VL sits 1.5 chips late, so it also reads the position two before the prompt."""
    rate_hz = RATE_HZ[trksig.RATE_20M]
    overlay = tuple(int(b) for b in rng.integers(0, 2, 5))
    fields = short_fields(127, overlay=overlay)
    fields["gen_len"] = length - 1
    signal = short_signal(fields, steps * rate_hz, rng, overlay=overlay)
    s = trk.start_for(signal, start_tick, rate_hz)
    s.code_freq = code_rate_word(steps)
    period = int(np.floor(signal.code_chips([start_tick])[0] / length)) % len(overlay)
    config = trk.ChannelConfig(fields=fields, pilot_wipe=True, dump_ms=20 // length, spacing_el=128, spacing_v=384,
                               start_period=period)
    return Plan(channel=channel, stream=0, config=config, start=s, gens=[(0, 1)]), signal


@cocotb.test()
@watchdog(80_000)
async def tiny_codes(dut):
    """Codes of 1, 2, 3 and 5 chips with register overlays, and memory codes of 1 and 2 chips with memory
    overlays of 7 and 33 bits: the seek places the prompt and the taps before it in the periods before,
    dumps and latches equal the model."""
    env, rng, scenario = await open_scenario(dut, "tiny_codes", 17, 0, 12_000)
    signals = []
    for channel, length in ((0, 1), (4, 2), (8, 3), (12, 5)):
        plan, signal = tiny_plan(channel, rng, 900 + int(rng.integers(0, 200)), length, 0.05)
        scenario.plans.append(plan)
        signals.append(signal)
    for channel, length, overlay_len, base, overlay_base in ((16, 1, 7, 0x100, 0x40), (20, 2, 33, 0x1F00, 0x1FF0)):
        plan, signal, words = memory_plan(channel, rng, 900 + int(rng.integers(0, 200)), False, length=length,
                                          overlay_len=overlay_len, base=base, overlay_base=overlay_base, steps=0.05)
        plan.config.dump_ms = 20 // length
        await load_memory(env, words)
        scenario.plans.append(plan)
        signals.append(signal)
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    scenario.add_stream(1, [], trksig.RATE_4M, rng)
    await scenario.program_and_start()
    scenario.play()
    channels = [plan.channel for plan in scenario.plans]
    await scenario.epoch(8_009, channels)
    await scenario.finish()
    scenario.check_dumps(minimum=5)
    scenario.check_latches()


@cocotb.test()
@watchdog(60_000)
async def memory_refusals(dut):
    """MEM_RANGE and MEM_OVL at each limit and one past it, by firmware start, against the model's rule."""
    env = TrkEnv(dut)
    await env.start("memory_refusals")
    channel = 11
    far = 1 << 40
    count = 0
    cases = [
        dict(length=10_230, base=8191 - 10_229 // 32),
        dict(length=10_230, base=8192 - 10_229 // 32),
        dict(length=4_092, base=0x100, overlay_len=2048, overlay_base=8191 - 2047 // 32),
        dict(length=4_092, base=0x100, overlay_len=2048, overlay_base=8192 - 2047 // 32),
        dict(length=4_092, base=0x100, overlay_len=2049, overlay_base=0),
        dict(length=4_092, base=0x100, overlay_len=1, overlay_base=8191),
    ]
    for case in cases:
        fields = boc.memory_fields(case["length"], case["base"], case.get("overlay_base"),
                                   case.get("overlay_len", 0))
        if case.get("overlay_len") == 2049:
            fields.update(ovl_en=1, ovl_mem=1)
        config = trk.ChannelConfig(fields=fields, memory=boc.Memory())
        code_freq = code_rate_word(0.2)
        expected = trk.refusal(config, code_freq)
        for name, value in config.register_writes(0):
            await env.write(reg(channel, name), value)
        await env.write(reg(channel, "CODE_FREQ"), code_freq)
        await command(env, channel, OP_START, far)
        await env.cycles(4)
        state = await env.read(reg(channel, "STATUS")) & 3
        if expected:
            count += 1
            assert state == 0, f"{case}: started, the model refuses with {expected}"
        else:
            assert state != 0, f"{case}: refused, the model starts it"
            await command(env, channel, OP_STOP, 0)
            await env.cycles(10)
        seen = await refuse_of(env, channel)
        assert seen[1] == count and (not expected or seen[0] == expected), \
            f"{case}: REFUSE {seen}, expected reason {expected} and count {count}"
    # the overlay from memory in another mode
    fields = dict(cgen.test127_fields(), ovl_en=1, ovl_mem=1, ovl_len=0)
    config = trk.ChannelConfig(fields=fields)
    assert trk.refusal(config, 0) == REFUSE_MEM_OVL
    for name, value in config.register_writes(0):
        await env.write(reg(channel, name), value)
    await command(env, channel, OP_START, far)
    await env.cycles(4)
    assert await refuse_of(env, channel) == (REFUSE_MEM_OVL, count + 1), "OVL_MEM in mode 0 not refused"


async def start_near(env, scenario, plan, ahead):
    """START for the tick that the stream reaches about ahead ticks after the command lands."""
    s = plan.start
    await env.write(CMD_TICK_HI, 0)
    await env.write(CMD_CHIP, s.chip)
    await env.write(CMD_CODE_PHASE, s.code_phase)
    before = env.now()
    await env.write(CMD_CARR_PHASE, s.carr_phase)
    write_cycles = env.now() - before
    landing = env.now() + 2 * write_cycles
    tick = scenario.first_tick + (landing - scenario.base - 12) // 3 + ahead
    await env.write(CMD_TICK_LO, tick)
    await env.write(CMD, plan.channel | OP_START << 8)
    return tick


@cocotb.test()
@watchdog(80_000)
async def memory_seek_missed(dut):
    """Memory codes with memory overlays on the three channels of lane 0, started two ticks ahead, miss the
    start while their seek still fetches: each ends IDLE with MISSED, and started again with time for the
    seek gives dumps equal to the model."""
    env, rng, scenario = await open_scenario(dut, "memory_seek_missed", 19, 0, 16_000)
    restart_tick = 6_000
    signals = []
    for channel in (0, 1, 2):
        base = 0x200 * (channel + 1)
        plan, signal, words = memory_plan(channel, rng, restart_tick + 100 * channel, bool(channel & 1), base=base,
                                          overlay_base=base + 0x100)
        await load_memory(env, words)
        scenario.plans.append(plan)
        signals.append(signal)
    scenario.add_stream(0, signals, trksig.RATE_20M, rng)
    scenario.add_stream(1, [], trksig.RATE_4M, rng)
    for plan in scenario.plans:
        await program(env, plan)
    scenario.play()
    await scenario.wait_tick(2_000)

    for plan in scenario.plans:
        await start_near(env, scenario, plan, 2)
    await env.cycles(100)
    for plan in scenario.plans:
        status = await env.read(reg(plan.channel, "STATUS"))
        assert status & 3 == 0 and status >> 9 & 1, f"channel {plan.channel} STATUS {status:#x} after a missed start"
    assert not any(env.dumps_of(plan.channel) for plan in scenario.plans), "a missed channel dumped"

    # the second start moves the generation again
    for plan in scenario.plans:
        plan.gens = [(0, 2)]
    await scenario.program_and_start()
    await scenario.finish()
    scenario.check_dumps(minimum=4)


@cocotb.test()
@watchdog(80_000)
async def jump_cancelled_by_stop(dut):
    """A stop command taken in the cycle after a loop-assist jump request cancels the jump before it begins:
    no slewed sample, no JUMP flag, JUMP_TICK and REFUSE untouched, dumps equal to the model without a jump
    up to the stop tick."""
    env, rng, scenario = await open_scenario(dut, "jump_stop", 17, 0, 16_000)
    plan, signal = boc_plan(5, 0, trksig.RATE_20M, rng, 1000, 2, steps=0.2)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    scenario.plans.append(plan)
    await scenario.program_and_start()
    scenario.play()
    channel = plan.channel
    plan.stop_tick = 12_000
    # The stop command moves the generation, so it comes less than a dump before the stop tick: a dump
    # opened after it is discarded at the stop and never carries the new generation.
    await scenario.wait_tick(plan.stop_tick - 300)
    gen = (await env.read(reg(channel, "STATUS"))) >> 12 & 0xF
    await env.write(CMD_TICK_LO, plan.stop_tick)
    await env.write(CMD_TICK_HI, 0)

    # the stop's request in one cycle, its decode with the jump request in the next, applied one later
    await FallingEdge(env.clk)
    dut.ctl_rb_addr.value = CMD
    dut.ctl_rb_write.value = 1
    dut.ctl_rb_wdata.value = channel | OP_STOP << 8
    dut.ctl_rb_req.value = 1
    await FallingEdge(env.clk)
    dut.ctl_rb_req.value = 0
    await pulse_jump(env, channel, gen, 0)
    await env.cycles(60)
    assert await env.read(reg(channel, "JUMP_TICK")) == 0, "a jump cancelled by a stop began"
    assert await refuse_of(env, channel) == (0, 0), "the cancelled jump was counted as a refusal"
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=8)
    assert not any(d.flags >> 4 & 1 for d in dumps), "a dump carries the JUMP flag"


async def next_dump_of(env, channel, limit=5_000):
    """Tick of the next dump of the channel on the port, within limit cycles."""
    dut = env.dut
    for _ in range(limit):
        await RisingEdge(env.clk)
        await ReadOnly()
        if int(dut.trk_dump_valid.value) and int(dut.trk_dump_ch.value) == channel:
            tick = int(dut.trk_dump_tick.value)
            await FallingEdge(env.clk)
            return tick
    raise AssertionError(f"no dump of channel {channel} within {limit} cycles")


@cocotb.test()
@watchdog(80_000)
async def jump_across_generation_change(dut):
    """A generation bump while a loop-assist jump slews lets the jump finish: the dumps after it, with the
    new generation, equal the model's with the whole half-period slewed."""
    env, rng, scenario = await open_scenario(dut, "jump_gen", 18, 0, 14_000)
    plan, signal = boc_plan(19, 0, trksig.RATE_20M, rng, 1000, 2, steps=0.2)
    scenario.add_stream(0, [signal], trksig.RATE_20M, rng)
    scenario.plans.append(plan)
    await scenario.program_and_start()
    scenario.play()
    channel = plan.channel
    await scenario.wait_tick(6_000)

    # right after a dump closes, so the bump lands well inside the next dump
    closed = await next_dump_of(env, channel)
    request = await pulse_jump(env, channel, 1, 1)
    # a BOC(1,1) jump takes 16 samples, about 48 cycles at this rate
    await env.cycles(15)
    dut.lpa_gen_bump_ch.value = channel
    dut.lpa_gen_bump.value = 1
    await FallingEdge(env.clk)
    dut.lpa_gen_bump.value = 0
    plan.gens = [(0, 1), (closed + 200, 2)]
    plan.jumps.append((await jump_boundary(env, scenario, plan, request, "jump across a bump"), 1))
    assert (await env.read(reg(channel, "STATUS"))) >> 12 & 0xF == 2, "generation not bumped"
    assert await refuse_of(env, channel) == (0, 0), "the jump was refused"
    await scenario.finish()
    dumps = scenario.check_dumps(minimum=15)
    assert any(d.flags >> 4 & 1 for d in dumps), "no dump carries the JUMP flag"

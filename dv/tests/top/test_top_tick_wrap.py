"""The tick wrap at 2^48 through mgn_top (doc/interface.rst, Tick order).

After reset the testbench deposits the front end's tick counter a little below 2^48, a backdoor of
the bench with no switch in the product. Across the wrap the block then captures the snapshot and
replays a job window that straddles it, tracks a channel started before it, stops and starts
channels at ticks past it that were commanded before it, latches measurement epochs on both sides,
and hands a channel off to a start tick past it. Every report, dump, latch, epoch tick and hand-off
word equals the model's."""
import os

import cocotb
import numpy as np
from cocotb.handle import Deposit
from cocotb.triggers import FallingEdge

from mgn_watchdog import watchdog
from mgn_model import cgen as model_cgen
from mgn_model import firmware as model_fw
from mgn_model import job as model_job
from mgn_model import lpa
from mgn_model import snap as model_snap
from mgn_model import trk, trksig
from mgn_model.tickorder import TICK_MODULUS, after, at_or_after, before, diff, wrap
from test_top_jobs import check_report, compare_dump
from test_top_trk import read_latch
import top_jobs
from top_trk import PAGE, TRK_PAGE_OFFSETS, TRK_RUNNING, TrackingTop, Watched, short_signal_and_start

WRAP = TICK_MODULUS
# the deposit puts the first played sample a little under this many ticks (2 ms) below 2^48
LEAD_TICKS = 41_000
# the bench follows the dumps up to this many ticks (0.4 ms) after the wrap
FOLLOW_TICKS = 8_000
DUMP_ADDR = 0x0800_0000
OP_START, OP_STOP = 1, 2
# the OVERRIDE write before the starts bumps every generation once, and each start once more
GEN = 2
STEPS = {2: 0.45, 5: 0.35, 9: 0.6}


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


async def deposit_tick(top, tick):
    """Testbench backdoor: the core-side tick counter of the front end and its modulo-10 phase
    jump to this tick, which the next FIFO entry takes."""
    counter = top.tb.dut.u_fe.u_tick
    await FallingEdge(top.env.clk)
    counter.tick_next_q.value = Deposit(tick)
    counter.tick_next_phase_q.value = Deposit(tick % 10)


def tracked(channel, stream, fields):
    config = trk.ChannelConfig(fields=fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
    return Watched(channel=channel, stream=stream, config=config, start=None, gen=GEN)


async def start_at(top, watched, signal, tick):
    """Start the channel on its signal at a 48-bit tick; the signal's own time counts from the play."""
    local = diff(tick, top.t0)
    start = trk.start_for(signal, local, trksig.TICK_HZ)
    start.tick = tick
    watched.start = start
    await top.start_channel(watched)


async def wait_until(top, tick):
    """Wait until the samples of this tick have entered, in tick order."""
    while before(top.now_tick(), tick):
        await top.wait_tick(tick)


async def follow_epochs(top, channels, until, seen):
    """Poll EPOCH_COUNT and read every channel's latch after each epoch, until the tick given."""
    count = await top.lpa_read("EPOCH_COUNT")
    while before(top.now_tick(), until):
        now = await top.lpa_read("EPOCH_COUNT")
        if now != count:
            last = await top.lpa_read("EPOCH_LAST_LO") | (await top.lpa_read("EPOCH_LAST_HI")) << 32
            latches = {channel: await read_latch(top, channel) for channel in channels}
            assert await top.lpa_read("EPOCH_COUNT") == now, "the next epoch came before the latches were read"
            assert now == count + 1, f"EPOCH_COUNT moved from {count} to {now} between polls"
            seen.append((last, latches))
            count = now
        await top.env.cycles(30)


@cocotb.test()
@watchdog(600_000)
async def snapshot_tracking_and_handoff_across_the_wrap(tb):
    """Capture, a job window, tracking, a stop and a start, epochs and a hand-off across the tick wrap,
    all equal to the model."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 31)
    samples = LEAD_TICKS + FOLLOW_TICKS + 500

    # stream A: a 127-chip target at 4.092 Mcps for the job and the hand-off, and a 255-chip signal for
    # channel 2; stream B: the signals of channels 5 and 9
    fields = model_cgen.test127_fields()
    code = model_cgen.Generator(fields).chips(0, 127)
    chip_rate = 4 * 1.023e6
    target = trksig.short_code(code, chip_rate=chip_rate, cn0_dbhz=56.0, doppler=1200.0,
                               code_phase=rng.uniform(0, 127), carrier_phase=rng.random())
    channel_fields, signals = {}, {}
    for channel, length in ((2, 255), (5, 127), (9, 127)):
        channel_fields[channel], signals[channel], _ = short_signal_and_start(
            rng, trksig.RATE_20M, 0, STEPS[channel], length=length)
    watched = {channel: tracked(channel, 0 if channel == 2 else 1, channel_fields[channel]) for channel in signals}
    # the loops stay out, so the words of every run are its start words
    await top.lpa_write("OVERRIDE", sum(1 << channel for channel in (2, 5, 9, 20)))

    await deposit_tick(top, WRAP - LEAD_TICKS)
    await top.play([target, signals[2]], [signals[5], signals[9]], samples, rng)
    before_wrap = diff(WRAP, top.t0)
    top.env.log.info(f"first sample at tick {top.t0}, {before_wrap} ticks below 2^48")
    assert 0 < before_wrap < LEAD_TICKS, "the deposit did not bring the tick near 2^48"

    def at(offset):
        """The 48-bit tick this many ticks after the wrap."""
        return wrap(WRAP + offset)

    # channels 2 and 5 start well before the wrap
    await start_at(top, watched[2], signals[2], wrap(top.t0 + 1_000))
    await start_at(top, watched[5], signals[5], wrap(top.t0 + 1_200))

    # a job whose replay window straddles the wrap, pushed before capture reaches its first sample
    job = top_jobs.short_job_model(code=127, chip_rate=chip_rate, log2n=8, passes=2, detector=model_fw.DET_PCND,
                                   nrot=4, rot_first=-2, tag=0x57, thresh_db=6.0, rate=trksig.RATE_20M,
                                   dump=True, dump_addr=DUMP_ADDR)
    job.start_tick = at(-700)
    desc = job.descriptor()
    needed = top_jobs.samples_needed(desc)
    assert diff(at(needed), top.t0) < samples, "the play is too short for the job"
    pushed = await top.fw.push(desc)
    assert pushed.accepted, f"push refused with reason {pushed.reason}"

    # epochs every 400 ticks from 3,000 ticks before the wrap, read on both sides of it
    period = 40
    epoch_start = at(-3_003)
    await top.lpa_write("EPOCH_PERIOD", period)
    await top.lpa_write("EPOCH_START_LO", epoch_start & 0xFFFFFFFF)
    await top.lpa_write("EPOCH_START_HI", epoch_start >> 32)
    await top.lpa_write("EPOCH_CTRL", 1)

    # the dumps of channels 2, 5 and 9, and of channel 20 once the hand-off has started it
    follow = cocotb.start_soon(top.follow([2, 5, 9, 20], at(FOLLOW_TICKS), loops=False))
    seen = []
    epochs = cocotb.start_soon(follow_epochs(top, (2, 5, 9), at(3_000), seen))

    # before the wrap: stop channel 5 and start channel 9 at ticks past it
    await wait_until(top, at(-2_000))
    stop_tick = at(500)
    stop_commanded = top.now_tick()
    await top.command(5, OP_STOP, trk.Start(tick=stop_tick, chip=0, code_phase=0, carr_phase=0, carr_freq=0,
                                            code_freq=0))
    await start_at(top, watched[9], signals[9], at(700))
    await wait_until(top, at(-300))
    running = await top.trk_read(TRK_RUNNING)
    assert running >> 5 & 1, "channel 5 stopped before the wrap, its stop tick lies after it"
    assert not running >> 9 & 1, "channel 9 started before the wrap, its start tick lies after it"
    assert running >> 2 & 1, "channel 2 not running"

    # the job's report and dump
    (report,) = await top.fw.wait_reports(1, timeout_cycles=200_000, poll_cycles=500)
    await top.fw.consume(1)
    i_codes, q_codes = model_snap.job_samples(top.outputs[0], top.setup.threshold, job.start_tick,
                                              trksig.RATE_20M)
    expected = model_job.run(desc, i_codes, q_codes)
    check_report(report, expected, desc, pushed.seq)
    compare_dump(top.env.mem.qwords(DUMP_ADDR, len(expected.dump)), expected.dump, desc)
    assert report.peaks_valid > 0, "the job found no peak to hand off"
    top.env.log.info(f"job from tick {job.start_tick} over the wrap: report and {len(expected.dump)} dump words "
                     f"equal the model, reference tick {report.ref_tick}")

    running = await top.trk_read(TRK_RUNNING)
    assert not running >> 5 & 1 and running >> 9 & 1, f"RUNNING {running:#x} after the stop and start ticks"

    # hand-off of the job's peak into channel 20 after the wrap
    target_config = trk.ChannelConfig(fields=fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
    for name, value in target_config.register_writes(0):
        await top.trk_write(PAGE * 20 + TRK_PAGE_OFFSETS[name], value)
    await top.lpa_write("HO_SEQ", report.seq)
    command_tick = top.now_tick()
    status = await top.handoff(20)
    assert status >> 4 & 7 == lpa.TAKEN, f"hand-off result {status >> 4 & 7}"
    peak = report.peaks[0]
    got = await top.check_handoff(desc, report, peak)
    margin = await top.lpa_reset_value("HO_MARGIN")
    assert got["tick"] % 10 == 9 and at_or_after(got["tick"], wrap(command_tick + margin)), got["tick"]
    assert 0 < diff(got["tick"], WRAP) < 20_000, f"hand-off start tick {got['tick']} not past the wrap"
    handed = Watched(channel=20, stream=0, config=target_config,
                     start=trk.Start(tick=got["tick"], chip=got["chip"], code_phase=got["code_phase"],
                                     carr_phase=0, carr_freq=got["carr_freq"], code_freq=got["code_freq"]),
                     gen=GEN)
    handed.words = [(handed.start.tick, handed.start.carr_freq, handed.start.code_freq)]
    top.watched[20] = handed
    await epochs
    await follow

    problems = []
    # dumps of every run against the model, channel 5 up to its stop
    for w in (watched[2], watched[9], handed):
        problems += top.compare_dumps(w, top.model_run(w).dumps)
    # the stop command bumps the generation at once, so the dumps that open after it carry the next one
    w5 = watched[5]
    switch = next(k for k, d in enumerate(w5.dumps) if d.gen != GEN)
    assert w5.dumps[switch].seq == w5.dumps[switch - 1].seq + 1, "the bench missed a dump of channel 5"
    bumped = wrap(w5.dumps[switch - 1].tick + 1)
    assert 0 <= diff(bumped, stop_commanded) < 500, f"generation of channel 5 moved at tick {bumped}, " \
        f"the stop was commanded at {stop_commanded}"
    gens5 = [(w5.start.tick, GEN), (bumped, GEN + 1)]
    model5 = trk.Channel(w5.config, w5.start, stop_tick=stop_tick, gens=gens5)
    problems += top.compare_dumps(w5, model5.run(top.outputs[1]).dumps)
    counts = {w.channel: len(w.dumps) for w in (watched[2], watched[5], watched[9], handed)}
    assert counts[2] >= 20 and counts[5] >= 10 and counts[9] >= 10 and counts[20] >= 4, f"dumps read {counts}"
    assert all(at_or_after(stop_tick, d.tick) for d in w5.dumps) and any(after(d.tick, at(-1)) for d in w5.dumps), \
        "channel 5 did not run up to its stop tick"
    assert all(at_or_after(d.tick, at(700)) for d in watched[9].dumps)

    # the epochs: 9 modulo 10 on both sides of the wrap, latched as the model integrates
    ticks = [last for last, _ in seen]
    want = lpa.epoch_ticks(epoch_start, period, len(ticks))
    assert ticks == want, f"epoch ticks {ticks}, model {want}"
    assert sum(diff(t, WRAP) < 0 for t in ticks) >= 4 and sum(diff(t, WRAP) >= 0 for t in ticks) >= 4, \
        f"epoch ticks {ticks} not on both sides of the wrap"
    latched = 0
    for w, stream_stop in ((watched[2], None), (watched[5], stop_tick), (watched[9], None)):
        channel = trk.Channel(w.config, w.start, stop_tick=stream_stop)
        model = channel.run(top.outputs[w.stream], ticks).latches
        for tick, latches in seen:
            if tick in model:
                latched += 1
                if model[tick] != latches[w.channel]:
                    problems.append(f"channel {w.channel} epoch {tick}: design {latches[w.channel]}, "
                                    f"model {model[tick]}")
    top.check_problems(problems, "mismatches")
    top.env.log.info(f"{len(ticks)} epochs from tick {ticks[0]} to {ticks[-1]}, {latched} latches, dumps {counts}, "
                     f"hand-off start at tick {got['tick']}: all equal to the model")


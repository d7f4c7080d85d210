"""Memory-code tracking channels through mgn_top: BOC(1,1) in closed loops, memory overlays across their
wraps, every channel in memory mode beside a job and APB traffic, and the start refusals."""
import math

import cocotb
import numpy as np

import top_memcode
import top_fe
from mgn_model import boc, lpa, trk, trksig
from mgn_model import firmware as model_fw
from mgn_model import job as model_job
from mgn_model.tickorder import diff
from mgn_watchdog import watchdog
from test_top_jobs import DUMP_BASE, check_report, compare_dump, seed
from test_top_trk import loop_coefficients, start_on
from top_env import TopEnv
from top_trk import PAGE, RATE_HZ, TRK_CMD, TRK_CMD_TICK_HI, TRK_CMD_TICK_LO, TRK_PAGE_OFFSETS, TRK_REG, TrackingTop, Watched

TRK = 0xA000
REFUSE = 0x74
STATUS_REFUSED = 1 << 10
SPACING_EL, SPACING_V = 32, 128


def memory_channel(codes, channel, stream, length, steps, rate, rng, boc_k=2, overlay_len=0, cn0=62.0,
                   dump_ms=1, epoch_ms=1, code_seed=None):
    """A memory-code signal and the channel set up for it (its start comes once the tick is known)."""
    chips, base = codes.code(length, code_seed if code_seed is not None else seed() * 100 + channel)
    overlay = None
    overlay_base = None
    if overlay_len:
        overlay = boc.overlay_like(overlay_len, seed() * 100 + 50 + channel)
        overlay_base = codes.place(overlay)
    fields = boc.memory_fields(length, base, overlay_base, overlay_len, boc_k=boc_k)
    signal = trksig.memory_code(chips, boc_k=boc_k, overlay=overlay, chip_rate=steps * RATE_HZ[rate],
                                cn0_dbhz=cn0, doppler=rng.uniform(-2000, 2000), code_phase=rng.uniform(0, length),
                                carrier_phase=rng.random())
    config = trk.ChannelConfig(fields=fields, dump_ms=dump_ms, epoch_steps=0, spacing_el=SPACING_EL,
                               spacing_v=SPACING_V, pilot_wipe=bool(overlay_len), epoch_ms=epoch_ms,
                               memory=codes.memory)
    return Watched(channel=channel, stream=stream, config=config, start=None), signal


def start_period(watched, signal, top, local_tick):
    """START_PERIOD: the signal's overlay period at the channel's first sample."""
    rate = top.rates[watched.stream]
    decimation = trksig.RATE_DECIMATION[rate]
    absolute = top.t0 + local_tick
    absolute += (decimation - 1 - absolute % decimation) % decimation
    chips = float(signal.code_chips([absolute - top.t0])[0])
    length = len(signal.components[0].code)
    return math.floor(chips / length) % watched.config.fields["g1_reset"]


@cocotb.test()
@watchdog(500_000)
async def boc11_closed_loops(tb):
    """BOC(1,1) memory codes of 97 and 161 chips on both streams with the loops closed; every dump and
    loop word equals the model chain. E and L sit 1/8 chip out, VE and VL half a chip."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 31)
    codes = top_memcode.CodeSet(base=0x0200)
    assist = lpa.LoopAssist()
    chosen = []
    signals = {0: [], 1: []}
    for channel, stream, length, steps, error in ((3, 0, 97, 0.2, 120.0), (14, 1, 161, 0.22, -90.0)):
        watched, signal = memory_channel(codes, channel, stream, length, steps, top.rates[stream], rng)
        coefficients = loop_coefficients(top.rates[stream], steps, length=length)
        assist.coefficients[channel] = coefficients
        await top.set_coefficients(channel, coefficients)
        chosen.append((watched, signal, error))
        signals[stream].append(signal)
    await top_memcode.load_memory(top.env, codes.image)
    samples = 45_000
    await top.play(signals[0], signals[1], samples, rng)
    for watched, signal, error in chosen:
        await start_on(top, watched, signal, 3_000, freq_error=error)
    watched = [w for w, _, _ in chosen]
    await top.follow([w.channel for w in watched], top.t0 + samples - 2000)

    top.check_closed_loops(watched, assist)
    for w in watched:
        prompt = np.mean([np.hypot(d.sums[4], d.sums[5]) for d in w.dumps[-10:]])
        side = np.mean([max(np.hypot(d.sums[0], d.sums[1]), np.hypot(d.sums[8], d.sums[9])) for d in w.dumps[-10:]])
        assert prompt > 1.5 * side, f"channel {w.channel}: prompt {prompt:.0f}, very early or late {side:.0f}"


@cocotb.test()
@watchdog(500_000)
async def memory_overlays_across_the_wrap(tb):
    """Pilots with memory overlays and the pilot wipe on, loops out: a 25-bit overlay on a 97-chip code
    standing for a 4 ms period in 20 ms dumps (EPOCH_MS 4, DUMP_MS 5), and an 1,800-bit overlay on a
    33-chip code started ten periods before the overlay wraps (EPOCH_MS 10, DUMP_MS 2)."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 32)
    codes = top_memcode.CodeSet(base=0x1000)
    short, short_signal = memory_channel(codes, 5, 0, 97, 0.2, top.rates[0], rng, overlay_len=boc.E1C_OVERLAY,
                                         dump_ms=5, epoch_ms=4)
    long, long_signal = memory_channel(codes, 18, 0, 33, 0.2, top.rates[0], rng, overlay_len=boc.L1C_OVERLAY,
                                       dump_ms=2, epoch_ms=10)
    local_start = 3_000
    # put the 1,800-bit overlay ten periods short of its wrap at the start
    at_start = long_signal.code_chips([local_start])[0] - long_signal.code_phase
    long_signal.code_phase = (1790 + 0.4) * 33 - at_start
    await top.lpa_write("OVERRIDE", 1 << short.channel | 1 << long.channel)
    await top_memcode.load_memory(top.env, codes.image)
    samples = 45_000
    await top.play([short_signal, long_signal], [], samples, rng)
    for watched, signal in ((short, short_signal), (long, long_signal)):
        watched.config.start_period = start_period(watched, signal, top, local_start)
        await start_on(top, watched, signal, local_start)
        # the OVERRIDE write and the start each bump the generation
        watched.gen = 2
    assert long.config.start_period == 1790, f"1,800-bit overlay starts at period {long.config.start_period}"
    await top.follow([short.channel, long.channel], top.t0 + samples - 1000, loops=False)

    problems = []
    for w in (short, long):
        problems += top.compare_dumps(w, top.model_run(w).dumps)
    top.check_problems(problems)
    assert len(short.dumps) >= 3 and len(long.dumps) >= 40, f"{len(short.dumps)} and {len(long.dumps)} dumps"
    top.env.log.info("%d and %d dumps equal the model across both overlay wraps", len(short.dumps), len(long.dumps))

    # the pilot wipe holds the prompt on one sign through both wraps
    for w in (short, long):
        signs = {int(np.sign(d.sums[4])) for d in w.dumps}
        assert len(signs) == 1, f"channel {w.channel}: prompt changes sign with the overlay wiped"


def check_chosen_dumps(top, chosen):
    """At least two dumps of every chosen channel, all equal to the model."""
    problems = []
    for watched, _ in chosen:
        if len(watched.dumps) < 2:
            problems.append(f"channel {watched.channel}: only {len(watched.dumps)} dumps read")
        problems += top.compare_dumps(watched, top.model_run(watched).dumps)
    top.check_problems(problems)


async def memory_traffic(tb, channels, loads, dump_ms):
    """Memory-mode channels started on one tick while a memory-code job runs on stream A and APB loads
    and reads words no generator uses. Dumps, report and grid dump equal the model, and every word read
    back equals the one written. Returns MEM_WAIT as read at the end."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 33 + len(channels))
    codes = top_memcode.CodeSet(base=0x0040)
    await top.lpa_write("OVERRIDE", sum(1 << c for c, _ in channels))
    chosen = []
    signals = {0: [], 1: []}
    for channel, stream in channels:
        length = (97, 129, 161)[channel % 3]
        watched, signal = memory_channel(codes, channel, stream, length, 0.2 + 0.01 * (channel % 5),
                                         top.rates[stream], rng, cn0=58.0, dump_ms=dump_ms)
        chosen.append((watched, signal))
        signals[stream].append(signal)
    job_chips, job_base = codes.code(1023, seed() + 340)
    await top_memcode.load_memory(top.env, codes.image)
    used = set(codes.image)

    samples = 40_000
    await top.play(signals[0], signals[1], samples, rng)
    start_local = 2_500 + 250 * len(channels)
    for watched, signal in chosen:
        await start_on(top, watched, signal, start_local)
        # the OVERRIDE write and the start each bump the generation
        watched.gen = 2
    ticks = {w.start.tick for w, _ in chosen}
    assert len(ticks) == 1, f"channels start on ticks {sorted(ticks)}"

    # a memory-code job on the captured stream A
    offset = start_local + 500
    job = model_fw.Job(code_length=1023, rate=model_fw.RATE_20M, log2n=10, detector=model_fw.DET_PCND, passes=1,
                       nrot=1, generator=boc.memory_fields(1023, job_base, boc_k=0), dump=True, dump_addr=DUMP_BASE,
                       start_tick=top.t0 + offset, tag=0xC4, thresh_db=6.0)
    desc = job.descriptor()
    codes_i, codes_q = top_fe.snapshot_codes(top.ports[0], top.setup.threshold)
    expected_job = model_job.run(desc, codes_i[offset:], codes_q[offset:], memory=codes.memory)
    # the loads and the seeks of the starts, then a fresh count for the run
    loading = await top_memcode.read_waits(top.env)
    top.env.log.info("MEM_WAIT after the loads and starts: %s", dict(zip(top_memcode.WAIT_FIELDS, loading)))
    top_memcode.check_waits(loading)
    await top.env.apb.write(top_memcode.MEM_WAIT, 0xFFFFFFFF)
    result = await top.fw.push(desc)
    assert result.accepted, f"memory-code job refused with reason {result.reason}"

    # APB loads and reads of free words while everything runs
    free = [address for address in range(0x1800, 0x2000) if address not in used][:loads]
    written = {address: int(rng.integers(0, 2**32)) for address in free}
    apb_waits = []
    for first, words in top_memcode.runs(written):
        await top.env.apb.write(top_memcode.MEM_ADDR, first)
        for word in words:
            _, error, wait = await top.env.apb.access(top_memcode.MEM_DATA, True, word)
            assert not error, "pslverr on a MEM_DATA write"
            apb_waits.append(wait)
    back, waits = await top_memcode.read_memory(top.env, free[0], len(free))
    apb_waits += waits
    bad = [f"{a:#06x}: {b:#010x} read, {written[a]:#010x} written" for a, b in zip(free, back) if b != written[a]]
    assert not bad, f"{len(bad)} words read back wrong, first {bad[0]}"
    code_words, waits = await top_memcode.read_memory(top.env, job_base, 32)
    apb_waits += waits
    assert code_words == [codes.image[job_base + k] for k in range(32)], "code words read back wrong"

    await top.follow([w.channel for w, _ in chosen], top.t0 + samples - 1500, loops=False)
    (report,) = await top.fw.wait_reports(1, timeout_cycles=200_000)
    await top.fw.consume(1)
    check_report(report, expected_job, desc, result.seq)
    compare_dump(top.env.mem.qwords(DUMP_BASE, len(expected_job.dump)), expected_job.dump, desc)

    check_chosen_dumps(top, chosen)
    waits = await top_memcode.read_waits(top.env)
    top.env.log.info("MEM_WAIT: %s; longest MEM_DATA answer %d wait states", dict(zip(top_memcode.WAIT_FIELDS, waits)),
                     max(apb_waits))
    # MEM_DATA is answered within 13 cycles, and a unit answer after d cycles costs d + 2 wait states
    assert max(apb_waits) <= 15, f"MEM_DATA answered after {max(apb_waits)} wait states"
    return waits


@cocotb.test()
@watchdog(600_000)
async def memory_access_while_generators_read(tb):
    """Two memory-mode channels and a memory-code job run while APB writes and reads 64 free words."""
    waits = await memory_traffic(tb, [(4, 0), (16, 1)], loads=64, dump_ms=1)
    top_memcode.check_waits(waits)


@cocotb.test()
@watchdog(900_000)
async def all_channels_in_memory_mode(tb):
    """All 24 channels in memory mode started on one tick beside a memory-code job and 128 APB loads;
    MEM_WAIT at the end is within every bound of the code memory access table."""
    waits = await memory_traffic(tb, [(c, c % 2) for c in range(24)], loads=128, dump_ms=4)
    top_memcode.check_waits(waits)
    assert waits[1] > 0, "MEM_WAIT shows no lane channel read with 24 channels running"


@cocotb.test()
@watchdog(600_000)
async def memory_starts_missed_while_seeking(tb):
    """18 memory-code channels with memory overlays started one after another for one tick 800 ticks
    ahead, more than their seeks serve in time: a channel whose start tick passes while it still seeks ends
    IDLE with MISSED. The others run, the missed ones are started again with time for the seek, and every
    channel's dumps equal the model."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 61)
    codes = top_memcode.CodeSet(base=0x0040)
    channels = list(range(18))
    await top.lpa_write("OVERRIDE", sum(1 << c for c in channels))
    chosen = []
    for channel in channels:
        length = (97, 129, 161)[channel % 3]
        chosen.append(memory_channel(codes, channel, 0, length, 0.2 + 0.01 * (channel % 5), top.rates[0], rng,
                                     overlay_len=boc.E1C_OVERLAY, cn0=58.0))
    await top_memcode.load_memory(top.env, codes.image)
    samples = 14_000
    await top.play([signal for _, signal in chosen], [], samples, rng)

    async def start_at(watched, signal, local_tick):
        watched.config.start_period = start_period(watched, signal, top, local_tick)
        await start_on(top, watched, signal, local_tick)

    target = diff(top.now_tick(), top.t0) + 800
    for watched, signal in chosen:
        await start_at(watched, signal, target)
        # the OVERRIDE write and the start each bump the generation
        watched.gen = 2
    await top.wait_tick(top.t0 + target + 300)
    missed = []
    for watched, signal in chosen:
        status = await top.trk_read(PAGE * watched.channel + TRK_REG["STATUS"])
        if status & 3 == 0:
            assert status >> 9 & 1, f"channel {watched.channel} idle without MISSED, STATUS {status:#x}"
            missed.append((watched, signal))
        else:
            assert status & 3 == 3, f"channel {watched.channel} STATUS {status:#x} after its start tick"
    top.env.log.info("%d of %d channels missed their start", len(missed), len(chosen))
    assert missed, "every seek finished in time, so no start was missed"

    restart = diff(top.now_tick(), top.t0) + 1500
    for watched, signal in missed:
        await start_at(watched, signal, restart)
        watched.gen = 3
    await top.follow(channels, top.t0 + samples - 1500, loops=False)

    check_chosen_dumps(top, chosen)

def refusal_cases():
    """(name, generator fields, CODE_FREQ) at each channel limit and one step past it."""
    length = 1023
    mem = boc.memory_fields(length, 0x100, boc_k=0)
    ovl = boc.memory_fields(length, 0x100, 0x400, 2048, boc_k=0)
    last = boc.MEM_WORDS - 1
    freq = 1 << 29
    limit = boc.CHANNEL_BOC_RATE_MAX
    return [
        ("MEM_RANGE at word 8191", dict(mem, g1_taps=last - (length - 1) // 32), freq),
        ("MEM_RANGE past word 8191", dict(mem, g1_taps=last + 1 - (length - 1) // 32), freq),
        ("MEM_OVL 2048 bits at word 8191", dict(ovl, g2_taps=last - 2047 // 32), freq),
        ("MEM_OVL 2048 bits past word 8191", dict(ovl, g2_taps=last + 1 - 2047 // 32), freq),
        ("MEM_OVL length 0", dict(ovl, g1_reset=0), freq),
        ("MEM_OVL length 2049", dict(ovl, g1_reset=2049), freq),
        ("MEM_OVL outside mode 3", dict(gen_mode=1, g1_len=10, g1_taps=0x204, g1_init=0x3FF, gen_len=1022,
                                        ovl_en=1, ovl_mem=1, g1_reset=4), freq),
        ("BOC(1,1) with code Doppler", dict(mem, boc_k=2), (1 << 30) + 5),
        ("BOC_RATE K=2 at the limit", dict(mem, boc_k=2), limit // 2),
        ("BOC_RATE K=2 past the limit", dict(mem, boc_k=2), limit // 2 + 1),
        ("BOC_RATE K=15 at the limit", dict(mem, boc_k=15), limit // 15),
        ("BOC_RATE K=15 past the limit", dict(mem, boc_k=15), limit // 15 + 1),
    ]


@cocotb.test()
@watchdog(200_000)
async def channel_start_refusals(tb):
    """Channel starts at each MEM_RANGE, MEM_OVL and BOC_RATE limit and one step past it: a refused start
    sets REFUSED and its REFUSE reason and leaves the channel IDLE; an accepted one leaves IDLE and is
    stopped again."""
    env = TopEnv(tb)
    await env.start()
    failures = []
    refusals = 0
    for k, (name, fields, code_freq) in enumerate(refusal_cases()):
        channel = k % 24
        base = TRK + PAGE * channel
        config = trk.ChannelConfig(fields=fields, epoch_steps=0)
        for register, value in config.register_writes(0):
            await env.apb.write(base + TRK_PAGE_OFFSETS[register], value)
        await env.apb.write(base + TRK_REG["CODE_FREQ"], code_freq)
        expected = trk.refusal(config, code_freq)
        count_before = (await env.apb.read(base + REFUSE)) >> 8 & 0xFF
        await env.apb.write(TRK + TRK_CMD_TICK_LO, 0xFFFF_0000)
        await env.apb.write(TRK + TRK_CMD_TICK_HI, 0)
        await env.apb.write(TRK + TRK_CMD, channel | 1 << 8)
        await env.cycles(8)
        status = await env.apb.read(base + TRK_REG["STATUS"])
        refuse = await env.apb.read(base + REFUSE)
        state = status & 3
        if expected:
            refusals += 1
            if not status & STATUS_REFUSED or refuse & 0xF != expected or state != 0:
                failures.append(f"{name}: STATUS {status:#x}, REFUSE {refuse:#x}, model reason {expected}")
            elif (refuse >> 8 & 0xFF) != count_before + 1:
                failures.append(f"{name}: refusal count {refuse >> 8 & 0xFF} after {count_before}")
            await env.apb.write(base + TRK_REG["STATUS"], STATUS_REFUSED)
        else:
            if status & STATUS_REFUSED or state == 0:
                failures.append(f"{name}: STATUS {status:#x}, REFUSE {refuse:#x}, the model starts it")
            await env.apb.write(TRK + TRK_CMD, channel | 2 << 8)
            await env.cycles(40)
    assert refusals == 7
    assert not failures, "; ".join(failures)

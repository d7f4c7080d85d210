"""Tracking through mgn_top: closed loops bit-exact to the model, epochs on both streams, override and
release, and pull-in and lock on generated signals."""
import os

import cocotb
import numpy as np

from mgn_model import lpa, trk, trkloop, trksig
from top_trk import (PAGE, TRK_LATCH_CARR, TRK_LATCH_CHIP, TRK_LATCH_CODE, TRK_LATCH_CYCLES, TRK_LATCH_VALID,
                     TRK_REG, TRK_RUNNING, RATE_HZ, TrackingTop, Watched, first_sample_tick,
                     short_signal_and_start)


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def loop_coefficients(rate, steps, length=127, pll_bn_t=0.02, fll_bn_t=0.01, dll_bn_t=0.002):
    """Loop coefficients for dumps of one code period, bandwidths given as B × T."""
    rate_hz = RATE_HZ[rate]
    dump_s = length / steps / rate_hz
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(rate_hz, dump_s, pll_bn=pll_bn_t / dump_s,
                                                     fll_bn=fll_bn_t / dump_s)
    dk1, dk2, dg = trkloop.code_coefficients(rate_hz, dump_s, dll_bn=dll_bn_t / dump_s)
    return lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)


def make_channel(top, rng, channel, stream, steps, cn0=62.0):
    """A test-code signal for a channel; the start is set once the first sample's tick is known."""
    fields, signal, _ = short_signal_and_start(rng, top.rates[stream], 0, steps, cn0=cn0)
    config = trk.ChannelConfig(fields=fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
    watched = Watched(channel=channel, stream=stream, config=config, start=None)
    return watched, signal


async def start_on(top, watched, signal, local_tick, freq_error=0.0):
    """Start the channel on its signal at the first sample at or after a tick counted from the play."""
    rate = top.rates[watched.stream]
    absolute = first_sample_tick(top.t0 + local_tick, rate)
    rate_hz = RATE_HZ[rate]
    start = trk.start_for(signal, absolute - top.t0, rate_hz)
    start.carr_freq = trk.hz_to_word(signal.doppler_at(absolute - top.t0) + freq_error, rate_hz) & 0xFFFFFFFF
    start.tick = absolute
    watched.start = start
    await top.start_channel(watched)


@cocotb.test()
async def closed_loops_bit_exact(tb):
    """Four channels on both streams at 20.46 Msps pull in from a carrier error with the loops closed;
    every dump and every loop word equals the model chain, and every channel ends in phase lock."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 1)
    samples = 45_000
    plans = ((2, 0, 0.25, 150.0), (9, 0, 0.3, -120.0), (13, 1, 0.28, 100.0), (21, 1, 0.35, -80.0))
    signals = {0: [], 1: []}
    chosen = []
    assist = lpa.LoopAssist()
    for channel, stream, steps, error in plans:
        watched, signal = make_channel(top, rng, channel, stream, steps)
        coefficients = loop_coefficients(top.rates[stream], steps)
        assist.coefficients[channel] = coefficients
        await top.set_coefficients(channel, coefficients)
        chosen.append((watched, signal, error))
        signals[stream].append(signal)
    await top.play(signals[0], signals[1], samples, rng)
    for watched, signal, error in chosen:
        await start_on(top, watched, signal, 3_000, freq_error=error)
    truth = {w.channel: signal.doppler for w, signal, _ in chosen}
    watched = [w for w, _, _ in chosen]
    await top.follow([w.channel for w in watched], top.t0 + samples - 2000)

    problems = []
    for w in watched:
        expected = top.model_run(w).dumps
        problems += top.compare_dumps(w, expected)
        found, _ = top.check_loop_words(w, expected, assist)
        problems += found
        assert len(w.dumps) >= 20, f"channel {w.channel}: only {len(w.dumps)} dumps read"
    for text in problems[:12]:
        top.env.log.error(text)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
    top.env.log.info(f"{sum(len(w.dumps) for w in watched)} dumps and {sum(len(w.words) - 1 for w in watched)} "
                     "loop words equal the model")
    for w in watched:
        status = await top.lpa_read(0x280 + 4 * w.channel)
        assert status & 1, f"channel {w.channel} not in phase lock (CH_STATUS {status:#x})"
        rate_hz = RATE_HZ[top.rates[w.stream]]
        hz = np.mean([trk.signed32(c) * rate_hz / 2**32 for _, c, _ in w.words[-16:]])
        assert abs(hz - truth[w.channel]) < 150.0, f"channel {w.channel} carrier {hz:.0f} Hz, signal {truth[w.channel]:.0f} Hz"
        overruns = (await top.trk_read(PAGE * w.channel + TRK_REG["STATUS"])) >> 16
        assert overruns == 0, f"channel {w.channel}: {overruns} dumps overwritten before the bench read them"


async def firmware_words(top, watched, carr, code):
    """Firmware writes both frequency words; the tick each one takes effect from is read back."""
    base = PAGE * watched.channel
    await top.trk_write(base + TRK_REG["CARR_FREQ"], carr)
    await top.env.cycles(20)
    tick, _, _ = await top.read_words(watched.channel, watched.stream)
    previous = watched.words[-1]
    watched.words.append((tick, carr, previous[2]))
    await top.trk_write(base + TRK_REG["CODE_FREQ"], code)
    await top.env.cycles(20)
    tick, _, _ = await top.read_words(watched.channel, watched.stream)
    watched.words.append((tick, carr, code))
    return watched.words[-2:]


@cocotb.test()
async def epochs_on_both_streams(tb):
    """Measurement epochs from the time base with channels on stream A at 20.46 Msps and on stream B at
    a decimated rate: every latch refers to the same tick, 9 modulo 10, and equals the integral of the
    words in force, through firmware frequency changes at random samples."""
    top = TrackingTop(tb)
    rate_b = (trksig.RATE_4M, trksig.RATE_2M)[seed() % 2]
    await top.start(rate_b=rate_b)
    rng = np.random.default_rng(seed() * 7 + 2)
    samples = 24_000
    plans = ((1, 0, 0.4), (6, 0, 0.7), (17, 1, 0.3), (22, 1, 0.6))
    chosen = []
    signals = {0: [], 1: []}
    # the loops stay out, so only firmware moves the words
    await top.lpa_write("OVERRIDE", sum(1 << channel for channel, _, _ in plans))
    for channel, stream, steps in plans:
        watched, signal = make_channel(top, rng, channel, stream, steps)
        chosen.append((watched, signal))
        signals[stream].append(signal)
    await top.play(signals[0], signals[1], samples, rng)
    for watched, signal in chosen:
        await start_on(top, watched, signal, 1_500)
        watched.gen = 1
    period = 40
    await top.lpa_write("EPOCH_PERIOD", period)
    await top.lpa_write("EPOCH_START_LO", top.t0 + 2_003)
    await top.lpa_write("EPOCH_START_HI", 0)
    await top.lpa_write("EPOCH_CTRL", 1)

    await top.wait_tick(top.t0 + 1_800)
    running = await top.trk_read(TRK_RUNNING)
    assert all(running >> w.channel & 1 for w, _ in chosen), f"RUNNING {running:#x}"
    seen = {}
    count = await top.lpa_read("EPOCH_COUNT")
    while top.now_tick() < top.t0 + samples - 1500:
        if rng.random() < 0.3:
            watched, _ = chosen[int(rng.integers(0, len(chosen)))]
            carr = int(rng.integers(-2**31, 2**31)) >> 8 & 0xFFFFFFFF
            code = int(rng.uniform(0.1, 0.9) * 2**32)
            await top.env.cycles(int(rng.integers(1, 40)))
            await firmware_words(top, watched, carr, code)
        now = await top.lpa_read("EPOCH_COUNT")
        if now != count:
            last = await top.lpa_read("EPOCH_LAST_LO") | (await top.lpa_read("EPOCH_LAST_HI")) << 32
            latches = {}
            for watched, _ in chosen:
                c = watched.channel
                chip = await top.trk_read(TRK_LATCH_CHIP + 4 * c)
                latches[c] = trk.Latch(index=chip & 0xFFFFF, slot=chip >> 20 & 1, period=chip >> 24 & 0x1F,
                                       code=await top.trk_read(TRK_LATCH_CODE + 4 * c),
                                       cycles=await top.trk_read(TRK_LATCH_CYCLES + 4 * c),
                                       carr=await top.trk_read(TRK_LATCH_CARR + 4 * c))
            assert await top.lpa_read("EPOCH_COUNT") == now, "the next epoch came before the latches were read"
            assert now == count + 1, f"EPOCH_COUNT moved from {count} to {now} between polls"
            seen[last] = latches
            count = now
        await top.env.cycles(30)

    ticks = sorted(seen)
    assert len(ticks) >= 20, f"only {len(ticks)} epochs completed"
    first = lpa.first_epoch(top.t0 + 2_003)
    assert ticks == [first + 10 * period * k for k in range(len(ticks))][:len(ticks)] or \
        all(t % 10 == 9 and (t - first) % (10 * period) == 0 for t in ticks), f"epoch ticks {ticks[:4]}"
    problems = []
    for watched, _ in chosen:
        model = top.model_run(watched, epoch_ticks=ticks).latches
        for tick in ticks:
            if model.get(tick) != seen[tick][watched.channel]:
                problems.append(f"channel {watched.channel} (stream {watched.stream}) tick {tick}: design "
                                f"{seen[tick][watched.channel]}, model {model.get(tick)}")
    for text in problems[:12]:
        top.env.log.error(text)
    assert not problems, f"{len(problems)} latch mismatches, first: {problems[0]}"
    changes = sum(len(w.words) - 1 for w, _ in chosen)
    top.env.log.info(f"{len(ticks)} epochs of 4 channels on two streams equal the integral, {changes} word changes")


@cocotb.test()
async def override_and_release(tb):
    """A locked channel is taken over by firmware for 200 dumps while its word is moved, then released:
    the dumps of the old generation are dropped as stale, the filters do not integrate under override,
    and the first update after the release starts from the firmware's word (no step)."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 3)
    samples = 72_000
    steps = 0.5
    watched, signal = make_channel(top, rng, 5, 0, steps)
    coefficients = loop_coefficients(trksig.RATE_20M, steps)
    await top.set_coefficients(5, coefficients)
    await top.play([signal], [], samples, rng)
    await start_on(top, watched, signal, 1_000, freq_error=60.0)
    rate_hz = RATE_HZ[trksig.RATE_20M]

    async def follow_dumps(count, loops):
        target = len(watched.dumps) + count
        limit = top.now_tick() + (count + 5) * 300
        while len(watched.dumps) < target:
            assert top.now_tick() < limit, f"{len(watched.dumps)} of {target} dumps"
            await top.follow([5], top.now_tick() + 100, loops=loops)

    await follow_dumps(40, True)
    assert (await top.lpa_read(0x280 + 4 * 5)) & 1, "channel not in phase lock before the override"
    stale_before = await top.lpa_read("STALE_COUNT")

    # take the channel over halfway through a dump, once the last update has been read
    await follow_dumps(1, True)
    await top.follow([5], watched.dumps[-1].tick + 150)
    override_tick = top.now_tick()
    await top.lpa_write("OVERRIDE", 1 << 5)
    override_at = len(watched.dumps)
    await follow_dumps(100, False)
    carr = (watched.words[-1][1] + trk.hz_to_word(40.0, rate_hz)) & 0xFFFFFFFF
    manual = set(await firmware_words(top, watched, carr, watched.words[-1][2]))
    await follow_dumps(100, False)
    stale_mid = await top.lpa_read("STALE_COUNT")
    assert await top.trk_read(PAGE * 5 + TRK_REG["CARR_FREQ"]) == carr, "a loop update reached an overridden channel"
    release_tick = top.now_tick()
    await top.lpa_write("OVERRIDE", 0)
    release_at = len(watched.dumps)
    await follow_dumps(30, True)
    stale_after = await top.lpa_read("STALE_COUNT")
    assert stale_mid - stale_before <= 1 and stale_after - stale_mid <= 1, \
        f"STALE_COUNT {stale_before}, {stale_mid}, {stale_after}"

    # generations: one bump at the override and one at the release
    gens = [d.gen for d in watched.dumps]
    assert gens[0] == 1 and gens[-1] == 3 and all(b - a in (0, 1) for a, b in zip(gens, gens[1:])), gens
    schedule = [(0, 1)]
    for k in range(1, len(watched.dumps)):
        if gens[k] != gens[k - 1]:
            schedule.append((watched.dumps[k - 1].tick + 1, gens[k]))
    assert watched.dumps[release_at].seq - watched.dumps[override_at - 1].seq >= 200, "fewer than 200 dumps under override"
    for first, last in ((0, override_at), (release_at, len(watched.dumps))):
        seqs = [d.seq for d in watched.dumps[first:last]]
        assert seqs == list(range(seqs[0], seqs[0] + len(seqs))), f"the bench missed a dump: {seqs}"
    expected = top.model_run(watched, gens=schedule).dumps
    problems = top.compare_dumps(watched, expected)

    # the loop assist on the design's dumps, with the generation each dump met in the queue
    assist = lpa.LoopAssist()
    assist.coefficients[5] = coefficients
    updates = []
    for k, dump in enumerate(watched.dumps):
        e = expected[k]
        assist.override = (1 << 5) if dump.gen == 2 else 0
        queue_gen = 1 if dump.tick < override_tick else 2 if dump.tick < release_tick else 3
        bus = trkloop.BusDump(ch=5, gen=dump.gen, ms=dump.ms, flags=dump.flags, e_i=dump.sums[2],
                              e_q=dump.sums[3], p_i=dump.sums[4], p_q=dump.sums[5], l_i=dump.sums[6],
                              l_q=dump.sums[7], carr_freq=e.carr_freq, code_freq=e.code_freq)
        out = assist.handle(bus, queue_gen)
        if out.update is not None:
            updates.append((k, out))
    loop_words = [(c, k) for t, c, k in watched.words[1:] if (t, c, k) not in manual]
    model_words = [out.update for _, out in updates]
    if loop_words != model_words[:len(loop_words)]:
        problems.append(f"loop words differ from the model: first design {loop_words[:2]}, model {model_words[:2]}")
    for text in problems[:12]:
        top.env.log.error(text)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
    assert not any(override_at < k < release_at for k, _ in updates[:-1] if gens[k] == 2), \
        "the model sent an update under override"
    first_after = next(out for k, out in updates if k >= release_at)
    step = abs(trk.signed32(first_after.update[0] - carr)) * rate_hz / 2**32
    bound = (abs(first_after.e_p) * (abs(coefficients.ck1) + abs(coefficients.ck2))
             + abs(first_after.e_f * coefficients.ckf)) * 2**coefficients.cg / 2**24 * rate_hz / 2**32 + 1
    assert step <= bound, f"release stepped the carrier by {step:.1f} Hz, one dump's terms allow {bound:.1f} Hz"
    top.env.log.info(f"release step {step:.1f} Hz within one dump's terms ({bound:.1f} Hz), "
                     f"{len(watched.dumps)} dumps equal the model")


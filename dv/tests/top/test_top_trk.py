"""Tracking through mgn_top: closed loops bit-exact to the model, epochs on both streams, override and
release, and pull-in and lock on generated signals."""
import os

import cocotb
import numpy as np

import top_jobs
from mgn_watchdog import watchdog
from mgn_model import cgen as model_cgen
from mgn_model import codes
from mgn_model import firmware as model_fw
from mgn_model import lpa, trk, trkloop, trksig
from top_trk import (LPA_CH_STATUS, dump_from_page, LPA_IRQ_DROP, LPA_IRQ_HO_DONE, LPA_IRQ_HO_ERR, TRK_IRQ_REFUSED, PAGE,
                     TRK_PAGE_OFFSETS, TRK_LATCH_CARR, TRK_LATCH_CHIP, TRK_LATCH_CODE, TRK_LATCH_CYCLES, TRK_LATCH_VALID,
                     TRK_REG, TRK_RUNNING, RATE_HZ, TrackingTop, Watched, first_sample_tick, job_fields,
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
@watchdog(500_000)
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

    top.check_closed_loops(watched, assist)
    for w in watched:
        status = await top.lpa_read(0x280 + 4 * w.channel)
        assert status & 1, f"channel {w.channel} not in phase lock (CH_STATUS {status:#x})"
        rate_hz = RATE_HZ[top.rates[w.stream]]
        hz = np.mean([trk.signed32(c) * rate_hz / 2**32 for _, c, _ in w.words[-16:]])
        assert abs(hz - truth[w.channel]) < 150.0, f"channel {w.channel} carrier {hz:.0f} Hz, signal {truth[w.channel]:.0f} Hz"
        overruns = (await top.trk_read(PAGE * w.channel + TRK_REG["STATUS"])) >> 16
        assert overruns == 0, f"channel {w.channel}: {overruns} dumps overwritten before the bench read them"


async def start_epochs(top, period, start_tick):
    await top.lpa_write("EPOCH_PERIOD", period)
    await top.lpa_write("EPOCH_START_LO", start_tick)
    await top.lpa_write("EPOCH_START_HI", 0)
    await top.lpa_write("EPOCH_CTRL", 1)


async def follow_dumps(top, watched, count, loops):
    """Follow one channel until the bench has read count more of its dumps."""
    target = len(watched.dumps) + count
    limit = top.now_tick() + (count + 5) * 300
    while len(watched.dumps) < target:
        assert top.now_tick() < limit, f"{len(watched.dumps)} of {target} dumps"
        await top.follow([watched.channel], top.now_tick() + 100, loops=loops)


def set_sign_changes(signal, start_local, changes, chips=127):
    """Data on the signal's first component whose sign changes at the starts of the given code periods,
    counted from the first whole period after start_local."""
    first_period = int(np.floor(signal.code_chips([start_local])[0] / chips)) + 1
    data = np.zeros(first_period + 200, dtype=np.int64)
    bit = 0
    for period in range(first_period, len(data)):
        if period - first_period in changes:
            bit ^= 1
        data[period] = bit
    signal.components[0].data = data
    signal.components[0].data_chips = chips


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
@watchdog(300_000)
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
    await start_epochs(top, period, top.t0 + 2_003)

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
                latches[watched.channel] = await read_latch(top, watched.channel)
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
    top.check_problems(problems, "latch mismatches")
    changes = sum(len(w.words) - 1 for w, _ in chosen)
    top.env.log.info(f"{len(ticks)} epochs of 4 channels on two streams equal the integral, {changes} word changes")


@cocotb.test()
@watchdog(800_000)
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

    await follow_dumps(top, watched, 40, True)
    assert (await top.lpa_read(0x280 + 4 * 5)) & 1, "channel not in phase lock before the override"
    stale_before = await top.lpa_read("STALE_COUNT")

    # take the channel over halfway through a dump, once the last update has been read
    await follow_dumps(top, watched, 1, True)
    await top.follow([5], watched.dumps[-1].tick + 150)
    override_tick = top.now_tick()
    await top.lpa_write("OVERRIDE", 1 << 5)
    override_at = len(watched.dumps)
    await follow_dumps(top, watched, 100, False)
    carr = (watched.words[-1][1] + trk.hz_to_word(40.0, rate_hz)) & 0xFFFFFFFF
    manual = set(await firmware_words(top, watched, carr, watched.words[-1][2]))
    await follow_dumps(top, watched, 100, False)
    stale_mid = await top.lpa_read("STALE_COUNT")
    assert await top.trk_read(PAGE * 5 + TRK_REG["CARR_FREQ"]) == carr, "a loop update reached an overridden channel"
    release_tick = top.now_tick()
    await top.lpa_write("OVERRIDE", 0)
    release_at = len(watched.dumps)
    await follow_dumps(top, watched, 30, True)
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
        if k and dump.gen != watched.dumps[k - 1].gen:
            assist.bump_override(5, watched.dumps[k - 1].gen)
        assist.override = (1 << 5) if dump.gen == 2 else 0
        queue_gen = 1 if dump.tick < override_tick else 2 if dump.tick < release_tick else 3
        bus = trkloop.BusDump.from_sums(5, dump, e.carr_freq, e.code_freq)
        out = assist.handle(bus, queue_gen)
        if out.update is not None:
            updates.append((k, out))
    loop_words = [(c, k) for t, c, k in watched.words[1:] if (t, c, k) not in manual]
    model_words = [out.update for _, out in updates]
    if loop_words != model_words[:len(loop_words)]:
        problems.append(f"loop words differ from the model: first design {loop_words[:2]}, model {model_words[:2]}")
    top.check_problems(problems)
    assert not any(override_at < k < release_at for k, _ in updates[:-1] if gens[k] == 2), \
        "the model sent an update under override"
    first_after = next(out for k, out in updates if k >= release_at)
    step = abs(trk.signed32(first_after.update[0] - carr)) * rate_hz / 2**32
    bound = (abs(first_after.e_p) * (abs(coefficients.ck1) + abs(coefficients.ck2))
             + abs(first_after.e_f * coefficients.ckf)) * 2**coefficients.cg / 2**24 * rate_hz / 2**32 + 1
    assert step <= bound, f"release stepped the carrier by {step:.1f} Hz, one dump's terms allow {bound:.1f} Hz"
    top.env.log.info(f"release step {step:.1f} Hz within one dump's terms ({bound:.1f} Hz), "
                     f"{len(watched.dumps)} dumps equal the model")



@cocotb.test()
@watchdog(600_000)
async def handoff_from_outer_bin(tb):
    """A PCND job finds a signal in rotation bin -7; the hand-off starts a channel on it while the dumps
    of the signal that channel tracked before wait in the queue behind twelve other channels.

    The loaded words equal the model of the hand-off arithmetic, the start follows the command within
    one code period, the loaded code phase is the reported one carried forward at the peak's code rate
    to within half a sample, the queued dumps are dropped as stale, and the new run is bit-exact."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 4)
    samples = 60_000
    rate_hz = trksig.TICK_HZ
    # a carrier rate word of exactly -2^16, so its products with the sample counts are whole
    # multiples of 2^16 and the rounding of negative products shows in the loaded carrier word
    drift = -65536 * rate_hz**2 / 2**48
    job = top_jobs.short_job_model(code=127, log2n=8, passes=8, detector=model_fw.DET_PCND, nrot=16,
                                   rot_first=-8, tag=0x51, thresh_db=6.0, carrier_rate=drift,
                                   rate=trksig.RATE_20M)
    bin_hz = job.rate_hz / job.spp_exact()
    fields = model_cgen.test127_fields()
    code = model_cgen.Generator(fields).chips(0, 127)
    target = trksig.short_code(code, chip_rate=codes.CA_CHIP_RATE, cn0_dbhz=54.0, doppler=-7 * bin_hz * 0.998,
                               drift=drift, code_phase=rng.uniform(0, 127), carrier_phase=rng.random())
    # the channels first track a 255-chip code, which the 127-chip job does not see
    other_fields = model_cgen.test255_fields()
    other_code = model_cgen.Generator(other_fields).chips(0, 255)
    other = trksig.short_code(other_code, chip_rate=codes.CA_CHIP_RATE, cn0_dbhz=54.0, doppler=1500.0,
                              code_phase=rng.uniform(0, 255), carrier_phase=rng.random())
    crowd = list(range(12)) + [20]
    watched = {}
    for channel in crowd:
        config = trk.ChannelConfig(fields=other_fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
        watched[channel] = Watched(channel=channel, stream=0, config=config, start=None)
    await top.play([target, other], [], samples, rng)
    for channel in crowd:
        await start_on(top, watched[channel], other, 1_500)

    # the job replays the captured samples from the start of the play
    job.start_tick = top.t0 + 200
    desc = job.descriptor()
    result = await top.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await top.fw.wait_reports(1, timeout_cycles=400_000, poll_cycles=1000)
    await top.fw.consume(1)
    assert report.status == 0 and report.peaks_valid > 0, f"job status {report.status}, {report.peaks_valid} peaks"
    peak = report.peaks[0]
    assert peak.bin == 1, f"strongest peak in bin {peak.bin}, the signal sits in bin 1 (rotation -7)"

    # hand off channel 20 right after one of its dumps closed, so that dump waits behind the others
    target_config = trk.ChannelConfig(fields=fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
    while not (await top.trk_read(0xC24)) >> 20 & 1:
        await top.env.cycles(20)
    stale_before = await top.lpa_read("STALE_COUNT")
    await top.command(20, 2, trk.Start(tick=0, chip=0, code_phase=0, carr_phase=0, carr_freq=0, code_freq=0))
    for name, value in target_config.register_writes(0):
        await top.trk_write(PAGE * 20 + TRK_PAGE_OFFSETS[name], value)
    await top.lpa_write("HO_SEQ", report.seq)
    command_tick = top.now_tick()
    status = await top.handoff(20)
    assert status >> 4 & 7 == lpa.TAKEN, f"hand-off result {status >> 4 & 7}"

    carr_rate = model_fw.unpack(desc, "carr_rate")
    assert carr_rate == 2**32 - 65536, f"CARR_RATE {carr_rate:#x}"
    got = await top.check_handoff(desc, report, peak)
    margin = await top.lpa_reset_value("HO_MARGIN")
    assert got["tick"] % 10 == 9 and got["tick"] >= command_tick + margin
    assert got["tick"] - command_tick < 127 / codes.CA_CHIP_RATE * rate_hz, \
        f"start {got['tick'] - command_tick} ticks after the command, more than one code period"

    # the reported phase carried forward at the peak's code rate, against what was loaded
    local = got["tick"] - top.t0
    ref_local = report.ref_tick - top.t0
    points = 1 << job.log2n
    reported = -(peak.point + 0.5) * 127 / points
    true_rate = np.mean([target.chip_rate_at(t) for t in np.linspace(ref_local, local, 9)])
    carried = reported + true_rate * (local - ref_local) / rate_hz
    loaded = got["chip"] + got["code_phase"] / 2**32
    error = (loaded - carried + 63.5) % 127 - 63.5
    half_sample = 0.5 * codes.CA_CHIP_RATE / rate_hz
    assert abs(error) < half_sample, f"loaded phase {error:+.4f} chips off the reported one, limit {half_sample}"
    true_error = (loaded - target.code_chips([local])[0] + 63.5) % 127 - 63.5
    assert abs(true_error) < 0.5 * 127 / points + 0.05, f"loaded phase {true_error:+.3f} chips off the signal"
    top.env.log.info(f"hand-off: start {got['tick'] - command_tick} ticks after the command, phase "
                     f"{error:+.5f} chips from the reported one, {true_error:+.3f} chips from the signal")

    # the new run on the loaded words, with the old dumps dropped as stale
    new = Watched(channel=20, stream=0, config=target_config,
                  start=trk.Start(tick=got["tick"], chip=got["chip"], code_phase=got["code_phase"], carr_phase=0,
                                  carr_freq=got["carr_freq"], code_freq=got["code_freq"]), gen=3)
    new.words = [(new.start.tick, new.start.carr_freq, new.start.code_freq)]
    top.watched[20] = new
    top.waiting.clear()
    await top.follow([20], got["tick"] + 10 * 2540, loops=False)
    assert await top.lpa_read("STALE_COUNT") > stale_before, "no queued dump of the old signal was dropped"
    assert await top.trk_read(PAGE * 20 + TRK_REG["CARR_FREQ"]) == got["carr_freq"], \
        "a loop word other than the hand-off's reached the channel"
    # the old run's last dump may still sit in the page; the new run's dumps follow it
    new.dumps = [d for d in new.dumps if d.tick >= new.start.tick]
    # start 1, stop 2, the hand-off's start 3
    assert new.dumps and new.dumps[0].gen == 3, \
        f"first dump of the new run has generation {new.dumps[0].gen if new.dumps else None}, expected 3"
    first_seq = new.dumps[0].seq
    expected = top.model_run(new).dumps
    problems = top.compare_dumps(new, expected, first_seq=first_seq)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
    assert len(new.dumps) >= 6
    # the grid leaves up to half a point (a quarter chip) of code error, so compare on average
    prompt = np.mean([np.hypot(d.sums[4], d.sums[5]) for d in new.dumps])
    outer = np.mean([max(np.hypot(d.sums[0], d.sums[1]), np.hypot(d.sums[8], d.sums[9])) for d in new.dumps])
    assert prompt > 2 * outer, f"prompt {prompt:.0f} does not stand above the very early and very late taps ({outer:.0f})"


def loop_assist(channel, coefficients):
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2, bs_min=2))
    assist.coefficients[channel] = coefficients
    return assist


@cocotb.test()
@watchdog(400_000)
async def lock_loss_and_bit_sync(tb):
    """Two channels with closed loops. One loses phase and C/N0 lock when its signal is cut. The other
    carries data whose sign changes fall on chosen epochs, so that the bit-sync histogram reaches a tie
    (two of four changes on one epoch) before it decides on the next change there."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 5)
    samples = 36_000
    steps = 0.45
    period_ticks = 127 / steps
    # C/N0 windows of four dumps and a bit-sync count of two
    await top.lpa_write("LOCK_CFG", 3 | 2 << 8 | 2 << 16)
    await top.lpa_write("IRQ_ENABLE", 0x1FF)
    coefficients = loop_coefficients(trksig.RATE_20M, steps)
    start_local = 1_000

    cut, cut_signal = make_channel(top, rng, 8, 0, steps)
    cut_signal.cut_tick = 20_000
    sync, sync_signal = make_channel(top, rng, 3, 0, steps)
    # sign changes at the starts of dumps 25, 31, 37, 45 and 65, which the channel numbers 26, 32, 38, 46
    # and 66 (the first dump begins on epoch 1), so epochs 6, 12, 18, 6 and 6 modulo 20
    set_sign_changes(sync_signal, start_local, (25, 31, 37, 45, 65))
    for channel in (3, 8):
        await top.set_coefficients(channel, coefficients)
    await top.play([cut_signal, sync_signal], [], samples, rng)
    await start_on(top, cut, cut_signal, start_local, freq_error=50.0)
    await start_on(top, sync, sync_signal, start_local)

    decided_at = None
    while top.now_tick() < top.t0 + samples - 1500:
        await top.follow([3, 8], top.now_tick() + 150)
        if decided_at is None and (await top.lpa_read(0x280 + 4 * 3)) >> 2 & 1:
            decided_at = sync.dumps[-1].seq if sync.dumps else None

    # the model's decision, fed the design's dumps in order
    assist = loop_assist(3, coefficients)
    decision = None
    for k, dump in enumerate(sync.dumps):
        bus = trkloop.BusDump.from_sums(3, dump)
        out = assist.handle(bus, dump.gen)
        if out.bitsync is not None and decision is None:
            decision = (k, out.bitsync)
    assert decision is not None and decision[1] == 6, f"model decision {decision}"
    assert decision[0] == 65, f"the model decides after dump {decision[0]}, the data gives the tie at 45 and the decision at 65"

    # both channels bit-exact through the loops; the bit-sync pulse lands within a dump of the decision
    problems = []
    for w in (cut, sync):
        assert len(w.dumps) >= 20, f"channel {w.channel}: only {len(w.dumps)} dumps read"
        channel = trk.Channel(w.config, w.start, freq_changes=w.words[1:])
        if w is sync:
            channel.bitsync = [(sync.dumps[decision[0]].tick + int(period_ticks / 2), decision[1])]
        expected = channel.run(top.outputs[0]).dumps
        problems += top.compare_dumps(w, expected)
        found, _ = top.check_loop_words(w, expected, loop_assist(w.channel, coefficients))
        problems += found
    top.check_problems(problems)
    status = await top.lpa_read(0x280 + 4 * 3)
    assert status >> 2 & 1 and status >> 4 & 0x1F == 6, f"CH_STATUS {status:#x}: no decision on epoch 6"
    assert decided_at is not None and decided_at >= sync.dumps[65].seq, \
        f"bit sync seen after dump {decided_at}, before the model's decision at dump {sync.dumps[65].seq}"
    assert decided_at <= sync.dumps[65].seq + 2, f"bit sync seen only after dump {decided_at}"
    trk_status = await top.trk_read(PAGE * 3 + TRK_REG["STATUS"])
    assert trk_status >> 2 & 1 and trk_status >> 3 & 0x1F == 6, f"tracking STATUS {trk_status:#x}"
    assert (await top.lpa_read("BITSYNC_EVT")) >> 3 & 1

    # loss of lock after the cut
    events = await top.lpa_read("IRQ_STATUS")
    assert (await top.lpa_read("LOCK_EVT")) >> 8 & 1, "channel 8 never gained phase lock"
    assert (await top.lpa_read("LOSS_EVT")) >> 8 & 1, "channel 8 kept phase lock after its signal was cut"
    assert (await top.lpa_read("CNLOSS_EVT")) >> 8 & 1, "channel 8 kept C/N0 lock after its signal was cut"
    assert events & 0xF == 0xF, f"IRQ_STATUS {events:#x}: lock, loss, C/N0 loss and bit sync expected"
    cut_status = await top.lpa_read(0x280 + 4 * 8)
    assert not cut_status & 3, f"channel 8 CH_STATUS {cut_status:#x} after the cut"


async def decimated_report(tb, seed_offset, samples, tag, doppler_bins):
    """A short PCND job on stream A at 2.046 Msps over a test-code target some bins off; returns the bench,
    the code's fields, the descriptor and the report."""
    top = TrackingTop(tb)
    rate = trksig.RATE_2M
    await top.start(rate_a=rate, rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + seed_offset)
    job = top_jobs.short_job_model(code=127, log2n=8, passes=2, detector=model_fw.DET_PCND, nrot=16,
                                   rot_first=-8, tag=tag, thresh_db=6.0, rate=rate)
    bin_hz = job.rate_hz / job.spp_exact()
    fields = model_cgen.test127_fields()
    code = model_cgen.Generator(fields).chips(0, 127)
    target = trksig.short_code(code, chip_rate=codes.CA_CHIP_RATE, cn0_dbhz=60.0, doppler=doppler_bins * bin_hz,
                               code_phase=rng.uniform(0, 127), carrier_phase=rng.random())
    await top.play([target], [], samples, rng)
    job.start_tick = top.capture_tick + 200
    desc = job.descriptor()
    result = await top.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await top.fw.wait_reports(1, timeout_cycles=200_000, poll_cycles=1000)
    await top.fw.consume(1)
    assert report.status == 0 and report.peaks_valid > 0, f"job status {report.status}, {report.peaks_valid} peaks"
    return top, fields, desc, report


@cocotb.test()
async def handoff_on_decimated_stream(tb):
    """A short PCND job on stream A at 2.046 Msps, then a hand-off of channel 0 on its peak after the bench
    writes the channel's page: the bound checkers stay quiet through the page writes and the start, the
    loaded words equal the model of the hand-off arithmetic, and the dumps of the new run are bit-exact."""
    top, fields, desc, report = await decimated_report(tb, seed_offset=11, samples=40_000, tag=0x52, doppler_bins=3)
    peak = report.peaks[0]

    # the page as acceptance case 6 writes it, then the hand-off
    config = trk.ChannelConfig(fields=fields, dump_ms=1, epoch_steps=0, spacing_el=128, spacing_v=256)
    for name, value in config.register_writes(0):
        await top.trk_write(TRK_PAGE_OFFSETS[name], value)
    await top.lpa_write("HO_SEQ", report.seq)
    status = await top.handoff(0)
    assert status >> 4 & 7 == lpa.TAKEN, f"hand-off result {status >> 4 & 7}"
    got = await top.check_handoff(desc, report, peak)

    # the new run, with the loops left out
    new = Watched(channel=0, stream=0, config=config,
                  start=trk.Start(tick=got["tick"], chip=got["chip"], code_phase=got["code_phase"], carr_phase=0,
                                  carr_freq=got["carr_freq"], code_freq=got["code_freq"]), gen=1)
    new.words = [(new.start.tick, new.start.carr_freq, new.start.code_freq)]
    top.watched[0] = new
    await top.follow([0], got["tick"] + 4 * 2540, loops=False)
    assert await top.trk_read(TRK_REG["CARR_FREQ"]) == got["carr_freq"], \
        "a loop word other than the hand-off's reached the channel"
    assert len(new.dumps) >= 2, f"{len(new.dumps)} dumps"
    problems = top.compare_dumps(new, top.model_run(new).dumps)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


async def read_latch(top, channel):
    """The four latch words in the order firmware reads them, LATCH_CARR last."""
    chip = await top.trk_read(TRK_LATCH_CHIP + 4 * channel)
    return trk.Latch(index=chip & 0xFFFFF, slot=chip >> 20 & 1, period=chip >> 24 & 0x1F,
                     code=await top.trk_read(TRK_LATCH_CODE + 4 * channel),
                     cycles=await top.trk_read(TRK_LATCH_CYCLES + 4 * channel),
                     carr=await top.trk_read(TRK_LATCH_CARR + 4 * channel))


async def next_epoch(top, count, limit_ticks):
    """Wait for EPOCH_COUNT to pass count; returns the new count and EPOCH_LAST."""
    deadline = top.now_tick() + limit_ticks
    while (now := await top.lpa_read("EPOCH_COUNT")) == count:
        assert top.now_tick() < deadline, f"no epoch after {count} within {limit_ticks} ticks"
        await top.env.cycles(60)
    assert now == count + 1, f"EPOCH_COUNT moved from {count} to {now}"
    last = await top.lpa_read("EPOCH_LAST_LO") | (await top.lpa_read("EPOCH_LAST_HI")) << 32
    return now, last


@cocotb.test()
@watchdog(300_000)
async def latches_stay_valid_until_read(tb):
    """Firmware reads the latches long after each epoch. A channel's LATCH_VALID bit stays set until its
    LATCH_CARR is read, is set again by the next latch, survives a stop, and is cleared at the end of the
    first epoch the channel does not latch; the words read equal the integral of the words in force."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_4M)
    rng = np.random.default_rng(seed() * 7 + 13)
    samples = 27_000
    plans = ((4, 0, 0.4), (11, 0, 0.6), (19, 1, 0.35))
    chosen = []
    signals = {0: [], 1: []}
    await top.lpa_write("OVERRIDE", sum(1 << channel for channel, _, _ in plans))
    for channel, stream, steps in plans:
        watched, signal = make_channel(top, rng, channel, stream, steps)
        chosen.append(watched)
        signals[stream].append(signal)
    await top.play(signals[0], signals[1], samples, rng)
    for watched, signal in zip(chosen, signals[0] + signals[1]):
        await start_on(top, watched, signal, 1_200)
    period = 300
    first = lpa.first_epoch(top.t0 + 2_000)
    await start_epochs(top, period, top.t0 + 2_000)
    mask = sum(1 << w.channel for w in chosen)
    seen = {}
    valid = {w.channel: False for w in chosen}
    running = {w.channel for w in chosen}
    count = await top.lpa_read("EPOCH_COUNT")
    problems = []
    for k in range(8):
        count, last = await next_epoch(top, count, 10 * period + 2_000)
        assert last == first + 10 * period * k, f"epoch {k} at tick {last}, expected {first + 10 * period * k}"
        # every running channel latched; the others lost their bit at the epoch's end
        for channel in valid:
            valid[channel] = channel in running

        # read a third of a period after the epoch; channel 19 only every other epoch, channel 11 not at epoch 4
        await top.wait_tick(last + 1_000)
        seen_valid = await top.trk_read(TRK_LATCH_VALID) & mask
        want = sum(1 << c for c, v in valid.items() if v)
        if seen_valid != want:
            problems.append(f"epoch {k}: LATCH_VALID {seen_valid:#x} a third of a period later, expected {want:#x}")
        for w in chosen:
            if w.channel not in running or (w.channel == 19 and k % 2) or (w.channel == 11 and k == 4):
                continue
            seen[(w.channel, last)] = await read_latch(top, w.channel)
            valid[w.channel] = False
        seen_valid = await top.trk_read(TRK_LATCH_VALID) & mask
        want = sum(1 << c for c, v in valid.items() if v)
        if seen_valid != want:
            problems.append(f"epoch {k}: LATCH_VALID {seen_valid:#x} after the LATCH_CARR reads, expected {want:#x}")

        # stop channel 11 before epoch 5 with its latch unread; the stop leaves the bit alone
        if k == 4:
            stop_tick = top.now_tick() + 200
            await top.command(11, 2, trk.Start(tick=stop_tick, chip=0, code_phase=0, carr_phase=0, carr_freq=0,
                                               code_freq=0))
            await top.wait_tick(stop_tick + 100)
            running.discard(11)
            if await top.trk_read(TRK_RUNNING) >> 11 & 1:
                problems.append("channel 11 still running after its stop tick")
            if not (await top.trk_read(TRK_LATCH_VALID)) >> 11 & 1:
                problems.append("the stop cleared LATCH_VALID of channel 11")

    # the latches against the model's integral of the words, for every epoch read
    for w in chosen:
        ticks = sorted(t for c, t in seen if c == w.channel)
        model = top.model_run(w, epoch_ticks=ticks).latches
        for tick in ticks:
            if model.get(tick) != seen[(w.channel, tick)]:
                problems.append(f"channel {w.channel} tick {tick}: design {seen[(w.channel, tick)]}, "
                                f"model {model.get(tick)}")
    top.check_problems(problems, "problems")
    top.env.log.info(f"{len(seen)} latches read a third of a period after their epochs, all valid and exact")


async def epochs_with_stream_b_silent(tb, b_enabled):
    """Stream A at 20.46 Msps with one channel, stream B disabled or without valid samples: the time base
    completes an epoch every 300 ticks and the channel's latches equal the model's."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    if not b_enabled:
        await top.env.write("fe", "B_CTRL", trksig.RATE_20M << 1 | 2 << 3)
    rng = np.random.default_rng(seed() * 7 + 17 + int(b_enabled))
    samples = 4_600
    watched, signal = make_channel(top, rng, 5, 0, 0.45)
    await top.lpa_write("OVERRIDE", 1 << watched.channel)
    await top.play([signal], [], samples, rng, valid_b=not b_enabled)
    await start_on(top, watched, signal, 1_200)
    period = 30
    first = lpa.first_epoch(top.t0 + 2_000)
    await start_epochs(top, period, top.t0 + 2_000)
    await top.lpa_write("IRQ_STATUS", 0xFFFFFFFF)
    await top.wait_tick(first - 100)

    seen = {}
    count = await top.lpa_read("EPOCH_COUNT")
    problems = []
    for k in range(4):
        count, last = await next_epoch(top, count, 10 * period + 600)
        assert last == first + 10 * period * k, f"epoch {k} at tick {last}, expected {first + 10 * period * k}"
        seen[last] = await read_latch(top, watched.channel)
        status = await top.lpa_read("IRQ_STATUS")
        if not status >> 6 & 1:
            problems.append(f"epoch {k}: no EPOCH event (IRQ_STATUS {status:#x})")
        await top.lpa_write("IRQ_STATUS", 1 << 6)
    valid = await top.trk_read(TRK_LATCH_VALID)
    if valid & ~(1 << watched.channel):
        problems.append(f"LATCH_VALID {valid:#x}: a channel other than {watched.channel} latched")

    model = top.model_run(watched, epoch_ticks=sorted(seen)).latches
    for tick, latch in seen.items():
        if model.get(tick) != latch:
            problems.append(f"tick {tick}: design {latch}, model {model.get(tick)}")
    top.check_problems(problems, "problems")


@cocotb.test()
@watchdog(60_000)
async def epochs_with_stream_b_disabled(tb):
    """B_CTRL.ENABLE clear: epochs go on with the stream-A channel latching at each one."""
    await epochs_with_stream_b_silent(tb, b_enabled=False)


@cocotb.test()
@watchdog(60_000)
async def epochs_with_stream_b_without_samples(tb):
    """Stream B enabled with fe_b_valid held low: epochs go on with the stream-A channel latching."""
    await epochs_with_stream_b_silent(tb, b_enabled=True)


async def drain_words(top, watched, quiet_cycles=600):
    """Poll the channel's words while the loop assist drains its queue, so that every update is seen.

    The engine sends an update every 128 cycles at most, so each pass of the loop
    stays near 30 cycles: the words, then at most three registers of a dump page
    that closed meanwhile, read across passes well before the next dump closes.
    """
    base = PAGE * watched.channel
    page = [base + TRK_REG["DUMP_SEQ"], base + TRK_REG["DUMP_TICK_LO"], base + TRK_REG["DUMP_TICK_HI"]]
    page += [base + TRK_REG["VE_I"] + 4 * k for k in range(10)] + [base + TRK_REG["DUMP_SEQ"]]
    last_tick = watched.words[-1][0]
    quiet_since = None
    reading = None
    while True:
        words = await top.read_words(watched.channel, watched.stream)
        if words[0] != last_tick:
            watched.words.append(words)
            last_tick = words[0]
            quiet_since = None
        if reading is None and int(top.tb.irq.value):
            await top.trk_write(0xC00, 1)
            if (await top.trk_read(0xC24)) >> watched.channel & 1:
                reading = []
        elif reading is not None:
            for address in page[len(reading):len(reading) + 3]:
                reading.append(await top.trk_read(address))
            if len(reading) == len(page):
                assert reading[-1] == reading[0], "a dump closed while the bench read the one before it"
                watched.dumps.append(dump_from_page(reading[0], reading[1], reading[2], reading[3:13]))
                reading = None
        if reading is None and await top.lpa_read("QUEUE") & 0x3F == 0:
            quiet_since = quiet_since or top.env.now_cycles()
            if top.env.now_cycles() - quiet_since >= quiet_cycles:
                return
        else:
            quiet_since = None


@cocotb.test()
@watchdog(600_000)
async def queue_overflow_under_hold(tb):
    """HOLD stops the loop assist while 40 dumps arrive, so the last 8 are dropped at the full queue and
    counted. The dump after them carries the lost mark. Bit sync then decides on the epoch that the dumps
    themselves carry, with a sign change before the burst, one inside the kept part, one in the dropped
    part and the deciding one after it, and every loop word through the drain equals the model's."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 17)
    samples = 40_000
    steps = 0.45
    await top.lpa_write("LOCK_CFG", 3 | 2 << 8 | 3 << 16)
    coefficients = loop_coefficients(trksig.RATE_20M, steps)
    start_local = 1_000
    sync, signal = make_channel(top, rng, 3, 0, steps)
    # sign changes at the starts of dumps 25, 45, 65 (dropped) and 85, all on epoch 6, and at dump 70,
    # the lost-marked dump on epoch 11, which must not count
    set_sign_changes(signal, start_local, (25, 45, 65, 70, 85))
    await top.set_coefficients(3, coefficients)
    await top.play([signal], [], samples, rng)
    await start_on(top, sync, signal, start_local)

    await follow_dumps(top, sync, 30, True)
    while top.waiting:
        await top.follow([3], top.now_tick() + 100)
    assert await top.lpa_read("QUEUE") & 0x3F == 0, "queue not empty before HOLD"
    await top.lpa_write("CTRL", 1)
    await follow_dumps(top, sync, 40, False)
    await top.lpa_write("CTRL", 0)
    held = len(sync.dumps)
    await drain_words(top, sync)
    await follow_dumps(top, sync, max(0, 100 - len(sync.dumps)), True)
    while top.waiting:
        await top.follow([3], top.now_tick() + 100)

    seqs = [d.seq for d in sync.dumps]
    assert seqs == list(range(seqs[0], seqs[0] + len(seqs))), f"the bench missed a dump: {seqs}"

    # the queue model: dumps 30 to 69 arrive under HOLD, the first 32 are kept
    channel = trk.Channel(sync.config, sync.start, freq_changes=sync.words[1:])
    channel.bitsync = [(sync.dumps[85].tick + int(127 / steps / 2), 6)]
    expected = channel.run(top.outputs[0]).dumps
    queue = lpa.DumpQueue()
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2, bs_min=3))
    assist.coefficients[3] = coefficients
    updates, decision = [], None
    index = {d.tick: k for k, d in enumerate(sync.dumps)}

    def engine():
        nonlocal decision
        while (taken := queue.take()) is not None:
            out = assist.handle(taken, 1)
            if out.update is not None:
                updates.append(out.update)
            if out.bitsync is not None and decision is None:
                decision = (index[taken.tick], out.bitsync)

    # the engine drains four or more dumps per dump period, so a dump after the burst finds room
    for k, dump in enumerate(sync.dumps):
        queue.hold = 30 <= k < held
        engine()
        e = expected[k] if k < len(expected) else expected[-1]
        queue.push(trkloop.BusDump.from_sums(3, dump, e.carr_freq, e.code_freq))
        engine()
    assert queue.dropped == held - 30 - lpa.QUEUE_DEPTH == 8, f"model dropped {queue.dropped}"
    assert decision is not None and decision[1] == 6 and decision[0] == 85, f"model decision {decision}"

    problems = []
    drops = await top.lpa_read("DROP_COUNT")
    if drops != queue.dropped:
        problems.append(f"DROP_COUNT {drops}, model {queue.dropped}")
    if not (await top.lpa_read("IRQ_STATUS")) & LPA_IRQ_DROP:
        problems.append("DROP interrupt status not set")
    seen = [(c, k) for _, c, k in sync.words[1:]]
    if seen != updates[:len(seen)] or len(updates) - len(seen) > 1:
        first = next((k for k, (a, b) in enumerate(zip(seen, updates)) if a != b), min(len(seen), len(updates)))
        problems.append(f"{len(seen)} loop words read, model sent {len(updates)}; first difference at {first}")
    problems += top.compare_dumps(sync, expected)
    status = await top.lpa_read(LPA_CH_STATUS + 4 * 3)
    if not (status >> 2 & 1 and status >> 4 & 0x1F == 6):
        problems.append(f"CH_STATUS {status:#x}: no bit-sync decision on epoch 6")
    top.check_problems(problems, "problems")
    top.env.log.info(f"{drops} dumps dropped under HOLD, {len(seen)} loop words and {len(sync.dumps)} dumps equal "
                     "the model, bit sync on epoch 6")


@cocotb.test()
@watchdog(400_000)
async def handoff_into_each_mode(tb):
    """A hand-off into a channel of every generator mode: all start, except mode 2 with both codes, which is
    refused with RESULT MODE and HO_ERR, leaves the channel idle with its words and generation, and sets
    its REFUSED status. The hand-offs after it are taken as before."""
    top, fields, desc, report = await decimated_report(tb, seed_offset=19, samples=30_000, tag=0x53, doppler_bins=2)
    fields_job = job_fields(desc)
    ratio = await top.lpa_reset_value("HO_RATIO")
    peak = report.peaks[0]

    # (GEN_MODE, L2C_SEL, result): modes 0, 1 and 3, then mode 2 with CM only, CL only and both
    plans = ((0, 0, lpa.TAKEN), (1, 0, lpa.TAKEN), (3, 2, lpa.TAKEN), (2, 1, lpa.TAKEN), (2, 0, lpa.MODE),
             (2, 2, lpa.TAKEN), (2, 3, lpa.TAKEN))
    problems = []
    for channel, (mode, l2c, want) in enumerate(plans):
        channel_fields = dict(fields, gen_mode=mode, g2_len=fields.get("g1_len", 7), g2_taps=fields["g1_taps"],
                              g2_init=1)
        config = trk.ChannelConfig(fields=channel_fields, l2c_sel=l2c, dump_ms=1, epoch_steps=0, spacing_el=128,
                                   spacing_v=256)
        base = PAGE * channel
        for name, value in config.register_writes(0):
            await top.trk_write(base + TRK_PAGE_OFFSETS[name], value)
        await top.trk_write(base + TRK_REG["CARR_FREQ"], 0x01234567)
        await top.trk_write(base + TRK_REG["CODE_FREQ"], 0x08000000)
        status_before = await top.trk_read(base + TRK_REG["STATUS"])
        await top.lpa_write("IRQ_STATUS", LPA_IRQ_HO_DONE | LPA_IRQ_HO_ERR)
        await top.trk_write(0xC00, TRK_IRQ_REFUSED)
        await top.lpa_write("HO_SEQ", report.seq)
        got = (await top.handoff(channel)) >> 4 & 7
        events = await top.lpa_read("IRQ_STATUS")
        label = f"channel {channel}, GEN_MODE {mode}, L2C_SEL {l2c}"
        if got != want:
            problems.append(f"{label}: RESULT {got}, expected {want}")
            continue
        if want == lpa.TAKEN:
            loaded = await top.handoff_words()
            tick = loaded["tick"]
            model = lpa.handoff(fields_job, report.ref_tick, peak.point, peak.carrier, tick, ratio)
            words = (loaded["chip"], loaded["code_phase"], loaded["code_freq"], loaded["carr_freq"])
            if words != (model.chip, model.code_phase, model.code_freq, model.carr_freq):
                problems.append(f"{label}: hand-off words {words}, model {model}")
            if not events & LPA_IRQ_HO_DONE or events & LPA_IRQ_HO_ERR:
                problems.append(f"{label}: IRQ_STATUS {events:#x} after a taken hand-off")
            await top.wait_tick(tick + 200)
            if not (await top.trk_read(TRK_RUNNING)) >> channel & 1:
                problems.append(f"{label}: channel not running after its start tick")
        else:
            await top.env.cycles(3_000)
            status_after = await top.trk_read(base + TRK_REG["STATUS"])
            if not events & LPA_IRQ_HO_ERR or events & LPA_IRQ_HO_DONE:
                problems.append(f"{label}: IRQ_STATUS {events:#x} after a refused hand-off")
            if status_after & 3 != 0 or (await top.trk_read(TRK_RUNNING)) >> channel & 1:
                problems.append(f"{label}: channel left IDLE (STATUS {status_after:#x})")
            if not status_after >> 10 & 1 or not (await top.trk_read(0xC00)) & TRK_IRQ_REFUSED:
                problems.append(f"{label}: REFUSED not set (STATUS {status_after:#x})")
            if status_after >> 12 & 0xF != status_before >> 12 & 0xF:
                problems.append(f"{label}: generation moved from {status_before >> 12 & 0xF} to "
                                f"{status_after >> 12 & 0xF}")
            words = (await top.trk_read(base + TRK_REG["CARR_FREQ"]), await top.trk_read(base + TRK_REG["CODE_FREQ"]))
            if words != (0x01234567, 0x08000000):
                problems.append(f"{label}: frequency words changed to {words}")
    top.check_problems(problems, "problems")
    top.env.log.info(f"{len(plans)} hand-offs: {sum(p[2] == lpa.TAKEN for p in plans)} taken, mode 2 with both "
                     "codes refused with MODE")

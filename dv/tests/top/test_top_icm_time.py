"""Interference monitor at the largest block size: detection time and pass times beside a sweep."""
import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge, Timer

import top_jobs
import top_tones
from mgn_model import codes as model_codes
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from mgn_model import job as model_job
from test_top_jobs import JobBench, check_report, seed
from test_top_perf import CA_SAMPLES_PER_MS, PASS_TARGET_CYCLES, ca_job, wait_job_running
from top_env import CORE_PERIOD_PS, TopEnv

FS = model_gen.FS_FE
LOG2K = 13
K = 1 << LOG2K
SWEEP = model_icm.sweep_length(LOG2K)
CORE_PER_SAMPLE = 3
# onset to table and notch engaged at 20.46 Msps, at most
BOUND_S = 0.052
# The FFT stage drains are not in the model's processing time, and the sweep starts
# drift by as much from sweep to sweep, so the table time is compared with this slack.
SLACK_CYCLES = 2400
# Bin-centred tones, well above the noise-only peaks of about 2^18.5 at this threshold.
THRESH = 1 << 23
TONE_BINS = (100, -200, 300)
TONE_POWER_DB = 0.0
SWEEPS = 5

STATUS_NEW_A = 1 << 0
STATUS_SWEEP = 1 << 4
IRQ_ICM = 1 << 10


def tone_frequency(tone_bin):
    return tone_bin * FS / model_icm.SPECTRUM_POINTS


def bin_distance(a, b):
    return min((a - b) % model_icm.SPECTRUM_POINTS, (b - a) % model_icm.SPECTRUM_POINTS)


async def wait_irq(tb, timeout_cycles):
    deadline = Timer(timeout_cycles * CORE_PERIOD_PS, "ps")
    if int(tb.irq.value):
        return True
    return await First(RisingEdge(tb.irq), deadline) is not deadline


async def clear_icm_status(env):
    await env.write("icm", "STATUS", 0x7F)
    await env.write("ctl", "IRQ_STATUS", 0x3FF)


async def wait_notch_seeded(env, entry, freq_word, timeout_cycles=2000):
    """Poll the entry's notch frequency until it sits within one bin of the seed."""
    bin_word = 1 << 22
    start = env.now_cycles()
    while env.now_cycles() - start < timeout_cycles:
        notch = await env.read("icm", f"A_NOTCH_FREQ{entry}")
        if abs(((notch - freq_word + (1 << 31)) & model_icm.MASK32) - (1 << 31)) <= bin_word:
            return env.now_cycles(), notch
    return None, None


@cocotb.test()
async def detection_time_at_largest_block(tb):
    """Tap sweeps of stream A at K = 8192 and 20.46 Msps: three tones switched on at chosen points.

    Tone 1 starts just after sweep 1 begins, tone 2 in the middle of sweep 2 and tone 3
    in the last two groups of sweep 3. The onsets are placed on the model's sweep
    starts. For each tone the time from onset to its table entry (NEW_A) and to its
    notch seeded at the entry's frequency is measured in core cycles and stream samples,
    and must stay within 52 ms. The sweep in which each tone
    enters the table must be the one where the model's sweep first finds it.
    """
    env = TopEnv(tb)
    stream = top_jobs.StreamSetup(env)
    await env.start()
    await stream.configure(rate=top_jobs.RATE_20M)

    starts = model_icm.sweep_starts(SWEEPS, LOG2K, FS)
    onsets = [starts[1] + 64, starts[2] + SWEEP // 2,
              starts[3] + model_icm.DELAY + (model_icm.GROUPS - 2) * (K + model_icm.GROUP_LAGS) + 40]
    tones = [model_gen.Tone(tone_frequency(b), TONE_POWER_DB, phase=0.3 * t, start=onset / FS)
             for t, (b, onset) in enumerate(zip(TONE_BINS, onsets))]
    count = starts[-1] + SWEEP + 4 * model_icm.processing_samples(FS)
    steady = model_gen.Stream(rate=FS, tones=[model_gen.Tone(t.freq, t.power_db) for t in tones])
    step = model_gen.agc_step(model_gen.baseband(steady, 1 << 18, np.random.default_rng(seed() + 60)), 4)
    played = model_gen.front_end(model_gen.Stream(rate=FS, tones=tones), count,
                                 np.random.default_rng(seed() + 61), bits=4, step=step)
    tap_i, tap_q = top_tones.tap_samples(played)

    # model: the sweep in which each tone first shows
    expected = []
    for tone_bin, onset in zip(TONE_BINS, onsets):
        later = [s for s in starts if s + SWEEP > onset]
        index, found = model_icm.first_detection(tap_i, tap_q, later, LOG2K, THRESH, tone_bin % 1024)
        assert index is not None, f"the model never finds the tone at bin {tone_bin}"
        sweep_index = starts.index(later[index])
        expected.append(sweep_index)
        tb._log.info("model: bin %d first found in sweep %d, peaks %s", tone_bin % 1024, sweep_index, found)
    noise_only = model_icm.sweep(tap_i[:SWEEP], tap_q[:SWEEP], LOG2K, THRESH)
    assert not noise_only.peaks, f"the model finds peaks in the noise-only sweep: {noise_only.peaks}"

    await env.write("icm", "THRESH", THRESH)
    await env.write("icm", "TONE_CFG", top_tones.tone_cfg(match=1, age_max=2))
    await env.write("icm", "NOTCH_CFG", top_tones.notch_cfg(shift=5, step=14, engage_a=True))
    await env.write("icm", "IRQ_EN", STATUS_NEW_A | STATUS_SWEEP)
    await env.write("ctl", "IRQ_ENABLE", IRQ_ICM)
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A, LOG2K))
    await stream.play_samples(played)

    # sample 0 of the stream is played line LEAD_IN, and a sample lasts exactly three core cycles
    await env.cycles(8)
    anchor_cycle = env.now_cycles()
    anchor_line = env.player.played

    def cycle_of(sample):
        return anchor_cycle + CORE_PER_SAMPLE * (sample + top_jobs.LEAD_IN - anchor_line)

    def sample_now():
        return env.player.played - top_jobs.LEAD_IN

    sweep_ends, found_at, seeded_at, problems = [], {}, {}, []
    known = set()
    budget = CORE_PER_SAMPLE * (count + 20000)
    while len(sweep_ends) < SWEEPS:
        if env.now_cycles() - anchor_cycle > budget:
            problems.append(f"only {len(sweep_ends)} sweeps while the whole stream played")
            break
        if not await wait_irq(tb, timeout_cycles=CORE_PER_SAMPLE * (SWEEP + 20000)):
            problems.append(f"no interrupt within a sweep after sweep {len(sweep_ends)}")
            break
        cycle, sample = env.now_cycles(), sample_now()
        status = await env.read("icm", "STATUS")
        await clear_icm_status(env)
        if status & STATUS_SWEEP:
            sweep_ends.append((cycle, sample))
        if not status & STATUS_NEW_A:
            continue
        for entry in range(model_icm.TONES):
            info = await env.read("icm", f"A_TONE_INFO{entry}")
            entry_bin = info >> 16 & 0x3FF
            if not info & 1 or entry in known:
                continue
            known.add(entry)
            tone = [t for t, b in enumerate(TONE_BINS) if bin_distance(entry_bin, b % 1024) <= 1]
            if not tone:
                problems.append(f"entry {entry} holds bin {entry_bin}, which is no tone of the stream")
                continue
            freq_word = await env.read("icm", f"A_TONE_FREQ{entry}")
            seeded_cycle, notch = await wait_notch_seeded(env, entry, freq_word)
            found_at[tone[0]] = (cycle, sample, len(sweep_ends) - 1, entry)
            seeded_at[tone[0]] = (seeded_cycle, notch)

    # sweep boundaries as the design ran them
    previous_end = None
    for index, (cycle, sample) in enumerate(sweep_ends):
        gap = "" if previous_end is None else f", {cycle - previous_end} cycles after the previous"
        tb._log.info("sweep %d table update at cycle %d, stream sample %d (model end of samples %d)%s",
                     index, cycle, sample, starts[index] + SWEEP if index < len(starts) else -1, gap)
        previous_end = cycle

    lines = [f"{'tone':>4} {'bin':>5} {'onset':>9} {'sweep':>5} {'table cycles':>12} {'samples':>9} {'ms':>7} "
             f"{'model ms':>8} {'notch cycles':>12} {'ms':>7}"]
    for t, (tone_bin, onset) in enumerate(zip(TONE_BINS, onsets)):
        if t not in found_at:
            problems.append(f"tone {t + 1} (bin {tone_bin % 1024}) never entered the table")
            continue
        cycle, sample, sweep_index, entry = found_at[t]
        table_cycles = cycle - cycle_of(onset)
        table_samples = sample - onset
        table_s = table_cycles / model_icm.CORE_HZ
        model_s = model_icm.detection_time(onset, starts[expected[t]], LOG2K, FS)
        seeded_cycle, notch = seeded_at[t]
        if seeded_cycle is None:
            problems.append(f"tone {t + 1}: notch {entry} never took the seed")
            notch_cycles = None
        else:
            notch_cycles = seeded_cycle - cycle_of(onset)
        notch_s = (notch_cycles or 0) / model_icm.CORE_HZ
        lines.append(f"{t + 1:>4} {tone_bin % 1024:>5} {onset:>9} {sweep_index:>5} {table_cycles:>12} "
                     f"{table_samples:>9} {1e3 * table_s:>7.2f} {1e3 * model_s:>8.2f} "
                     f"{notch_cycles if notch_cycles is not None else -1:>12} {1e3 * notch_s:>7.2f}")
        if sweep_index != expected[t]:
            problems.append(f"tone {t + 1} entered the table after sweep {sweep_index}, the model finds it in "
                            f"sweep {expected[t]}")
        if abs(table_cycles - model_s * model_icm.CORE_HZ) > SLACK_CYCLES:
            problems.append(f"tone {t + 1}: {table_cycles} cycles to the table, model "
                            f"{model_s * model_icm.CORE_HZ:.0f}")
        if table_s > BOUND_S or notch_s > BOUND_S:
            problems.append(f"tone {t + 1}: {1e3 * table_s:.2f} ms to the table and {1e3 * notch_s:.2f} ms to the "
                            f"notch, bound {1e3 * BOUND_S:.0f} ms")
    for line in lines:
        tb._log.info("%s", line)
    if sweep_ends:
        tb._log.info("tone 1 onset %d cycles after the table update of sweep 0, model sweep 1 start %d cycles after it",
                     cycle_of(onsets[0]) - sweep_ends[0][0], cycle_of(starts[1]) - sweep_ends[0][0])
    (env.build_dir / "detection_time.txt").write_text(
        "\n".join(lines) + f"\nbound_ms {1e3 * BOUND_S:.0f}\n"
        f"model_bound_ms {1e3 * model_icm.detection_bound(LOG2K, FS):.2f}\nsweep_ends {sweep_ends}\n")
    assert not problems, "; ".join(problems[:8])


async def job_pass_times(bench, monitor):
    """A 1 ms, 2048-point, 16-bin C/A job of eight passes; returns the pass-time registers.

    monitor is None (no sweep), "tap" (back-to-back sweeps of stream A's notch input)
    or "snapshot" (snapshot sweeps through reader 1, restarted while the job runs).
    """
    passes = 8
    env, fw = bench.env, bench.fw
    prn = model_codes.ca(7)
    sats = [model_gen.Satellite(code=prn, cn0_dbhz=45.0, doppler=1200.0, code_phase=300.0)]
    tone = model_gen.Tone(tone_frequency(TONE_BINS[0]), 0.0)
    samples = (passes + 2) * CA_SAMPLES_PER_MS
    await top_tones.capture(bench, top_tones.tone_source([tone], sats), samples, seed() + 62)
    await env.write("icm", "THRESH", top_tones.TAP_THRESH)
    snap_window = model_icm.sweep_length(top_tones.LOG2K)
    if monitor == "tap":
        await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A))
    await bench.stream.wait_captured(bench.t0 + 4 * CA_SAMPLES_PER_MS, timeout_cycles=2_000_000)

    desc = bench.place(ca_job(passes, tag=0xE4), 0)
    expected = model_job.run(desc, bench.codes_i, bench.codes_q)
    sweeps_before = await env.read("icm", "SWEEP_COUNT")
    result = await fw.push(desc)
    await wait_job_running(env, result.seq, timeout_cycles=4000)
    if monitor == "snapshot":
        await env.write("icm", "SNAP_TICK_LO", bench.t0 & 0xFFFFFFFF)
        await env.write("icm", "SNAP_TICK_HI", bench.t0 >> 32)
        await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_SNAP, top_tones.LOG2K))
    waited = 0
    while (await fw.written() - fw.consumed) % 65536 == 0:
        if monitor == "snapshot" and not await env.read("icm", "SWEEP_INFO") >> 20 & 1:
            await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_SNAP, top_tones.LOG2K))
        assert waited < passes * 80000, f"no report after {waited} cycles"
        await env.cycles(500)
        waited += 500
    reports = await fw.wait_reports(1, timeout_cycles=0)
    await fw.consume(1)
    registers = {name: await env.read("fft", name) for name in ("PASS_COUNT", "PASS_FIRST", "PASS_LAST", "PASS_MAX")}
    registers["SWEEPS"] = await env.read("icm", "SWEEP_COUNT") - sweeps_before
    problems = []
    try:
        check_report(reports[0], expected, desc, result.seq)
    except AssertionError as error:
        problems.append(f"{monitor or 'no monitor'}: {error}")
    if registers["PASS_COUNT"] != passes:
        problems.append(f"{monitor or 'no monitor'}: PASS_COUNT {registers['PASS_COUNT']} for {passes} passes")
    env.log.info("%s: %s (snapshot sweep window %d samples)", monitor or "no monitor", registers, snap_window)
    return registers, problems


@cocotb.test()
async def sweep_beside_job_keeps_pass_time(tb):
    """The same eight-pass C/A job without the monitor, beside tap sweeps and beside snapshot sweeps.

    The monitor shares only snapshot reader 1 with the chain, so neither kind of sweep
    may lengthen a pass: PASS_MAX with the monitor sweeping must not exceed the run
    without it, and every run stays under the pass-time target.
    """
    bench = JobBench(tb)
    runs, problems = {}, []
    for monitor in (None, "tap", "snapshot"):
        runs[monitor], found = await job_pass_times(bench, monitor)
        problems += found
    alone = runs[None]
    for monitor in ("tap", "snapshot"):
        seen = runs[monitor]
        if seen["SWEEPS"] < 1:
            problems.append(f"{monitor}: no sweep completed while the job ran, so nothing was compared")
        if seen["PASS_COUNT"] != alone["PASS_COUNT"]:
            problems.append(f"{monitor}: PASS_COUNT {seen['PASS_COUNT']}, without the monitor {alone['PASS_COUNT']}")
        if seen["PASS_MAX"] > alone["PASS_MAX"]:
            problems.append(f"{monitor}: PASS_MAX {seen['PASS_MAX']} cycles, without the monitor {alone['PASS_MAX']}")
    for monitor, seen in runs.items():
        if seen["PASS_MAX"] >= PASS_TARGET_CYCLES:
            problems.append(f"{monitor or 'no monitor'}: PASS_MAX {seen['PASS_MAX']} against the "
                            f"{PASS_TARGET_CYCLES} target")
    assert not problems, "; ".join(problems[:8])

"""Interference monitor through the top: sweeps bit-exact to the model, notches, a gap in a tap sweep."""
import numpy as np

import cocotb

import top_jobs
import top_tones
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from test_top_jobs import JobBench, satellite, seed
from top_env import TopEnv

FS = model_gen.FS_FE
SWEEP = model_icm.sweep_length(top_tones.LOG2K)


@cocotb.test()
async def snapshot_sweeps_two_and_four_tones(tb):
    """Reader 1 sweeps: two tones, then four of different powers; spectrum peaks and tables bit-exact."""
    bench = JobBench(tb)
    tones = [model_gen.Tone(1.21e6, 3.0), model_gen.Tone(-3.4e6, -1.0), model_gen.Tone(0.52e6, 0.0),
             model_gen.Tone(6.6e6, -3.0)]
    first = [model_gen.Tone(t.freq, t.power_db, stop=SWEEP / FS) for t in tones[:2]]
    later = [model_gen.Tone(t.freq, t.power_db, start=SWEEP / FS) for t in tones]
    source = top_tones.tone_source(first + later, [satellite(code=127, cn0=50.0)])
    await top_tones.capture(bench, source, 2 * SWEEP + 64, seed() + 51)
    env = bench.env
    await env.write("icm", "TONE_CFG", top_tones.tone_cfg(match=1, age_max=2))

    table = model_icm.ToneTable(match=1, age_max=2)
    problems = []
    for index, offset in enumerate((0, SWEEP)):
        await bench.stream.wait_captured(bench.t0 + offset + SWEEP, timeout_cycles=4 * SWEEP + 20000)
        expected, reader = await top_tones.snapshot_sweep(bench, offset)
        table.update(expected.peaks)
        problems += [f"sweep {index}: {text}" for text in
                     await top_tones.check_sweep(env, expected, table, top_tones.SOURCE_SNAP, reader)]
        found = sorted(round(top_tones.freq_hz(model_icm.bin_freq(b)) / 1e3) for b, _ in expected.peaks)
        tb._log.info("sweep %d: model peaks %s kHz, shift %d", index, found, expected.shift)
    assert len([e for e in table.entries if e.valid]) == 4, "the model table does not hold the four tones"
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def tap_sweep_and_notch_tracking(tb):
    """Live tap of stream A: the first sweep bit-exact, then the seeded notch follows a drifting tone."""
    env = TopEnv(tb)
    stream = top_jobs.StreamSetup(env)
    await env.start()
    await stream.configure(rate=top_jobs.RATE_20M)
    drift = 5e6  # Hz/s, about 8 kHz over the readings
    tone = model_gen.Tone(2.5e6, 6.0, drift=drift)
    count = SWEEP + 50000 + 64
    played = top_tones.played_front_end(top_tones.tone_source([tone]), count, seed() + 52)
    await env.write("icm", "THRESH", top_tones.TAP_THRESH)
    await env.write("icm", "NOTCH_CFG", top_tones.notch_cfg(shift=5, step=14, engage_a=True))
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A))
    await stream.play_samples(played)

    tap_i, tap_q = top_tones.tap_samples(played)
    expected = model_icm.sweep(tap_i, tap_q, top_tones.LOG2K, top_tones.TAP_THRESH)
    table = model_icm.ToneTable()
    table.update(expected.peaks)
    await top_tones.wait_sweeps(env, 1, timeout_cycles=6 * SWEEP)
    problems = await top_tones.check_sweep(env, expected, table, top_tones.SOURCE_TAP_A)
    status = await env.read("icm", "STATUS")
    if not status & 1:
        problems.append("STATUS.NEW_A not set after the tone entered the table")

    # the notch was seeded from the table and now adapts on its own
    errors, notch = [], []
    for _ in range(8):
        await env.cycles(12000)
        sample = env.player.played - top_jobs.LEAD_IN
        notch.append(top_tones.freq_hz(await env.read("icm", "A_NOTCH_FREQ0")))
        errors.append(notch[-1] - (tone.freq + drift * sample / FS))
    tb._log.info("notch minus tone frequency: %s Hz", [round(e) for e in errors])
    if not all(abs(e) < 2000.0 for e in errors[2:]):
        problems.append(f"notch frequency off the drifting tone by {[round(e) for e in errors]} Hz (limit 2 kHz)")
    if notch[-1] - notch[1] < 0.5 * drift * 6 * 12000 / 3 / FS:
        problems.append(f"notch moved {notch[-1] - notch[1]:.0f} Hz while the tone moved "
                        f"{drift * 6 * 12000 / 3 / FS:.0f} Hz")
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def gap_mid_sweep_empties_table_and_restarts(tb):
    """A missing sample in the second tap sweep: a plain gap keeps the table, sweep restarted at the gap sample."""
    env = TopEnv(tb)
    stream = top_jobs.StreamSetup(env)
    await env.start()
    await stream.configure(rate=top_jobs.RATE_20M)
    gap = SWEEP + model_icm.processing_samples(FS) + 20000
    count = gap + 1 + SWEEP + 2000
    tone = model_gen.Tone(2.5e6, 6.0)
    played = model_gen.front_end(top_tones.tone_source([tone]), count, np.random.default_rng(seed() + 56), bits=4,
                                 gaps=[(gap, 1)])
    await env.write("icm", "THRESH", top_tones.TAP_THRESH)
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A))
    await stream.play_samples(played)

    # model: the first tap sample after the lead-in and the one after the missing sample carry the gap flag,
    # and only the first, after the reset and the rate write, the flush flag
    tap_i, tap_q = top_tones.tap_samples(played)
    flags = np.zeros(len(tap_i), dtype=bool)
    flags[[0, gap]] = True
    model = model_icm.TapSweeps(top_tones.LOG2K, top_tones.TAP_THRESH)
    model.run(tap_i, tap_q, flags, flush=np.arange(len(tap_i)) == 0)
    assert [r.start for r in model.results] == [0, gap], f"model sweeps start at {[r.start for r in model.results]}"
    assert [(g.index, g.lost, g.discarded) for g in model.gaps] == [(0, False, "none"), (gap, False, "restarted")]
    first, restarted = model.results
    table = model_icm.ToneTable()
    table.update(first.sweep.peaks)
    later = model_icm.sweep(tap_i[gap + 1:gap + 1 + SWEEP], tap_q[gap + 1:gap + 1 + SWEEP], top_tones.LOG2K,
                            top_tones.TAP_THRESH)
    assert not np.array_equal(later.power, restarted.sweep.power), "a start one sample late gives the same sweep"

    # first sweep puts the tone in the table
    await top_tones.wait_sweeps(env, 1, timeout_cycles=6 * SWEEP)
    problems = [f"first sweep: {text}" for text in
                await top_tones.check_sweep(env, first.sweep, table, top_tones.SOURCE_TAP_A)]
    if not any(e.valid for e in table.entries):
        problems.append("the model table is empty after the first sweep")
    await env.write("icm", "STATUS", 0x7F)

    # gap in the second sweep
    await env.wait_for(lambda: env.player.played - top_jobs.LEAD_IN > gap + 1000, timeout_cycles=6 * SWEEP)
    lost = model.gaps[1].lost
    status = await env.read("icm", "STATUS")
    if (status >> 1 & 1) != int(lost):
        problems.append(f"after the gap STATUS.LOST_A is {status >> 1 & 1}, model {int(lost)}")
    seen = await top_tones.read_table(env)
    for t, (got, want) in enumerate(zip(seen, top_tones.tone_words(table))):
        if got != want:
            problems.append(f"after the gap A entry {t}: design info 0x{got[2]:x} power {got[1]}, "
                            f"model info 0x{want[2]:x} power {want[1]}")
    if await env.read("icm", "SWEEP_COUNT") != 1:
        problems.append("SWEEP_COUNT moved between the first sweep and the gap")

    # restarted sweep from the gap sample
    await env.write("icm", "STATUS", 0x7F)
    await top_tones.wait_sweeps(env, 2, timeout_cycles=6 * SWEEP)
    position = env.player.played - top_jobs.LEAD_IN
    if position < gap + 1 + SWEEP:
        problems.append(f"second sweep counted at played sample {position}, before the restarted sweep "
                        f"could end at {gap + 1 + SWEEP}")
    table.update(restarted.sweep.peaks)
    problems += [f"restarted sweep: {text}" for text in
                 await top_tones.check_sweep(env, restarted.sweep, table, top_tones.SOURCE_TAP_A)]
    status = await env.read("icm", "STATUS")
    if (status & 1, status >> 1 & 1) != (int(restarted.new), int(restarted.lost)):
        problems.append(f"after the restarted sweep NEW_A {status & 1} LOST_A {status >> 1 & 1}, "
                        f"model {int(restarted.new)} {int(restarted.lost)}")
    assert not problems, "; ".join(problems[:8])

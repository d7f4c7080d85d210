"""Tone tables and notches through stream restarts with and without the flush flag."""
import copy

import numpy as np

import cocotb

import top_fe
import top_jobs
import top_tones
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from mgn_model import notch as model_notch
from test_top_jobs import seed
from top_env import TopEnv

FS = model_gen.FS_FE
SWEEP = model_icm.sweep_length(top_tones.LOG2K)
PROCESSING = model_icm.processing_samples(FS)
CORE_PER_SAMPLE = 3
TONE_BIN = 125
TONE_BIN_B = -200
TONE_POWER_DB = 6.0
NOTCH_SHIFT = 6
NOTCH_STEP = 12
WINDOW = 8192
# about the noise rms at the stream output once the tone is removed
OUTPUT_THRESH = 12
# Played lines from a sample's port cycle to its arrival at the tap, rounded. Sweep starts and
# notch seeds are placed by searching a few samples around this estimate.
LATENCY = 4
SEARCH = 12
# A suppressed tone must sit this far below the disengaged tone in the snapshot codes.
SUPPRESSED_DB = 20.0


def tone_hz(tone_bin):
    return tone_bin * FS / model_icm.SPECTRUM_POINTS


def flags(count, *indices):
    marked = np.zeros(count, dtype=bool)
    marked[list(indices)] = True
    return marked


def played_tone(count, tone_bin, rng_seed, gaps=None):
    source = top_tones.tone_source([model_gen.Tone(tone_hz(tone_bin), TONE_POWER_DB)])
    return model_gen.front_end(source, count, np.random.default_rng(rng_seed), bits=4, gaps=gaps)


def sample_now(env):
    return env.player.played - top_jobs.LEAD_IN


async def start_bench(tb, source, engage_b=False, both=False):
    env = TopEnv(tb)
    stream = top_jobs.StreamSetup(env)
    await env.start()
    await stream.configure(rate=top_jobs.RATE_20M, both=both)
    await env.write("icm", "THRESH", top_tones.TAP_THRESH)
    await env.write("icm", "NOTCH_CFG", top_tones.notch_cfg(shift=NOTCH_SHIFT, step=NOTCH_STEP, engage_a=True,
                                                            engage_b=engage_b))
    await top_tones.enable_sweep_irq(env)
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, source))
    return env, stream


async def sweep_done(tb, env, samples, what):
    """Wait for the sweep interrupt; returns the stream sample at the interrupt."""
    if not await top_tones.wait_irq(tb, CORE_PER_SAMPLE * samples):
        raise AssertionError(f"no sweep interrupt {what} within {samples} samples")
    return sample_now(env)


async def status_bits(env):
    return await env.read("icm", "STATUS")


async def read_window(env, tick):
    count, signature, error = await top_fe.reader1_window(env, tick, WINDOW)
    assert error == 0 and count == WINDOW, f"reader 1 window at tick {tick}: {count} samples, error {error}"
    return signature


def window_check(name, signature, codes, first):
    """Design window signature against the model codes from sample first; returns a problem or None."""
    i_codes, q_codes = codes
    expected = top_fe.signature(i_codes[first:first + WINDOW], q_codes[first:first + WINDOW])
    if signature != expected:
        return f"{name} window: design signature 0x{signature:08x}, model 0x{expected:08x}"
    return None


@cocotb.test()
async def plain_gap_keeps_notch_engaged(tb):
    """A missing sample mid-sweep: table and notch stay, the tone stays out of the output before, at and after it."""
    gap = SWEEP + PROCESSING + 20000
    before = gap - 6000 - WINDOW
    after = gap + 12000
    count = after + WINDOW + 3000
    played = played_tone(count, TONE_BIN, seed() + 61, gaps=[(gap, 1)])
    tap_i, tap_q = top_tones.tap_samples(played)

    # model: the first sample carries the flush flag of the reset, the one after the hole a plain gap
    model = model_icm.TapSweeps(top_tones.LOG2K, top_tones.TAP_THRESH)
    model.run(tap_i, tap_q, flags(len(tap_i), 0, gap), flush=flags(len(tap_i), 0))
    assert [(g.index, g.lost, g.discarded) for g in model.gaps] == [(0, False, "none"), (gap, False, "restarted")]
    table = copy.deepcopy(model.tables[0])
    assert [r.start for r in model.results] == [0]
    assert any(e.valid and e.bin == TONE_BIN for e in table.entries), "the model misses the tone"
    first = model.results[0]

    env, stream = await start_bench(tb, top_tones.SOURCE_TAP_A)
    await stream.start_capture(threshold=OUTPUT_THRESH)
    await stream.play_samples(played)
    await env.cycles(CORE_PER_SAMPLE * (top_jobs.LEAD_IN + 64))
    t0 = await stream.session_tick()

    # first sweep seeds and engages the notch
    seeded = await sweep_done(tb, env, SWEEP + PROCESSING + 10000, "for the first sweep") - LATENCY
    problems = [f"first sweep: {text}" for text in
                await top_tones.check_sweep(env, first.sweep, table, top_tones.SOURCE_TAP_A)]
    if not await status_bits(env) & top_tones.STATUS_NEW_A:
        problems.append("NEW_A not set by the first sweep")
    await top_tones.clear_icm_status(env)
    off_codes = top_tones.output_codes(tap_i, tap_q, OUTPUT_THRESH)
    problem = window_check("disengaged", await read_window(env, t0 + 2000), off_codes, 2000)
    if problem:
        problems.append(problem)

    # window before the gap, read while its session lasts
    await stream.wait_captured(t0 + before + WINDOW, timeout_cycles=CORE_PER_SAMPLE * (before + WINDOW + 2000))
    before_signature = await read_window(env, t0 + before)
    assert sample_now(env) < gap, "the gap arrived before the window ahead of it was read"

    # notch chain: the seed lands within a few samples of the interrupt
    start = None
    for candidate in top_tones.nearest_first(seeded, SEARCH):
        chain = model_notch.NotchChain(NOTCH_SHIFT, NOTCH_STEP)
        chain.run(tap_i[candidate:before], tap_q[candidate:before], events=top_tones.notch_events(table, 0))
        out = chain.run(tap_i[before:before + WINDOW], tap_q[before:before + WINDOW])
        codes = top_tones.output_codes(*out, OUTPUT_THRESH)
        if top_fe.signature(*codes) == before_signature:
            start = candidate
            break
    if start is None:
        problems.append(f"before window: no notch seed from sample {seeded - SEARCH} to {seeded + SEARCH} gives the "
                        f"design signature 0x{before_signature:08x}")
        start = seeded
    else:
        tb._log.info("notch seeded at tap sample %d, %d after the interrupt estimate", start, start - seeded)
    chain = model_notch.NotchChain(NOTCH_SHIFT, NOTCH_STEP)
    out_i, out_q = np.array(tap_i), np.array(tap_q)
    out_i[start:], out_q[start:] = chain.run(tap_i[start:], tap_q[start:], flags(len(tap_i) - start, gap - start),
                                             top_tones.notch_events(table, 0))
    on_codes = top_tones.output_codes(out_i, out_q, OUTPUT_THRESH)

    # the hole: table, status and notch stay
    await env.wait_for(lambda: sample_now(env) > gap + 2000, timeout_cycles=CORE_PER_SAMPLE * 12000)
    status = await status_bits(env)
    if status & (top_tones.STATUS_LOST_A | top_tones.STATUS_NEW_A):
        problems.append(f"STATUS 0x{status:02x} after the plain gap, model sets neither NEW_A nor LOST_A")
    problems += [f"after the gap: {text}" for text in
                 top_tones.table_problems(await top_tones.read_table(env), table)]
    if await env.read("icm", "SWEEP_COUNT") != 1:
        problems.append("SWEEP_COUNT moved at the gap")
    gap_count = await env.read("fe", "A_GAP_COUNT")
    if gap_count != len(model.gaps):
        problems.append(f"A_GAP_COUNT {gap_count}, model {len(model.gaps)}")
    session = await stream.session_tick()
    if session != t0 + gap + 1:
        problems.append(f"capture restarted at tick {session}, the gap sample has tick {t0 + gap + 1}")
    notch_word = await env.read("icm", "A_NOTCH_FREQ0")
    if abs(top_tones.freq_hz(notch_word) - tone_hz(TONE_BIN)) > 2000.0:
        problems.append(f"notch 0 at {top_tones.freq_hz(notch_word):.0f} Hz after the gap, tone at "
                        f"{tone_hz(TONE_BIN):.0f} Hz")

    # windows at and after the gap, in the new capture session
    await stream.wait_captured(t0 + after + 1 + WINDOW, timeout_cycles=CORE_PER_SAMPLE * (after - gap + WINDOW + 2000))
    signatures = {"before": before_signature,
                  "during": await read_window(env, t0 + gap + 1),
                  "after": await read_window(env, t0 + after + 1)}

    # tone power in the design's codes, known where a window equals the engaged or the disengaged model
    freq = TONE_BIN / model_icm.SPECTRUM_POINTS
    reference = top_tones.code_tone_power(off_codes[0][2000:2000 + WINDOW], off_codes[1][2000:2000 + WINDOW], freq)
    depths = []
    for name, first_sample in (("before", before), ("during", gap), ("after", after)):
        part = slice(first_sample, first_sample + WINDOW)
        output_db = 10 * np.log10(model_notch.tone_power(out_i[part], out_q[part], freq)
                                  / model_notch.tone_power(tap_i[part], tap_q[part], freq))
        matched = [label for label, codes in (("engaged", on_codes), ("disengaged", off_codes))
                   if window_check(name, signatures[name], codes, first_sample) is None]
        if not matched:
            problems.append(window_check(name, signatures[name], on_codes, first_sample)
                            + ", and the disengaged stream differs too")
            depths.append(f"{name} unknown (model {output_db:.1f} dB at 8 bits)")
            continue
        codes = on_codes if matched[0] == "engaged" else off_codes
        codes_db = 10 * np.log10(top_tones.code_tone_power(codes[0][part], codes[1][part], freq) / reference)
        depths.append(f"{name} {codes_db:.1f} dB as the {matched[0]} model (model {output_db:.1f} dB at 8 bits)")
        if matched[0] != "engaged":
            problems.append(f"{name} window: the design output equals the stream without its notch")
        if codes_db > -SUPPRESSED_DB:
            problems.append(f"{name} window: tone {codes_db:.1f} dB against the disengaged stream")
    tb._log.info("tone in the snapshot codes against the disengaged stream: %s", "; ".join(depths))
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def flush_only_on_changed_if(tb):
    """Writes of the same IF and CTRL keep the table, a new IF empties it and the notch lets the tone through."""
    count = SWEEP + PROCESSING + 30000
    new_if = round(300e3 / FS * 2**32)
    played = played_tone(count, TONE_BIN, seed() + 62)
    tap_i, tap_q = top_tones.tap_samples(played)
    first = model_icm.sweep(tap_i[:SWEEP], tap_q[:SWEEP], top_tones.LOG2K, top_tones.TAP_THRESH)
    table = model_icm.ToneTable()
    table.update(first.peaks)
    assert any(e.valid and e.bin == TONE_BIN for e in table.entries), "the model misses the tone"

    env, stream = await start_bench(tb, top_tones.SOURCE_TAP_A)
    await stream.start_capture(threshold=OUTPUT_THRESH)
    await stream.play_samples(played)
    await env.cycles(CORE_PER_SAMPLE * (top_jobs.LEAD_IN + 64))
    t0 = await stream.session_tick()
    await sweep_done(tb, env, SWEEP + PROCESSING + 10000, "for the first sweep")
    problems = [f"first sweep: {text}" for text in
                await top_tones.check_sweep(env, first, table, top_tones.SOURCE_TAP_A)]
    await top_tones.clear_icm_status(env)

    # each step restarts stream A; only the last carries the flush flag
    ctrl = 1 | top_jobs.RATE_20M << 1
    steps = [("same IF", [("A_IF_FREQ", 0)], False),
             ("same CTRL", [("A_CTRL", ctrl)], False),
             ("disable and enable", [("A_CTRL", ctrl & ~1), ("A_CTRL", ctrl)], False),
             ("new IF", [("A_IF_FREQ", new_if)], True)]
    for name, writes, flush in steps:
        gaps = await env.read("fe", "A_GAP_COUNT")
        for register, value in writes:
            await env.write("fe", register, value)
            await env.cycles(300)
        waited = 0
        while await env.read("fe", "A_GAP_COUNT") == gaps:
            assert waited < 3000, f"{name}: no gap-flagged sample after the write"
            await env.cycles(100)
            waited += 100
        await env.cycles(20)
        lost = model_icm.empty_table(table) if flush else False
        status = await status_bits(env)
        if (status & top_tones.STATUS_LOST_A != 0) != lost or status & top_tones.STATUS_NEW_A:
            problems.append(f"{name}: STATUS 0x{status:02x}, model LOST_A {int(lost)} and no NEW_A")
        problems += [f"{name}: {text}" for text in top_tones.table_problems(await top_tones.read_table(env), table)]
        await top_tones.clear_icm_status(env)

    # with the table empty the output is the tap of the new run, which starts at the gap sample
    restart = await stream.session_tick() - t0
    first_sample = restart + 2000
    await stream.wait_captured(t0 + first_sample + WINDOW, timeout_cycles=CORE_PER_SAMPLE * (2000 + WINDOW + 4000))
    out_i, out_q = top_fe.stream_output(top_tones.slice_samples(played, restart), new_if)
    problem = window_check("after the new IF", await read_window(env, t0 + first_sample),
                           top_tones.output_codes(out_i, out_q, OUTPUT_THRESH), 2000)
    if problem:
        problems.append(problem + " (the passed-through tap of the new run)")
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def plain_gap_after_last_sample_lets_sweep_update(tb):
    """A missing sample after the sweep took its last sample: the sweep still counts and fills the table."""
    gap = SWEEP + 3000
    count = gap + 1 + PROCESSING + 6000
    played = played_tone(count, TONE_BIN, seed() + 63, gaps=[(gap, 1)])
    tap_i, tap_q = top_tones.tap_samples(played)
    model = model_icm.TapSweeps(top_tones.LOG2K, top_tones.TAP_THRESH)
    model.run(tap_i, tap_q, flags(len(tap_i), 0, gap), flush=flags(len(tap_i), 0))
    assert [(g.index, g.lost, g.discarded) for g in model.gaps][-1] == (gap, False, "none")
    (result,) = model.results
    assert result.counted and result.new

    env, stream = await start_bench(tb, top_tones.SOURCE_TAP_A)
    await stream.play_samples(played)
    done = await sweep_done(tb, env, count + 4000, "for the sweep the gap met in its processing")
    problems = []
    if done - LATENCY <= gap:
        problems.append(f"the sweep ended at sample {done}, before the gap sample {gap} reached the monitor")
    problems += await top_tones.check_sweep(env, result.sweep, model.tables[0], top_tones.SOURCE_TAP_A)
    status = await status_bits(env)
    if (status & 0x13) != (top_tones.STATUS_NEW_A | top_tones.STATUS_SWEEP):
        problems.append(f"STATUS 0x{status:02x}, model NEW_A and SWEEP without LOST_A")
    if await env.read("icm", "SWEEP_COUNT") != 1:
        problems.append(f"SWEEP_COUNT {await env.read('icm', 'SWEEP_COUNT')}, model 1")
    if await env.read("fe", "A_GAP_COUNT") != 2:
        problems.append("the missing sample gave no gap")
    tb._log.info("sweep interrupt at sample %d, gap sample %d", done, gap)
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def gap_on_b_leaves_a_alone(tb):
    """A missing sample on stream B during a sweep of A: both tables kept, the A sweep runs on."""
    gap_b = 2 * (SWEEP + PROCESSING) + 25000
    count = gap_b + SWEEP - 25000 + PROCESSING + 6000
    played_a = played_tone(count, TONE_BIN, seed() + 64)
    played_b = played_tone(count, TONE_BIN_B, seed() + 65, gaps=[(gap_b, 1)])
    tap_a = top_tones.tap_samples(played_a)
    tap_b = top_tones.tap_samples(played_b)
    first_b = model_icm.sweep(tap_b[0][:SWEEP], tap_b[1][:SWEEP], top_tones.LOG2K, top_tones.TAP_THRESH)
    table_b = model_icm.ToneTable()
    table_b.update(first_b.peaks)
    assert any(e.valid and e.bin == TONE_BIN_B % 1024 for e in table_b.entries), "the model misses the B tone"

    env, stream = await start_bench(tb, top_tones.SOURCE_TAP_B, engage_b=True, both=True)
    await stream.play_samples(played_a, played_b)

    # sweep of B from its first sample, then the monitor turns to A
    await sweep_done(tb, env, SWEEP + PROCESSING + 10000, "for the B sweep")
    problems = [f"B sweep: {text}" for text in
                await top_tones.check_sweep(env, first_b, table_b, top_tones.SOURCE_TAP_B, stream="B")]
    await top_tones.clear_icm_status(env)
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A))
    switched = sample_now(env) - LATENCY

    # first A sweep, its start found around the write
    done = await sweep_done(tb, env, SWEEP + PROCESSING + 10000, "for the first A sweep")
    table_a = model_icm.ToneTable()
    found = top_tones.find_sweep_start(*tap_a, top_tones.nearest_first(switched, SEARCH),
                                       await top_tones.read_table(env), await env.read("icm", "SWEEP_INFO"),
                                       table_a, top_tones.SOURCE_TAP_A)
    if found is None:
        problems.append(f"first A sweep: no start from {switched - SEARCH} to {switched + SEARCH} gives the design "
                        "table")
    else:
        start_a, _, table_a, _, _ = found
        tb._log.info("first A sweep started at sample %d (estimate %d)", start_a, switched)
    next_start = done - LATENCY
    await top_tones.clear_icm_status(env)

    # the B hole in the second A sweep, through the model's gap rule
    model = model_icm.TapSweeps(top_tones.LOG2K, top_tones.TAP_THRESH, tables=[copy.deepcopy(table_a),
                                                                                copy.deepcopy(table_b)])
    part = slice(next_start, gap_b + 2)
    model.run(tap_a[0][part], tap_a[1][part], None, flags(count, gap_b + 1)[part])
    event = model.gaps[0]
    assert (event.index + next_start, event.lost, event.discarded, event.other) == (gap_b + 1, False, "none", True)
    await env.wait_for(lambda: sample_now(env) > gap_b + 2000, timeout_cycles=CORE_PER_SAMPLE * (SWEEP + 10000))
    status = await status_bits(env)
    if status & (top_tones.STATUS_LOST_A | top_tones.STATUS_LOST_B):
        problems.append(f"STATUS 0x{status:02x} after the B gap, model sets no LOST bit")
    problems += [f"after the B gap: {text}" for text in
                 top_tones.table_problems(await top_tones.read_table(env, "B"), model.tables[1], "B")]
    problems += [f"after the B gap: {text}" for text in
                 top_tones.table_problems(await top_tones.read_table(env), model.tables[0])]
    if await env.read("fe", "B_GAP_COUNT") != 2:
        problems.append("the missing B sample gave no gap")
    if await env.read("icm", "SWEEP_COUNT") != 2:
        problems.append("SWEEP_COUNT moved at the B gap")

    # second A sweep ends before one restarted at the B gap could
    done = await sweep_done(tb, env, SWEEP + PROCESSING, "for the second A sweep")
    if done >= gap_b + SWEEP:
        problems.append(f"second A sweep ended at sample {done}, as late as a sweep restarted at the B gap")
    found = top_tones.find_sweep_start(*tap_a, top_tones.nearest_first(next_start, SEARCH),
                                       await top_tones.read_table(env), await env.read("icm", "SWEEP_INFO"),
                                       table_a, top_tones.SOURCE_TAP_A)
    if found is None:
        problems.append(f"second A sweep: no start from {next_start - SEARCH} to {next_start + SEARCH} gives the "
                        "design table")
    else:
        tb._log.info("second A sweep started at sample %d (estimate %d)", found[0], next_start)
        if found[3] or found[4]:
            problems.append(f"model of the second A sweep sets NEW_A {int(found[3])} LOST_A {int(found[4])}")
    problems += [f"end: {text}" for text in
                 top_tones.table_problems(await top_tones.read_table(env, "B"), model.tables[1], "B")]
    if await status_bits(env) & top_tones.STATUS_LOST_B:
        problems.append("LOST_B set by the end of the second A sweep")
    assert not problems, "; ".join(problems[:8])

"""Snapshot sweeps through plain and flush gaps, and the notch through a plain gap at 4.092 and 2.046 Msps."""
import numpy as np

import cocotb

import top_fe
import top_jobs
import top_tones
from mgn_model import fe as model_fe
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from mgn_model import notch as model_notch
from test_top_icm_restart import (CORE_PER_SAMPLE, LATENCY, NOTCH_SHIFT, NOTCH_STEP, OUTPUT_THRESH, SEARCH,
                                  SUPPRESSED_DB, TONE_BIN, TONE_POWER_DB, WINDOW, flags, played_tone, sample_now,
                                  status_bits, sweep_done)
from test_top_jobs import seed
from top_env import TopEnv

FS = model_gen.FS_FE
SWEEP = model_icm.sweep_length(top_tones.LOG2K)
PROCESSING = model_icm.processing_samples(FS)
MASK32 = 0xFFFFFFFF
BUSY = 1 << 20
# The second snapshot sweep takes a window that starts here, already captured when it begins.
SECOND_WINDOW = 4096
# The gap comes this many samples after the second sweep is started, while it reads its window.
GAP_AFTER_START = 4000
# Output windows at the decimated rates, in stream samples
DECIMATED_WINDOW = 2048
DECIMATED_SEARCH = 4


def snap_threshold(i_values, q_values):
    level = np.sqrt(np.mean(np.asarray(i_values, dtype=np.float64) ** 2 + np.asarray(q_values, dtype=np.float64) ** 2)
                    / 2.0)
    return max(1, int(round(model_gen.SNAP_THRESHOLD * level)))


def without_sample(played, index):
    """The played samples with the one at index missing."""
    valid = played.valid.copy()
    valid[index] = 0
    keep = valid == 1
    return model_gen.FrontEndSamples(np.where(keep, played.i, 0), np.where(keep, played.q, 0),
                                     np.where(keep, played.mode, 0), valid)


def window_levels(codes, first):
    return model_gen.snap_level(codes[0][first:first + SWEEP]), model_gen.snap_level(codes[1][first:first + SWEEP])


async def start_snapshot_sweep(env, tick):
    """CTRL write of one snapshot sweep for stream A's table; returns RD1_COUNT and RD1_SIG before it."""
    await env.write("snap", "RD1_CTRL", 0)
    await env.write("icm", "SNAP_TICK_LO", tick & MASK32)
    await env.write("icm", "SNAP_TICK_HI", tick >> 32)
    before = (await env.read("snap", "RD1_COUNT"), await env.read("snap", "RD1_SIG"))
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_SNAP, snap_stream=0))
    return before


async def reader_problems(env, before, codes, first, requests):
    """Reader 1 delivered part of the window and then the whole of it once per repeated request."""
    count = await env.read("snap", "RD1_COUNT") - before[0]
    signature = await env.read("snap", "RD1_SIG")
    i_codes, q_codes = codes[0][first:first + SWEEP], codes[1][first:first + SWEEP]
    if requests == 1:
        expected = top_tones.continued_signature(before[1], i_codes, q_codes)
        if (count, signature) != (SWEEP, expected):
            return [f"reader 1 gave {count} samples with 0x{signature:08x}, model one window of {SWEEP} with "
                    f"0x{expected:08x}"], None
        return [], 0
    partial = count - (requests - 1) * SWEEP
    if not 0 < partial < SWEEP:
        return [f"reader 1 gave {count} samples, model {requests} requests: {requests - 1} whole windows of "
                f"{SWEEP} after part of one"], None
    expected = top_tones.continued_signature(before[1], i_codes[:partial], q_codes[:partial])
    for _ in range(requests - 1):
        expected = top_tones.continued_signature(expected, i_codes, q_codes)
    if signature != expected:
        return [f"reader 1 signature 0x{signature:08x}, model 0x{expected:08x} for {partial} samples of the window "
                f"and then the whole window again"], partial
    return [], partial


async def state_problems(env, model, sweeps, enable, busy, what):
    """Both tables, STATUS, SWEEP_COUNT, CTRL.ENABLE and SWEEP_INFO.BUSY against the model."""
    problems = [f"{what}: {text}" for text in
                top_tones.table_problems(await top_tones.read_table(env), model.tables[0])]
    problems += [f"{what}: {text}" for text in
                 top_tones.table_problems(await top_tones.read_table(env, "B"), model.tables[1], "B")]
    status = await status_bits(env) & 0x3F
    if status != model.status:
        problems.append(f"{what}: STATUS 0x{status:02x}, model 0x{model.status:02x}")
    count = await env.read("icm", "SWEEP_COUNT")
    if count != sweeps:
        problems.append(f"{what}: SWEEP_COUNT {count}, model {sweeps}")
    ctrl = await env.read("icm", "CTRL")
    if ctrl & 1 != int(enable):
        problems.append(f"{what}: CTRL.ENABLE {ctrl & 1}, model {int(enable)}")
    info = await env.read("icm", "SWEEP_INFO")
    if bool(info & BUSY) != busy:
        problems.append(f"{what}: SWEEP_INFO.BUSY {int(bool(info & BUSY))}, expected {int(busy)}")
    return problems


async def info_problems(env, found, what):
    info = await env.read("icm", "SWEEP_INFO") & 0x3071F
    expected = top_tones.sweep_info(found, top_tones.SOURCE_SNAP)
    if info != expected:
        return [f"{what}: SWEEP_INFO 0x{info:x}, model 0x{expected:x} (peaks {found.peaks})"]
    return []


class SnapshotGapBench:
    """Stream A and B carry the same tone and noise, except a missing A sample where a test asks for it.

    The snapshot sweeps update the A table (SNAP_STREAM = 0), and the notches of A engage from it.
    Capture runs on B unless told otherwise, so that a gap on A leaves the snapshot session alone.
    Captured on A, the windows must end before the notch is seeded.
    """

    def __init__(self, tb, count, missing, rng_seed, captured=1):
        self.tb = tb
        self.captured = captured
        self.played_b = played_tone(count, TONE_BIN, rng_seed)
        self.missing = missing
        self.played_a = self.played_b if missing is None else without_sample(self.played_b, missing)
        self.tap_b = top_tones.tap_samples(self.played_b)
        self.tap_a = top_tones.tap_samples(self.played_a)
        self.thresh = snap_threshold(*(self.tap_a if captured == 0 else self.tap_b))
        self.codes = top_tones.output_codes(*(self.tap_a if captured == 0 else self.tap_b), self.thresh)
        self.tables = [model_icm.ToneTable(), model_icm.ToneTable()]
        self.env = None
        self.t0 = None

    def sweeps(self, first):
        return model_icm.SnapshotSweeps(*window_levels(self.codes, first), top_tones.LOG2K, top_tones.SNAP_THRESH,
                                        0, self.tables)

    async def start(self):
        env = self.env = TopEnv(self.tb)
        stream = top_jobs.StreamSetup(env, stream=self.captured)
        await env.start()
        await stream.configure(rate=top_jobs.RATE_20M, both=True)
        await env.write("icm", "THRESH", top_tones.SNAP_THRESH)
        await env.write("icm", "NOTCH_CFG", top_tones.notch_cfg(shift=NOTCH_SHIFT, step=NOTCH_STEP, engage_a=True))
        await top_tones.enable_sweep_irq(env)
        await stream.start_capture(threshold=self.thresh)
        await stream.play_samples(self.played_a, self.played_b)
        await env.cycles(CORE_PER_SAMPLE * (top_jobs.LEAD_IN + 64))
        self.t0 = await stream.session_tick()

    async def first_sweep(self):
        """A snapshot sweep of the first window fills the A table; returns the stream sample at its end."""
        env = self.env
        model = self.sweeps(0)
        assert [b for b, _ in model.found.peaks] == [TONE_BIN], f"model peaks {model.found.peaks}"
        model.start()
        before = await start_snapshot_sweep(env, self.t0)
        done = await sweep_done(self.tb, env, SWEEP + PROCESSING + 10000, "for the first snapshot sweep")
        model.finish()
        problems, _ = await reader_problems(env, before, self.codes, 0, model.requests)
        problems += await state_problems(env, model, model.count, model.enable, model.enable, "first sweep")
        problems += await info_problems(env, model.found, "first sweep")
        await top_tones.clear_icm_status(env)
        return done, problems

    async def second_sweep(self, gap_sample):
        """Starts the sweep of the second window ahead of the gap; returns the model and RD1 before it."""
        env = self.env
        await env.wait_for(lambda: sample_now(env) >= gap_sample - GAP_AFTER_START,
                           timeout_cycles=CORE_PER_SAMPLE * (gap_sample + 1000))
        assert sample_now(env) < gap_sample - GAP_AFTER_START // 2, "the second sweep started too close to the gap"
        model = self.sweeps(SECOND_WINDOW)
        model.start()
        before = await start_snapshot_sweep(env, self.t0 + SECOND_WINDOW)
        return model, before

    async def second_sweep_end(self, model, before):
        env = self.env
        await sweep_done(self.tb, env, 3 * SWEEP + PROCESSING, "for the restarted snapshot sweep")
        model.finish()
        problems, partial = await reader_problems(env, before, self.codes, SECOND_WINDOW, model.requests)
        problems += await state_problems(env, model, model.count + 1, model.enable, model.enable, "restarted sweep")
        problems += await info_problems(env, model.found, "restarted sweep")
        return problems, partial

    async def notch_problems(self, tick, seeded, table, what):
        """An output window of A from tick, after the gap, against the model's notch chain with its seed
        found near the sample of the sweep interrupt."""
        env = self.env
        # after the missing sample, tap sample k has tick t0 + k + 1
        first = tick - self.t0 - 1
        await top_jobs.StreamSetup(env).wait_captured(tick + WINDOW, timeout_cycles=CORE_PER_SAMPLE * (WINDOW + 4000))
        signature = await read_output_window(env, tick, WINDOW)
        tap_i, tap_q = self.tap_a
        gaps = flags(len(tap_i), 0, self.missing)
        estimate = seeded - LATENCY
        found = find_seed(tap_i, tap_q, gaps, table, estimate, SEARCH, OUTPUT_THRESH, first, WINDOW, signature)
        if found is None:
            return [f"{what}: no notch seed from sample {estimate - SEARCH} to {estimate + SEARCH} gives the design "
                    f"signature 0x{signature:08x}"]
        out_i, out_q, _ = engaged_output(tap_i, tap_q, gaps, table, found)
        freq = TONE_BIN / model_icm.SPECTRUM_POINTS
        depth = tone_db(top_tones.output_codes(out_i, out_q, OUTPUT_THRESH),
                        top_tones.output_codes(tap_i, tap_q, OUTPUT_THRESH), first, WINDOW, freq)
        self.tb._log.info("%s: notch seeded at tap sample %d (estimate %d), tone %.1f dB against the disengaged "
                          "stream", what, found, estimate, depth)
        if depth > -SUPPRESSED_DB:
            return [f"{what}: tone {depth:.1f} dB against the disengaged stream"]
        return []


async def arm_capture(env, stream, threshold, timeout_cycles=20000):
    """Capture of one stream armed again; returns the first tick of its session."""
    old_tag = await env.read("snap", "STATUS") >> 16
    await env.write("snap", "CTRL", 0)
    await env.write("snap", "THRESH", threshold)
    await env.write("snap", "CTRL", 1 | stream << 2)
    waited = 0
    while True:
        status = await env.read("snap", "STATUS")
        if status >> 16 != old_tag and (status >> 6 & 1) == stream:
            break
        assert waited < timeout_cycles, f"no capture session on stream {stream}"
        await env.cycles(100)
        waited += 100
    return await env.read("snap", "SESSION_TICK_LO") | (await env.read("snap", "SESSION_TICK_HI") & 0xFFFF) << 32


async def read_output_window(env, tick, length):
    # RD1_STATUS.ERR keeps the code of the last window that failed, which may be a sweep's, so the
    # window is judged by RD1_ERR, cleared before it
    await env.write("snap", "EVENTS", 1 << 2)
    count, signature, _ = await top_fe.reader1_window(env, tick, length)
    failed = await env.read("snap", "EVENTS") >> 2 & 1
    assert not failed and count == length, f"reader 1 window at tick {tick}: {count} samples, RD1_ERR {failed}"
    return signature


def engaged_output(tap_i, tap_q, gaps, table, seeded):
    """Stream output with the table's notches seeded and engaged before tap sample seeded."""
    chain = model_notch.NotchChain(NOTCH_SHIFT, NOTCH_STEP)
    out_i, out_q = np.array(tap_i), np.array(tap_q)
    out_i[seeded:], out_q[seeded:] = chain.run(tap_i[seeded:], tap_q[seeded:], gaps[seeded:],
                                               top_tones.notch_events(table, 0))
    return out_i, out_q, chain


def find_seed(tap_i, tap_q, gaps, table, estimate, span, threshold, first, length, signature):
    """Tap sample of the seed, nearest the estimate, whose notch chain gives the design's window."""
    for candidate in top_tones.nearest_first(estimate, span):
        out_i, out_q, _ = engaged_output(tap_i[:first + length], tap_q[:first + length], gaps[:first + length], table,
                                         candidate)
        codes = top_tones.output_codes(out_i[first:], out_q[first:], threshold)
        if top_fe.signature(*codes) == signature:
            return candidate
    return None


def tone_db(codes, reference, first, length, freq):
    part = slice(first, first + length)
    return 10 * np.log10(top_tones.code_tone_power(codes[0][part], codes[1][part], freq)
                         / top_tones.code_tone_power(reference[0][part], reference[1][part], freq))


@cocotb.test()
async def plain_gap_restarts_snapshot_sweep(tb):
    """A missing A sample while a snapshot sweep for the A table reads its window: table and notch kept,
    the window asked for again, and the repeated sweep and the stream output equal to the model."""
    gap = SWEEP + PROCESSING + 3000 + GAP_AFTER_START
    count = gap + SWEEP + 2 * PROCESSING + WINDOW + 6000
    bench = SnapshotGapBench(tb, count, gap, seed() + 71)
    await bench.start()
    env = bench.env
    seeded, problems = await bench.first_sweep()
    kept = [model_icm.Entry(**vars(entry)) for entry in bench.tables[0].entries]

    # the missing sample arrives while the second sweep reads
    model, before = await bench.second_sweep(gap)
    await env.wait_for(lambda: sample_now(env) > gap + 300, timeout_cycles=CORE_PER_SAMPLE * (GAP_AFTER_START + 2000))
    event = model.gap(0, flush=False, phase=model_icm.READING)
    assert (event.discarded, event.lost) == ("restarted", False) and model.tables[0].entries == kept
    problems += await state_problems(env, model, model.count + 1, model.enable, model.enable, "after the gap")
    if await env.read("fe", "A_GAP_COUNT") != 2:
        problems.append("the missing sample gave no gap on A")
    if await env.read("fe", "B_GAP_COUNT") != 1:
        problems.append("stream B, which is captured, restarted")

    # repeated sweep of the same window matches the kept entry
    end_problems, partial = await bench.second_sweep_end(model, before)
    problems += end_problems
    tb._log.info("reader 1 gave %s samples of the window before the gap, then the window again", partial)

    # the notch stayed engaged through the gap: an output window of A after the sweep
    t_a = await arm_capture(env, 0, OUTPUT_THRESH)
    problems += await bench.notch_problems(t_a + 1000, seeded, model.tables[0], "A output after the sweep")
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def flush_gap_restarts_snapshot_sweep(tb):
    """A new A_IF_FREQ while a snapshot sweep for the A table reads its window: the table is emptied with
    LOST_A, the window asked for again, and the repeated sweep fills the table as the model does."""
    gap = SWEEP + PROCESSING + 3000 + GAP_AFTER_START
    count = gap + SWEEP + 2 * PROCESSING + 4000
    bench = SnapshotGapBench(tb, count, None, seed() + 72)
    await bench.start()
    env = bench.env
    _, problems = await bench.first_sweep()

    # the IF write restarts A with the flush flag while the second sweep reads
    model, before = await bench.second_sweep(gap)
    await env.wait_for(lambda: sample_now(env) >= gap, timeout_cycles=CORE_PER_SAMPLE * (GAP_AFTER_START + 2000))
    await env.write("fe", "A_IF_FREQ", round(300e3 / FS * 2**32))
    await env.wait_for(lambda: sample_now(env) > gap + 300, timeout_cycles=CORE_PER_SAMPLE * 2000)
    event = model.gap(0, flush=True, phase=model_icm.READING)
    assert (event.discarded, event.lost) == ("restarted", True)
    problems += await state_problems(env, model, model.count + 1, model.enable, model.enable, "after the IF write")
    if await env.read("fe", "A_GAP_COUNT") != 2:
        problems.append("the IF write gave no gap on A")
    await top_tones.clear_icm_status(env)
    model.status = 0

    # the repeated sweep refills the emptied table
    end_problems, partial = await bench.second_sweep_end(model, before)
    problems += end_problems
    tb._log.info("reader 1 gave %s samples of the window before the IF write, then the window again", partial)
    assert model.seeds == [(0, 0)], f"model seeds {model.seeds}"
    assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def plain_gap_on_captured_stream_ends_snapshot_sweep(tb):
    """Capture and the snapshot sweeps on stream A: a missing A sample restarts the sweep and the capture
    session, so the repeated request ends with the reader's gap error. SNAP_ERR, the table and the notch kept."""
    gap = SWEEP + PROCESSING + 3000 + GAP_AFTER_START
    count = gap + WINDOW + 6000
    bench = SnapshotGapBench(tb, count, gap, seed() + 75, captured=0)
    await bench.start()
    env = bench.env
    seeded, problems = await bench.first_sweep()
    assert SECOND_WINDOW + SWEEP < seeded - SEARCH, "the second window holds samples after the seed"

    model, _ = await bench.second_sweep(gap)
    await env.wait_for(lambda: sample_now(env) > gap + 300, timeout_cycles=CORE_PER_SAMPLE * (GAP_AFTER_START + 2000))
    await env.write("snap", "THRESH", OUTPUT_THRESH)
    model.gap(0, flush=False, phase=model_icm.READING)
    model.reader_error()
    problems += await state_problems(env, model, model.count + 1, model.enable, model.enable, "after the gap")
    events = await env.read("snap", "EVENTS")
    error = await env.read("snap", "RD1_STATUS") >> 4 & 3
    if not events & 1 << 2 or error != 3:
        problems.append(f"snapshot EVENTS 0x{events:x} and RD1_STATUS.ERR {error}, expected RD1_ERR and the gap "
                        "error (3)")
    session = await top_jobs.StreamSetup(env).session_tick()
    if session != bench.t0 + gap + 1:
        problems.append(f"capture restarted at tick {session}, the gap sample has tick {bench.t0 + gap + 1}")

    problems += await bench.notch_problems(bench.t0 + gap + 1 + 2000, seeded, model.tables[0], "A output after the gap")
    assert not problems, "; ".join(problems[:8])


async def decimated_plain_gap(tb, rate, rng_seed):
    """A tone on stream A at a decimated rate, its notch engaged from a snapshot sweep of stream B at
    20.46 Msps (SNAP_STREAM = 0), a tap sweep of A running and a missing A sample. The A output before,
    at and after the gap against the model's notch chain."""
    ticks = top_jobs.TICKS_PER_SAMPLE[rate]
    rate_hz = FS / ticks
    freq = TONE_BIN / model_icm.SPECTRUM_POINTS
    gap = SWEEP + PROCESSING + 4000 + (DECIMATED_WINDOW + 600) * ticks
    count = gap + (2 * DECIMATED_WINDOW + 400) * ticks + 3000
    rng = np.random.default_rng(rng_seed)
    played_b = model_gen.front_end(top_tones.tone_source([model_gen.Tone(TONE_BIN * FS / 1024, TONE_POWER_DB)]), count,
                                   rng, bits=4)
    # The decimators keep one part in ticks of the noise, so the tone is set that much lower to stand as far
    # above the noise of the stream as at 20.46 Msps.
    tone_a = model_gen.Tone(TONE_BIN * rate_hz / 1024, TONE_POWER_DB - 10 * np.log10(ticks))
    played_a = model_gen.front_end(top_tones.tone_source([tone_a]), count, rng, bits=4, gaps=[(gap, 1)])
    tap_b = top_tones.tap_samples(played_b)
    b_thresh = snap_threshold(*tap_b)
    codes_b = top_tones.output_codes(*tap_b, b_thresh)

    env = TopEnv(tb)
    await env.start()
    await top_jobs.configure_front_end(env, 0, rate, 0)
    await top_jobs.configure_front_end(env, 1, top_jobs.RATE_20M, 0)
    await env.write("icm", "THRESH", top_tones.SNAP_THRESH)
    await env.write("icm", "NOTCH_CFG", top_tones.notch_cfg(shift=NOTCH_SHIFT, step=NOTCH_STEP, engage_a=True))
    await top_tones.enable_sweep_irq(env)
    t0 = await arm_capture_before_play(env, played_a, played_b, b_thresh)

    # model of stream A from the tick of its first line, which B's first sample gives
    out = model_fe.run_stream(played_a.i, played_a.q, played_a.mode, played_a.valid, rate, first_tick=t0)
    ticks_of = [int(tick) for tick in out.tick]
    gap_index = int(np.flatnonzero(out.gap)[1])
    assert out.tick[gap_index] > t0 + gap and not out.flush[gap_index], "model: the missing sample gives no plain gap"

    # snapshot sweep of B's first window for the A table
    sweeps = model_icm.SnapshotSweeps(*window_levels(codes_b, 0), top_tones.LOG2K, top_tones.SNAP_THRESH, 0)
    assert [b for b, _ in sweeps.found.peaks] == [TONE_BIN], f"model peaks {sweeps.found.peaks}"
    sweeps.start()
    before = await start_snapshot_sweep(env, t0)
    done = await sweep_done(tb, env, SWEEP + PROCESSING + 10000, "for the snapshot sweep")
    sweeps.finish()
    problems, _ = await reader_problems(env, before, codes_b, 0, 1)
    problems += await state_problems(env, sweeps, sweeps.count, sweeps.enable, sweeps.enable, "snapshot sweep")
    table = sweeps.tables[0]
    estimate = int(np.searchsorted(out.tick, t0 + done - LATENCY))
    await top_tones.clear_icm_status(env)

    # tap sweeps of A, and capture of A's output
    await env.write("icm", "CTRL", top_tones.ctrl_word(True, top_tones.SOURCE_TAP_A))
    sweep_start = int(np.searchsorted(out.tick, t0 + sample_now(env)))
    settled = engaged_output(out.i, out.q, out.gap, table, estimate)
    threshold = snap_threshold(settled[0][estimate + 500:], settled[1][estimate + 500:])
    t_a = await arm_capture(env, 0, threshold)
    before_first = int(np.searchsorted(out.tick, t_a)) + 100
    stream = top_jobs.StreamSetup(env)
    await stream.wait_captured(ticks_of[before_first + DECIMATED_WINDOW - 1],
                               timeout_cycles=CORE_PER_SAMPLE * ticks * (DECIMATED_WINDOW + 1000))
    signatures = {"before": await read_output_window(env, ticks_of[before_first], DECIMATED_WINDOW)}
    assert sample_now(env) < gap, "the gap arrived before the window ahead of it was read"

    # the gap: table, status and notch kept, the tap sweep of A restarted
    await env.wait_for(lambda: sample_now(env) > gap + 20 * ticks, timeout_cycles=CORE_PER_SAMPLE * 20000 * ticks)
    model = model_icm.TapSweeps(top_tones.LOG2K, top_tones.TAP_THRESH, tables=sweeps.tables)
    part = slice(sweep_start, gap_index + 1)
    model.run(out.i[part], out.q[part], out.gap[part], flush=out.flush[part])
    assert [(g.index + sweep_start, g.discarded, g.lost) for g in model.gaps] == [(gap_index, "restarted", False)]
    sweeps.status = 0
    problems += await state_problems(env, sweeps, sweeps.count + len(model.results), True, True, "after the gap")
    if await env.read("fe", "A_GAP_COUNT") != 2:
        problems.append("the missing sample gave no gap on A")
    session = await stream.session_tick()
    if session != ticks_of[gap_index]:
        problems.append(f"capture restarted at tick {session}, the model's gap sample has tick {ticks_of[gap_index]}")
    notch_hz = top_tones.freq_hz(await env.read("icm", "A_NOTCH_FREQ0"), rate_hz)
    if abs(notch_hz - freq * rate_hz) > rate_hz / 4096:
        problems.append(f"notch 0 at {notch_hz:.0f} Hz after the gap, tone at {freq * rate_hz:.0f} Hz")

    # windows at and after the gap
    after_first = gap_index + DECIMATED_WINDOW
    await stream.wait_captured(ticks_of[after_first + DECIMATED_WINDOW - 1],
                               timeout_cycles=CORE_PER_SAMPLE * ticks * (2 * DECIMATED_WINDOW + 1000))
    signatures["during"] = await read_output_window(env, ticks_of[gap_index], DECIMATED_WINDOW)
    signatures["after"] = await read_output_window(env, ticks_of[after_first], DECIMATED_WINDOW)

    seeded = find_seed(out.i, out.q, out.gap, table, estimate, DECIMATED_SEARCH, threshold, before_first,
                       DECIMATED_WINDOW, signatures["before"])
    if seeded is None:
        problems.append(f"before window: no notch seed from sample {estimate - DECIMATED_SEARCH} to "
                        f"{estimate + DECIMATED_SEARCH} gives the design signature 0x{signatures['before']:08x}")
        seeded = estimate
    out_i, out_q, _ = engaged_output(out.i, out.q, out.gap, table, seeded)
    on_codes = top_tones.output_codes(out_i, out_q, threshold)
    off_codes = top_tones.output_codes(out.i, out.q, threshold)
    depths = []
    for name, first in (("before", before_first), ("during", gap_index), ("after", after_first)):
        part = slice(first, first + DECIMATED_WINDOW)
        expected = top_fe.signature(on_codes[0][part], on_codes[1][part])
        if signatures[name] != expected:
            problems.append(f"{name} window: design signature 0x{signatures[name]:08x}, engaged model 0x{expected:08x}")
            continue
        depth = tone_db(on_codes, off_codes, first, DECIMATED_WINDOW, freq)
        depths.append(f"{name} {depth:.1f} dB")
        if depth > -SUPPRESSED_DB:
            problems.append(f"{name} window: tone {depth:.1f} dB against the disengaged stream")
    tb._log.info("rate %.3f Msps, seed at A sample %d (estimate %d), gap sample %d, tone against the disengaged "
                 "stream: %s", rate_hz / 1e6, seeded, estimate, gap_index, "; ".join(depths))
    assert not problems, "; ".join(problems[:8])


async def arm_capture_before_play(env, played_a, played_b, threshold):
    """Capture of stream B armed, both streams played; returns the tick of their first line."""
    stream = top_jobs.StreamSetup(env, stream=1)
    await stream.start_capture(threshold=threshold)
    await stream.play_samples(played_a, played_b)
    await env.cycles(CORE_PER_SAMPLE * (top_jobs.LEAD_IN + 64))
    return await stream.session_tick()


@cocotb.test()
async def plain_gap_keeps_notch_at_4m(tb):
    """Stream A at 4.092 Msps: the notch keeps the tone out of the output before, at and after a missing sample."""
    await decimated_plain_gap(tb, top_jobs.RATE_4M, seed() + 73)


@cocotb.test()
async def plain_gap_keeps_notch_at_2m(tb):
    """Stream A at 2.046 Msps: the notch keeps the tone out of the output before, at and after a missing sample."""
    await decimated_plain_gap(tb, top_jobs.RATE_2M, seed() + 74)

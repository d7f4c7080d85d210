"""Interference monitor helpers of the top bench: sweeps, tone tables and their model."""
import copy

import numpy as np
from cocotb.triggers import First, RisingEdge, Timer

import top_fe
import top_jobs
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from mgn_model import notch as model_notch
from top_env import CORE_PERIOD_PS

SOURCE_TAP_A = 0
SOURCE_TAP_B = 1
SOURCE_SNAP = 2
SOURCE_NONE = 3
LOG2K = 10
# snapshot levels are +-1 and +-3, so sweeps of them want a threshold far below the reset value
SNAP_THRESH = 1 << 16
TAP_THRESH = 1 << 22

STATUS_NEW_A = 1 << 0
STATUS_LOST_A = 1 << 1
STATUS_NEW_B = 1 << 2
STATUS_LOST_B = 1 << 3
STATUS_SWEEP = 1 << 4
IRQ_ICM = 1 << 10


def ctrl_word(enable, source, log2k=LOG2K, snap_stream=0):
    return int(enable) | source << 1 | snap_stream << 3 | log2k << 4


def tone_cfg(match=1, age_max=2):
    return match | age_max << 8


def notch_cfg(shift=6, step=12, engage_a=False, freeze_a=False, engage_b=False, freeze_b=False):
    return shift | step << 4 | int(engage_a) << 16 | int(engage_b) << 17 | int(freeze_a) << 18 | int(freeze_b) << 19


def tone_words(table):
    """Expected register words of a stream's table: (freq, power, info) per entry."""
    return [(entry.freq, entry.power, int(entry.valid) | entry.age << 8 | entry.bin << 16) for entry in table.entries]


async def read_table(env, stream="A"):
    words = []
    for t in range(model_icm.TONES):
        words.append((await env.read("icm", f"{stream}_TONE_FREQ{t}"), await env.read("icm", f"{stream}_TONE_POWER{t}"),
                      await env.read("icm", f"{stream}_TONE_INFO{t}")))
    return words


async def wait_sweeps(env, count, timeout_cycles):
    waited = 0
    while await env.read("icm", "SWEEP_COUNT") < count:
        assert waited < timeout_cycles, f"fewer than {count} sweeps in {timeout_cycles} cycles"
        await env.cycles(1000)
        waited += 1000


async def snapshot_sweep(bench, offset, log2k=LOG2K, thresh=SNAP_THRESH):
    """One sweep from snapshot reader 1 at capture sample offset; returns the model sweep."""
    env = bench.env
    tick = bench.t0 + offset
    await env.write("snap", "RD1_CTRL", 0)
    await env.write("icm", "THRESH", thresh)
    await env.write("icm", "SNAP_TICK_LO", tick & 0xFFFFFFFF)
    await env.write("icm", "SNAP_TICK_HI", tick >> 32)
    before = await env.read("icm", "SWEEP_COUNT")
    # RD1_COUNT and RD1_SIG run on from the last register START, so the window is checked as a continuation
    count_before = await env.read("snap", "RD1_COUNT")
    signature_before = await env.read("snap", "RD1_SIG")
    await env.write("icm", "CTRL", ctrl_word(True, SOURCE_SNAP, log2k))
    length = model_icm.sweep_length(log2k)
    await wait_sweeps(env, before + 1, timeout_cycles=4 * length + 100000)
    levels_i = model_gen.snap_level(bench.codes_i[offset:offset + length])
    levels_q = model_gen.snap_level(bench.codes_q[offset:offset + length])
    expected = model_icm.sweep(levels_i, levels_q, log2k, thresh)
    count = await env.read("snap", "RD1_COUNT") - count_before
    signature = await env.read("snap", "RD1_SIG")
    window = continued_signature(signature_before, bench.codes_i[offset:offset + length],
                                 bench.codes_q[offset:offset + length])
    return expected, (count, signature, length, window)


def continued_signature(start, i_codes, q_codes):
    """Reader 1 signature after these samples, from the value it held before them."""
    signature = start
    for i, q in zip(np.asarray(i_codes, dtype=np.int64).tolist(), np.asarray(q_codes, dtype=np.int64).tolist()):
        signature = ((signature << 4) | (signature >> 28)) & 0xFFFFFFFF
        signature ^= q << 2 | i
    return signature


def sweep_info(expected, source):
    return expected.shift | len(expected.peaks) << 8 | source << 16


def table_problems(seen, table, stream="A"):
    problems = []
    for t, (got, want) in enumerate(zip(seen, tone_words(table))):
        if got != want:
            problems.append(f"{stream} entry {t}: design freq 0x{got[0]:08x} power {got[1]} info 0x{got[2]:x}, "
                            f"model freq 0x{want[0]:08x} power {want[1]} info 0x{want[2]:x}")
    return problems


async def check_sweep(env, expected, table, source, reader=None, stream="A"):
    """SWEEP_INFO, the stream's table and reader 1's window against the model."""
    problems = []
    info = await env.read("icm", "SWEEP_INFO")
    model_info = sweep_info(expected, source)
    if info & 0x3071F != model_info:
        problems.append(f"SWEEP_INFO 0x{info:x}, model 0x{model_info:x} (peaks {expected.peaks})")
    problems += table_problems(await read_table(env, stream), table, stream)
    if reader is not None:
        count, signature, length, window = reader
        if count != length or signature != window:
            problems.append(f"reader 1 gave {count} samples with signature 0x{signature:08x}, the sweep window is "
                            f"{length} samples with 0x{window:08x}")
    return problems


async def capture(bench, source, count, rng_seed, bits=2, step=None):
    """JobBench.capture for any generator stream: reset, stream A at 20.46 Msps, play and capture."""
    env = bench.env
    await env.start()
    await bench.fw.setup_ring()
    await bench.stream.configure(rate=top_jobs.RATE_20M)
    played = model_gen.front_end(source, count, np.random.default_rng(rng_seed), bits=bits, step=step)
    await bench.stream.start_capture()
    await bench.stream.play_samples(played)
    bench.codes_i, bench.codes_q = top_fe.snapshot_codes(played, bench.stream.threshold)
    await env.cycles(3 * (top_jobs.LEAD_IN + 64))
    bench.t0 = await bench.stream.session_tick()
    return played


def tap_samples(played):
    """Notch input of stream A: the 8-bit rate-select output for the played samples."""
    return top_fe.stream_output(played)


def tone_source(tones, satellites=(), rate=model_gen.FS_FE):
    return model_gen.Stream(rate=rate, satellites=list(satellites), tones=list(tones))


def freq_hz(word, rate_hz=model_gen.FS_FE):
    value = word - (1 << 32) if word >> 31 else word
    return value / 2.0**32 * rate_hz


def played_front_end(stream, count, seed, bits=4):
    return model_gen.front_end(stream, count, np.random.default_rng(seed), bits=bits)


RATE = top_jobs.RATE_20M


# interrupt-driven sweeps

async def enable_sweep_irq(env):
    await env.write("icm", "IRQ_EN", STATUS_SWEEP)
    await env.write("ctl", "IRQ_ENABLE", IRQ_ICM)


async def wait_irq(tb, timeout_cycles):
    """True once irq is high, False after timeout_cycles without it."""
    if int(tb.irq.value):
        return True
    deadline = Timer(timeout_cycles * CORE_PERIOD_PS, "ps")
    return await First(RisingEdge(tb.irq), deadline) is not deadline


async def clear_icm_status(env):
    await env.write("icm", "STATUS", 0x7F)
    await env.write("ctl", "IRQ_STATUS", 0x3FF)


def find_sweep_start(tap_i, tap_q, candidates, words, info, table, source, log2k=LOG2K, thresh=TAP_THRESH):
    """First candidate start whose model sweep gives the design's table words and SWEEP_INFO.

    Returns (start, sweep, updated copy of table, new, lost), or None when no candidate fits.
    """
    length = model_icm.sweep_length(log2k)
    for start in candidates:
        if start < 0 or start + length > len(tap_i):
            continue
        found = model_icm.sweep(tap_i[start:start + length], tap_q[start:start + length], log2k, thresh)
        if info & 0x3071F != sweep_info(found, source):
            continue
        trial = copy.deepcopy(table)
        new, lost, _ = trial.update(found.peaks)
        if tone_words(trial) == words:
            return start, found, trial, new, lost
    return None


def nearest_first(estimate, span):
    return sorted(range(estimate - span, estimate + span + 1), key=lambda n: (abs(n - estimate), n))


# stream output through the snapshot

def notch_events(table, index):
    """Seed and engage of every valid entry's notch before tap sample index."""
    return {index: [call for t, entry in enumerate(table.entries) if entry.valid
                    for call in (("seed", t, entry.freq), ("engage", t, True))]}


def output_codes(out_i, out_q, threshold):
    return model_gen.snap_quantize(np.asarray(out_i), threshold), model_gen.snap_quantize(np.asarray(out_q), threshold)


def code_tone_power(i_codes, q_codes, freq):
    """Tone power in snapshot levels (+-1, +-3) at freq, cycles per sample."""
    return model_notch.tone_power(model_gen.snap_level(i_codes), model_gen.snap_level(q_codes), freq)


def slice_samples(played, first, last=None):
    return model_gen.FrontEndSamples(played.i[first:last], played.q[first:last], played.mode[first:last],
                                     played.valid[first:last])

"""Interference monitor helpers of the top bench: sweeps, tone tables and their model."""
import numpy as np

import top_fe
import top_jobs
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm

SOURCE_TAP_A = 0
SOURCE_SNAP = 2
SOURCE_NONE = 3
LOG2K = 10
# snapshot levels are +-1 and +-3, so sweeps of them want a threshold far below the reset value
SNAP_THRESH = 1 << 16
TAP_THRESH = 1 << 22


def ctrl_word(enable, source, log2k=LOG2K, snap_stream=0):
    return int(enable) | source << 1 | snap_stream << 3 | log2k << 4


def tone_cfg(match=1, age_max=2):
    return match | age_max << 8


def notch_cfg(shift=6, step=12, engage_a=False, freeze_a=False):
    return shift | step << 4 | int(engage_a) << 16 | int(freeze_a) << 18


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


async def check_sweep(env, expected, table, source, reader=None):
    """SWEEP_INFO, the stream A table and reader 1's window against the model."""
    problems = []
    info = await env.read("icm", "SWEEP_INFO")
    model_info = expected.shift | len(expected.peaks) << 8 | source << 16
    if info & 0x3071F != model_info:
        problems.append(f"SWEEP_INFO 0x{info:x}, model 0x{model_info:x} (peaks {expected.peaks})")
    seen = await read_table(env)
    model = tone_words(table)
    for t, (got, want) in enumerate(zip(seen, model)):
        if got != want:
            problems.append(f"A entry {t}: design freq 0x{got[0]:08x} power {got[1]} info 0x{got[2]:x}, "
                            f"model freq 0x{want[0]:08x} power {want[1]} info 0x{want[2]:x}")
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

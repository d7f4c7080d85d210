#!/usr/bin/env python3
"""C/N0 of the symbol-dump test's channels (4 and 10 ms, 255-chip codes at 2.046 Msps) on the bit-accurate model."""
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np
from scipy import special

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import boc, fe, lpa, trk, trkloop, trksig  # noqa: E402

RATE = trksig.RATE_2M
RATE_HZ = trksig.TICK_HZ / 10
LENGTH = 255
MEM_BASE = 0x0400
CHANNELS = ((2, 4), (3, 10))
START_TICK = 1009


def window_bias_db(window):
    """Mean of a window's estimate in dB above the per-dump SNR, for Gaussian noise at high SNR.

    The noise term of the ratio has 2(W - 1) degrees of freedom, so the estimate is
    SNR × W / (W - 1) / X with X a chi-square of 2(W - 1) degrees over its mean.
    """
    k = window - 1
    return 10 * math.log10(window / k) + 10 / math.log(10) * (math.log(k) - special.digamma(k))


def window_spread_db(window):
    """Standard deviation of one window's estimate in dB, same conditions."""
    return 10 / math.log(10) * math.sqrt(special.polygamma(1, window - 1))


def channel_config(channel, ms, code):
    memory = boc.Memory()
    memory.load(MEM_BASE + 16 * channel, code)
    fields = boc.memory_fields(LENGTH, MEM_BASE + 16 * channel, boc_k=0)
    return trk.ChannelConfig(fields=fields, memory=memory, dump_ms=1, epoch_ms=ms, spacing_el=32, spacing_v=128)


def bench_signals(seed, cn0_dbhz=45.0):
    """The signals of symbol_dumps_4_and_10_ms for a seed, drawn in the bench's order, and its generator after them."""
    rng = np.random.default_rng(seed * 11 + 6)
    made = []
    for channel, ms in CHANNELS:
        code = boc.random_chips(LENGTH, seed * 31 + channel)
        signal = trksig.memory_code(code, boc_k=0, chip_rate=LENGTH / (ms * 1e-3), cn0_dbhz=cn0_dbhz,
                                    doppler=float(rng.uniform(-2000, 2000)), code_phase=float(rng.uniform(0, LENGTH)),
                                    carrier_phase=float(rng.random()))
        signal.doppler = float(rng.uniform(-500, 500))
        made.append((channel, ms, channel_config(channel, ms, code), signal))
    return made, rng


def channel_dumps(stream, config, signal, start_tick=START_TICK, delay_ticks=0):
    start = trk.start_for(signal, start_tick - delay_ticks, RATE_HZ)
    start.tick = start_tick
    return trk.Channel(config, start).run(stream).dumps


def estimates(channel, dumps, ms, log2w):
    """CN0 in dB-Hz of every window the model's loop assist closes under OVERRIDE, and the count of prompt
    values clipped at their window's shift."""
    settings = lpa.Settings(cn_log2w=log2w)
    assist = lpa.LoopAssist(settings)
    assist.override = 1 << channel
    windows, saturated = [], 0
    for dump in dumps:
        state = assist.state[channel]
        if state.cn_count:
            saturated += sum(not lpa.LOW15 <= (v >> state.cn_shift) <= lpa.HIGH15 for v in dump.sums[4:6])
        closing = state.cn_count == settings.window - 1
        assist.handle(trkloop.BusDump.from_sums(channel, dump, epoch_ms=ms), 1)
        if closing:
            windows.append(assist.state[channel].cn0 / 256)
    return windows, saturated


def reference(signals, channel, ms, config, signal, runs=12, seconds=0.35, seed=0, delay_ticks=0):
    """C/N0 at the correlators of one channel, with all these signals on its stream, and the estimates there.

    Every run has fresh noise on the same signals. The mean prompt of a run is the
    signal and the complex spread around it the noise, so the other codes'
    cross-correlation counts as noise, as it does for the estimator. Returns the
    C/N0 in dB-Hz, the CN0 of every window of 4 and of 32 dumps, and the saturated
    prompt values.
    """
    rng = np.random.default_rng(seed)
    power = noise = 0.0
    short, long, saturated = [], [], 0
    for _ in range(runs):
        ports, _ = trksig.port_samples(signals, int(seconds * trksig.TICK_HZ), rng, bits=4)
        stream = fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, RATE)
        dumps = channel_dumps(stream, config, signal, delay_ticks=delay_ticks)
        prompts = np.array([complex(d.sums[4], d.sums[5]) for d in dumps])
        power += abs(prompts.mean()) ** 2
        noise += np.mean(np.abs(prompts - prompts.mean()) ** 2) * len(prompts) / (len(prompts) - 1)
        for log2w, found in ((2, short), (5, long)):
            windows, count = estimates(channel, dumps, ms, log2w)
            found += windows
            saturated += count
    return dict(correlators=10 * math.log10(power / noise / (ms * 1e-3)), short=short, long=long,
                saturated=saturated)


def trial(task):
    """One seed of the test: its own 55 ms stimulus read as the test reads it, and the reference for each channel
    with both signals on the stream, each alone, and each alone with the start on the filtered code."""
    seed, runs, seconds = task
    made, rng = bench_signals(seed)
    everything = [m[3] for m in made]
    ports, _ = trksig.port_samples(everything, int(0.055 * trksig.TICK_HZ), rng, bits=4)
    stream = fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, RATE)
    rows = []
    for channel, ms, config, signal in made:
        test_windows, _ = estimates(channel, channel_dumps(stream, config, signal), ms, 2)
        row = dict(seed=seed, ms=ms, test=test_windows)
        for name, signals, delay in (("both", everything, 0), ("alone", [signal], 0),
                                     ("filtered code", [signal], fe.GROUP_DELAY_TICKS[RATE])):
            row[name] = reference(signals, channel, ms, config, signal, runs, seconds, seed=1000 + seed,
                                  delay_ticks=delay)
        rows.append(row)
    return rows


def boc_filter_loss_db(rate, boc_k):
    """Loss of a 1.023 Mcps code through the decimation filters, replica unfiltered, on the ideal tick grid.

    A long random code is sampled at 20.46 Msps, filtered with the model's taps and
    decimated. The prompt replica is taken at the filter's group delay. The noise of
    the correlation follows from the filtered noise's autocorrelation at the output rate.
    """
    rng = np.random.default_rng(5)
    chips = 1 - 2 * rng.integers(0, 2, 20_000).astype(np.float64)
    ticks = np.arange(int(len(chips) * trksig.TICK_HZ / 1.023e6) - 200)
    position = ticks * 1.023e6 / trksig.TICK_HZ
    whole = np.floor(position).astype(np.int64)
    wave = chips[whole]
    if boc_k:
        wave = wave * boc.spreading(whole, position - whole, boc_k, False, None, True).real
    taps = np.array([1.0])
    decimation = trksig.RATE_DECIMATION[rate]
    if decimation > 1:
        taps = fe.CIC_TAPS.astype(np.float64)
    if decimation > 5:
        half = fe.HALF_BAND_TAPS.astype(np.float64)
        spread = np.zeros(5 * (len(half) - 1) + 1)
        spread[::5] = half
        taps = np.convolve(taps, spread)
    taps = taps / taps.sum()
    delay = fe.GROUP_DELAY_TICKS[rate]
    filtered = np.convolve(wave, taps)[:len(wave)]
    picks = np.arange(delay + 200, len(wave) - 200, decimation)
    replica = wave[picks - delay]
    signal = np.dot(filtered[picks], replica)
    reach = (len(taps) - 1) // decimation
    lags = np.arange(-reach, reach + 1)
    autocorrelation = [np.dot(taps[:len(taps) - abs(l) * decimation], taps[abs(l) * decimation:]) for l in lags]
    noise = sum(a * np.dot(replica[max(0, -l):len(replica) - max(0, l)], replica[max(0, l):len(replica) + min(0, l)])
                for l, a in zip(lags, autocorrelation))
    # against one correlation per tick at 20.46 Msps of the unfiltered signal in unit noise
    ideal = len(picks) * decimation
    return 10 * math.log10(signal**2 / noise / ideal)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=6, help="test seeds 1 to this")
    parser.add_argument("--runs", type=int, default=12, help="runs of fresh noise per reference")
    parser.add_argument("--seconds", type=float, default=0.35, help="length of each run")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    started = time.time()
    tasks = [(seed, args.runs, args.seconds) for seed in range(1, args.seeds + 1)]
    with multiprocessing.Pool(args.jobs) as pool:
        rows = [r for result in pool.map(trial, tasks) for r in result]
    print(f"symbol_dumps_4_and_10_ms signals of seeds 1 to {args.seeds} at 45 dB-Hz, references from {args.runs} runs "
          f"of {args.seconds} s each, {time.time() - started:.0f} s")

    print("Windows of W dumps, mean above the C/N0 at the correlators and spread of one window (dB), from theory "
          "(Gaussian noise, high SNR):")
    for window in (4, 32):
        print(f"  W = {window:2d}: {window_bias_db(window):+.2f} ±{window_spread_db(window):.2f}")

    print("C/N0 at the correlators against 45 dB-Hz, and the mean estimate against it (dB), each channel with both "
          "signals on the stream, alone, and alone with its start on the filtered code:")
    print("seed dump  both    alone   filtered   W=4 both  W=32 both  W=32 alone  saturated  test windows (dB-Hz)"
          "            test mean against")
    print(f"{'':70s}45 dB-Hz  both + W=4 bias")
    for r in rows:
        both, alone, filtered = r["both"], r["alone"], r["filtered code"]
        expected = both["correlators"] + window_bias_db(4)
        print(f"{r['seed']:3d} {r['ms']:3d} ms {both['correlators'] - 45:+6.2f}  {alone['correlators'] - 45:+6.2f}  "
              f"{filtered['correlators'] - 45:+6.2f}     {np.mean(both['short']) - both['correlators']:+6.2f}    "
              f"{np.mean(both['long']) - both['correlators']:+6.2f}     {np.mean(alone['long']) - alone['correlators']:+6.2f}"
              f"      {both['saturated'] + alone['saturated']:5d}     "
              f"{str([round(x, 1) for x in r['test']]):24s} {np.mean(r['test']) - 45:+6.2f}  "
              f"{np.mean(r['test']) - expected:+6.2f}")
    for ms in sorted({r["ms"] for r in rows}):
        mine = [r for r in rows if r["ms"] == ms]
        columns = [np.mean([r[name]["correlators"] for r in mine]) - 45 for name in ("both", "alone", "filtered code")]
        print(f"mean {ms:2d} ms {columns[0]:+6.2f}  {columns[1]:+6.2f}  {columns[2]:+6.2f}")

    print("Loss of a 1.023 Mcps code through the decimation filters against 20.46 Msps (dB):")
    for rate, name in ((trksig.RATE_4M, "4.092 Msps"), (trksig.RATE_2M, "2.046 Msps")):
        print(f"  {name}: BPSK {boc_filter_loss_db(rate, 0):+.2f}, BOC(1,1) {boc_filter_loss_db(rate, 2):+.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

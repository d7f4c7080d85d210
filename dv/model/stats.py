#!/usr/bin/env python3
"""Statistical targets of the bit-accurate layer."""
import argparse
import dataclasses
import multiprocessing
import pathlib
import sys
import time

import numpy as np
from scipy.optimize import curve_fit

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import det, firmware, floatmodel, job, scenario  # noqa: E402

DRIFTS = (0.0, 25.0, 50.0, 100.0, 300.0)
LAYER_TOLERANCE_DB = 0.5
GAIN_TOLERANCE_DB = 0.5
SINC_TOLERANCE_DB = 1.0
SINC_RANGE_DB = 10.0
SINC_STEP_HZ = 50.0
SINC_LAST_HZ = 1500.0

# C/A at 2.046 Msps, 2048 points, three 1 kHz bins around the signal
LAYER_CN0 = 25.0
LAYER_PASSES = 400
LAYER_BINS = dict(nrot=3, rot_first=-1)
SIGNAL_BIN = 1

# Keep the sweep at 47 dB-Hz. A stronger signal through the 2-bit snapshot lifts the
# noise of the other bins and compresses the PSNR near the peak, which bends the curve.
SINC_CN0 = 47.0
SINC_SCALE = firmware.scale_word(0x7FF, 0x0AA)
NULL_WINDOW = 0.25


def db(ratio):
    return 10.0 * np.log10(ratio) if ratio > 0 else -np.inf


def signal_point(setup, stream):
    """Point of the clean correlation peak in the signal's bin.

    C/A at 2046 samples per 2048 points splits the peak over two cells by a different
    share in every trial, so we take the larger one from a noise-free copy rather than
    from the noisy grid, which would favour whichever cell the noise lifted.
    """
    clean = dataclasses.replace(stream, noise=False)
    single = dataclasses.replace(setup, passes=1)
    desc = single.descriptor()
    _, _, samples = floatmodel.snapshot_samples(clean, desc, np.random.default_rng(0))
    grids, points, _ = floatmodel.run(desc, samples, detectors=("coherent",))
    return int(points[np.argmax(grids["coherent"][0, SIGNAL_BIN])])


def layer_trial(task):
    """One C/A job on both layers. PSNR in dB at the peak, and the linear ratio at the signal's cell."""
    seed, drift = task
    setup, code, chip_rate = scenario.ca_job(1, passes=LAYER_PASSES, detector=firmware.DET_PCND, dump=True,
                                             **LAYER_BINS)
    rng = np.random.default_rng(seed)
    stream, _ = scenario.signal(setup, code, chip_rate, rng, LAYER_CN0, drift=drift)
    point = signal_point(setup, stream)
    desc = setup.descriptor()
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    cell = (0, SIGNAL_BIN, point)
    excl = (setup.excl_points, setup.excl_bins)
    out = {}

    # floating-point layer
    grids, points, fjob = floatmodel.run(desc, samples, detectors=("pcnd", "pcdd", "pcdd_real"))
    for name, grid in grids.items():
        out[("float", name, "peak")] = floatmodel.psnr(grid, points, fjob.n, *excl)[0]
        out[("float", name, "cell")] = floatmodel.psnr(grid, points, fjob.n, *excl, cell)[2]

    # bit-accurate layer: one engine run feeds PCND and both PCDD statistics, each
    # judged on the block's own write-back values and its report's PSNR
    engine = job.engine(desc, i_codes, q_codes)
    for name, detector, pcdd_real in (("pcnd", firmware.DET_PCND, False), ("pcdd", firmware.DET_PCDD, False),
                                      ("pcdd_real", firmware.DET_PCDD, True)):
        words = dataclasses.replace(setup, detector=detector, pcdd_real=pcdd_real).descriptor()
        run = job.accumulate(words, engine)
        report = firmware.report_fields(run.report)
        grid = run.grid.statistics(run.grid.sr, run.grid.si)
        out[("bit", name, "peak")] = report["psnr"] / 256.0
        out[("grid_sat", name)] = report["grid_sat_count"]
        out[("fft_sat", name)] = report["fft_sat_count"]
        out[("bit", name, "cell")] = floatmodel.psnr(grid, points, fjob.n, *excl, cell)[2]
    return drift, out


def sinc_trial(task):
    """One coherent block of the 255-chip test code; the ratio at the signal's own cell."""
    periods, offset, seed = task
    setup, code, chip_rate = scenario.aligned_test255(p=periods, detector=firmware.DET_COH, scale=SINC_SCALE,
                                                      **LAYER_BINS)
    rng = np.random.default_rng(seed)
    stream, point = scenario.signal(setup, code, chip_rate, rng, SINC_CN0, doppler=offset)
    desc = setup.descriptor()
    i_codes, q_codes, _ = floatmodel.snapshot_samples(stream, desc, rng)

    # the grid alone, without the peak search, is all this needs
    engine = job.engine(desc, i_codes, q_codes)
    grid = det.Grid(det.DetConfig.from_descriptor(desc))
    for block, b, frame in engine.frames:
        grid.frame(frame.re, frame.im, frame.idx, frame.exp, block.pass_index, block.plane, b, block.last_pass)
    values = grid.statistics(grid.sr, grid.si)
    points = np.arange(setup.n)
    excl = (setup.excl_points, setup.excl_bins)
    cell = floatmodel.psnr(values, points, setup.n, *excl, (0, SIGNAL_BIN, point))[2]
    peak = floatmodel.psnr(values, points, setup.n, *excl)[2]
    return periods, offset, cell, peak, (engine.fft_sat_count, grid.sat_count)


def layers(pool, trials, drifts=DRIFTS):
    started = time.time()
    tasks = [(seed, drift) for drift in drifts for seed in range(trials)]
    runs = {drift: [] for drift in drifts}
    for drift, out in pool.imap_unordered(layer_trial, tasks):
        runs[drift].append(out)

    print(f"Bit-accurate against floating-point layer: C/A, {LAYER_CN0:.0f} dB-Hz, 1 ms blocks, "
          f"{LAYER_PASSES} passes, {trials} trials per drift")
    print(f"  {'drift':>9} {'statistic':>16} {'float dB':>9} {'bit dB':>8} {'diff dB':>8} {'grid sat':>9} {'FFT sat':>8}")
    ok = True
    worst = 0.0
    for drift in drifts:
        for name, label in (("pcnd", "PCND"), ("pcdd", "PCDD |sum|"), ("pcdd_real", "PCDD Re{sum}")):
            floating = float(np.mean([r[("float", name, "peak")] for r in runs[drift]]))
            bit = float(np.mean([r[("bit", name, "peak")] for r in runs[drift]]))
            grid_sat = sum(r.get(("grid_sat", name), 0) for r in runs[drift])
            fft_sat = sum(r.get(("fft_sat", name), 0) for r in runs[drift])
            miss = abs(bit - floating) > LAYER_TOLERANCE_DB
            ok &= not miss
            worst = max(worst, abs(bit - floating))
            flag = "  MISS" if miss else ""
            sat_text = f"{grid_sat:9d} {fft_sat:8d}"
            print(f"  {drift:5.0f} Hz/s {label:>16} {floating:9.2f} {bit:8.2f} {bit - floating:8.2f} {sat_text}{flag}")
    print(f"  largest difference {worst:.2f} dB (target {LAYER_TOLERANCE_DB} dB): {'PASS' if ok else 'FAIL'}")

    # gain at the signal's own cell, from the drift-free runs
    passes = LAYER_PASSES
    document = db(np.sqrt(2.0 * (passes - 1) / passes))
    zero = runs[0.0]

    def gain(layer, name, where):
        if where == "cell":
            pcnd = db(np.mean([r[(layer, "pcnd", "cell")] for r in zero]))
            other = db(np.mean([r[(layer, name, "cell")] for r in zero]))
        else:
            pcnd = float(np.mean([r[(layer, "pcnd", "peak")] for r in zero]))
            other = float(np.mean([r[(layer, name, "peak")] for r in zero]))
        return other - pcnd

    print(f"PCND-to-PCDD gain at 0 Hz/s, document's loss factors sqrt(2 Nr) / (Nr / sqrt(Nr - 1)) = "
          f"{document:.2f} dB")
    print(f"  {'statistic':>16} {'taken at':>14} {'bit dB':>7} {'float dB':>9}")
    judged_gain = gain("bit", "pcdd_real", "cell")
    for name, label in (("pcdd_real", "PCDD Re{sum}"), ("pcdd", "PCDD |sum|")):
        for where, place in (("cell", "signal cell"), ("peak", "largest cell")):
            value = gain("bit", name, where)
            note = ""
            if name == "pcdd_real" and where == "cell":
                note = "  judged " + ("PASS" if abs(value - document) <= GAIN_TOLERANCE_DB else "MISS")
            print(f"  {label:>16} {place:>14} {value:7.2f} {gain('float', name, where):9.2f}{note}")
    gain_ok = abs(judged_gain - document) <= GAIN_TOLERANCE_DB
    print(f"  gain {judged_gain:.2f} dB against {document:.2f} dB (target {GAIN_TOLERANCE_DB} dB): "
          f"{'PASS' if gain_ok else 'FAIL'}")
    print(f"  ({time.time() - started:.0f} s)")
    return ok, gain_ok


def first_null(offsets, linear, block_time):
    """Null from a fit of c sinc^2(f / f0) to the mean ratios near the lowest one.

    Next to the null the ratios are a small fraction of the noise, so the lowest offset
    alone is decided by noise. The fit uses every offset within NULL_WINDOW / T of it.
    """
    search = (offsets >= 0.5 / block_time) & (offsets <= 1.5 / block_time)
    lowest = float(offsets[search][np.argmin(linear[search])])
    near = np.abs(offsets - lowest) <= NULL_WINDOW / block_time

    def model(f, level, null):
        return level * np.sinc(f / null) ** 2

    (_, null), _ = curve_fit(model, offsets[near], linear[near], p0=(linear[0], lowest))
    return float(null), lowest


def sinc(pool, trials):
    started = time.time()
    offsets = np.arange(0.0, SINC_LAST_HZ + 1.0, SINC_STEP_HZ)
    tasks = [(periods, float(offset), 1000 * periods + 10000 * step + seed)
             for periods in (1, 2) for step, offset in enumerate(offsets) for seed in range(trials)]
    cells, peaks, saturated = {}, {}, np.zeros(2, dtype=np.int64)
    for periods, offset, cell, peak, sat in pool.imap_unordered(sinc_trial, tasks, chunksize=8):
        cells.setdefault((periods, offset), []).append(cell)
        peaks.setdefault((periods, offset), []).append(peak)
        saturated += sat

    ok = True
    print(f"PSNR against residual offset: 255-chip test code, {SINC_CN0:.0f} dB-Hz, one pass, {trials} trials "
          f"per offset, {saturated[0]} FFT and {saturated[1]} grid saturations")
    for periods in (1, 2):
        block_time = periods * (1 << 11) / scenario.FS_2M
        measured = np.array([db(np.mean(cells[(periods, offset)])) for offset in offsets])
        reported = np.array([db(np.mean(peaks[(periods, offset)])) for offset in offsets])
        theory = measured[0] + 10.0 * np.log10(np.maximum(np.sinc(offsets * block_time) ** 2, 1e-12))
        inside = theory >= measured[0] - SINC_RANGE_DB
        worst = float(np.max(np.abs(measured[inside] - theory[inside])))
        null_hz, lowest_hz = first_null(offsets, np.array([np.mean(cells[(periods, f)]) for f in offsets]), block_time)
        good = worst <= SINC_TOLERANCE_DB and abs(null_hz - 1.0 / block_time) <= SINC_STEP_HZ / 2.0
        ok &= good
        print(f"  T = {block_time * 1e3:.3f} ms: largest deviation {worst:.2f} dB over {int(inside.sum())} offsets "
              f"within {SINC_RANGE_DB:.0f} dB of the peak, first null at {null_hz:.0f} Hz (lowest offset "
              f"{lowest_hz:.0f} Hz, 1/T = {1.0 / block_time:.1f} Hz): {'PASS' if good else 'FAIL'}")
        print(f"    {'offset':>8} {'cell dB':>8} {'sinc^2 dB':>10} {'peak dB':>8}")
        for offset, value, expected, peak in zip(offsets, measured, theory, reported):
            print(f"    {offset:5.0f} Hz {value:8.2f} {expected:10.2f} {peak:8.2f}")
    print(f"  ({time.time() - started:.0f} s)")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    # "gain" runs the drift-free layer trials alone, which is all the gain needs
    parser.add_argument("command", choices=("layers", "gain", "sinc", "all"))
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--sinc-trials", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args()

    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        if args.command in ("layers", "all"):
            layer_ok, gain_ok = layers(pool, args.trials)
            results += [("layers", layer_ok), ("gain", gain_ok)]
        if args.command == "gain":
            layer_ok, gain_ok = layers(pool, args.trials, drifts=(0.0,))
            results += [("layers at 0 Hz/s", layer_ok), ("gain", gain_ok)]
        if args.command in ("sinc", "all"):
            results.append(("sinc", sinc(pool, args.sinc_trials)))
    print("Summary: " + ", ".join(f"{name} {'PASS' if good else 'FAIL'}" for name, good in results))
    return 0 if all(good for _, good in results) else 1


if __name__ == "__main__":
    sys.exit(main())

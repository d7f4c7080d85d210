#!/usr/bin/env python3
"""Statistical targets measured on the bit-accurate and floating-point layers.

Run from the repository root, for example
    python3 dv/model/stats.py layers --trials 100
    python3 dv/model/stats.py sinc
Each command prints a table and ends with PASS or FAIL.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import firmware, floatmodel, job, scenario  # noqa: E402

DRIFTS = (0.0, 25.0, 50.0, 100.0, 300.0)
LAYER_TOLERANCE_DB = 0.5
GAIN_TOLERANCE_DB = 0.5
SINC_TOLERANCE_DB = 1.0
SINC_RANGE_DB = 10.0


def db(ratio):
    return 10.0 * np.log10(ratio) if ratio > 0 else -np.inf


def noncoherent_trial(seed, cn0, passes, drift, scale, det_scale):
    """One C/A job measured by PCND and PCDD on both layers. Returns PSNR in dB per (layer, detector)."""
    setup, code, chip_rate = scenario.ca_job(1, passes=passes, detector=firmware.DET_PCND, scale=scale,
                                             det_scale=det_scale)
    rng = np.random.default_rng(seed)
    stream, _ = scenario.signal(setup, code, chip_rate, rng, cn0, drift=drift)
    desc = setup.descriptor()
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)

    result = {}
    grids, points, fjob = floatmodel.run(desc, samples, detectors=("pcnd", "pcdd"))
    for name, grid in grids.items():
        result[("float", name)] = floatmodel.psnr(grid, points, fjob.n, setup.excl_points, setup.excl_bins)[0]

    engine = job.engine(desc, i_codes, q_codes)
    for name, detector in (("pcnd", firmware.DET_PCND), ("pcdd", firmware.DET_PCDD)):
        words = list(desc)
        words[0] = (words[0] & ~(0x7 << 5)) | (detector << 5)
        report = firmware.report_fields(job.accumulate(words, engine).report)
        result[("bit", name)] = report["psnr"] / 256.0
        result[("sat", name)] = report["grid_sat_count"]
    return result


def layers(args):
    scale = firmware.scale_word(args.forward, args.inverse)
    det_scale = firmware.det_scale(args.ref_exp, args.prev_exp, 0)
    ok = True
    gains = []
    print(f"{'drift Hz/s':>10} {'det':>5} {'float dB':>9} {'bit dB':>8} {'diff':>6} {'sat cells':>10}")
    for drift in args.drifts:
        runs = [noncoherent_trial(seed, args.cn0, args.passes, drift, scale, det_scale) for seed in range(args.trials)]
        for name in ("pcnd", "pcdd"):
            floating = float(np.mean([r[("float", name)] for r in runs]))
            bit = float(np.mean([r[("bit", name)] for r in runs]))
            saturated = int(np.mean([r[("sat", name)] for r in runs]))
            good = abs(bit - floating) <= LAYER_TOLERANCE_DB
            ok &= good
            print(f"{drift:10.0f} {name:>5} {floating:9.2f} {bit:8.2f} {bit - floating:6.2f} {saturated:10d}"
                  f"{'' if good else '  out of tolerance'}")
        if drift == 0.0:
            gains.append(np.mean([r[("bit", "pcdd")] - r[("bit", "pcnd")] for r in runs]))
            gains.append(np.mean([r[("float", "pcdd")] - r[("float", "pcnd")] for r in runs]))

    reference = db(np.sqrt(2.0 * (args.passes - 1) / args.passes))
    if gains:
        print(f"PCND-to-PCDD gain: bit-accurate {gains[0]:.2f} dB, float {gains[1]:.2f} dB, reference {reference:.2f} dB")
        ok &= abs(gains[0] - reference) <= GAIN_TOLERANCE_DB
    print("PASS" if ok else "FAIL")
    return ok


def cell_ratio(result, point):
    """(cell - noise mean) / noise std at the signal's own cell, from the grid and the noise sums."""
    search = result.peaks
    value = result.grid.statistic((0, 0, point))
    mean = search.s1 / search.count
    std = np.sqrt(search.s2 / search.count - mean * mean)
    return (value - mean) / std


def sinc(args):
    """Single coherent blocks of the 255-chip test code, whose flat sidelobes keep the noise floor clean.

    The ratio is taken at the signal's own cell, so it follows the curve into the null
    instead of stopping at the largest noise cell.
    """
    ok = True
    for periods in (1, 2):
        setup, code, chip_rate = scenario.aligned_test255(
            p=periods, detector=firmware.DET_COH, scale=firmware.scale_word(0x7FF, 0x0AA),
            det_scale=firmware.det_scale(31, 31, 0),
        )
        block_time = periods * setup.n / scenario.FS_2M
        offsets = np.arange(0.0, 1500.0 + 1.0, 50.0)
        measured, peaks = [], []
        for step, offset in enumerate(offsets):
            values, peak_values = [], []
            for seed in range(args.trials):
                rng = np.random.default_rng(1000 + 1000 * step + seed)
                stream, point = scenario.signal(setup, code, chip_rate, rng, args.cn0, doppler=offset)
                desc = setup.descriptor()
                i_codes, q_codes, _ = floatmodel.snapshot_samples(stream, desc, rng)
                result = job.run(desc, i_codes, q_codes)
                values.append(cell_ratio(result, point))
                peak_values.append(10.0 ** (firmware.report_fields(result.report)["psnr"] / 2560.0))
            measured.append(db(np.mean(values)))
            peaks.append(db(np.mean(peak_values)))
        measured = np.array(measured)
        theory = measured[0] + 10.0 * np.log10(np.maximum(np.sinc(offsets * block_time) ** 2, 1e-12))
        inside = theory >= measured[0] - SINC_RANGE_DB
        worst = float(np.max(np.abs(measured[inside] - theory[inside])))
        search = (offsets >= 0.5 / block_time) & (offsets <= 1.5 / block_time)
        null_hz = offsets[search][np.argmin(measured[search])]
        good = worst <= SINC_TOLERANCE_DB and abs(null_hz - 1.0 / block_time) <= 50.0
        ok &= good
        print(f"T = {block_time * 1e3:.3f} ms: worst deviation {worst:.2f} dB within {SINC_RANGE_DB:.0f} dB of the "
              f"peak, first null at {null_hz:.0f} Hz (1/T = {1.0 / block_time:.0f} Hz){'' if good else '  FAIL'}")
        print(f"  {'offset':>8} {'cell dB':>8} {'sinc^2 dB':>10} {'PSNR dB':>8}")
        for offset, value, expected, peak in zip(offsets, measured, theory, peaks):
            print(f"  {offset:5.0f} Hz {value:8.2f} {expected:10.2f} {peak:8.2f}")
    print("PASS" if ok else "FAIL")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("layers", help="bit-accurate against float PSNR for PCND and PCDD, and their gain")
    p.add_argument("--trials", type=int, default=100)
    p.add_argument("--passes", type=int, default=400)
    p.add_argument("--cn0", type=float, default=25.0)
    p.add_argument("--drifts", type=float, nargs="+", default=DRIFTS)
    p.add_argument("--forward", type=lambda v: int(v, 0), default=0x7FF)
    p.add_argument("--inverse", type=lambda v: int(v, 0), default=0x000)
    p.add_argument("--ref-exp", type=int, default=31)
    p.add_argument("--prev-exp", type=int, default=31)
    p.set_defaults(run=layers)
    p = sub.add_parser("sinc", help="PSNR against residual offset for 1 and 2 ms")
    p.add_argument("--trials", type=int, default=64)
    p.add_argument("--cn0", type=float, default=45.0)
    p.set_defaults(run=sinc)
    args = parser.parse_args()
    return 0 if args.run(args) else 1


if __name__ == "__main__":
    sys.exit(main())

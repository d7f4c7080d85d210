#!/usr/bin/env python3
"""Acceptance case 1 on the bit-accurate model: a 25 dB-Hz C/A cold search."""
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import cgen, codes, det, fft, firmware, gen, job, pk, wipe  # noqa: E402

PRN = 7
CN0_DBHZ = 25.0
SEARCH_HZ = 4000.0
SEEDS = 10
REQUIRED_SHARE = 0.9
NOISE_TRIALS = 6
# share of noise-only searches allowed to reach the threshold
FALSE_ALARM = 0.01
PASSES = 1000
# Set for a false-alarm rate of 1 % per search: 100 noise-only trials (seeds 1000 to
# 1099) gave strongest-cell PSNRs up to 8.27 dB, and 0x0821 is the lowest threshold
# that at most one of them reaches.
THRESH_DB = 8.13

# 16 bins of 500 Hz from -3.75 to +3.75 kHz: eight 1 kHz rotations by two sub-offsets
CARRIER_HZ = 250.0
SUB_HZ = 500.0
NROT = 8
ROT_FIRST = -4

# the true bin may be either neighbour when the signal sits this close to their edge
EDGE_HZ = 50.0
CHUNK_SAMPLES = 1 << 21
NOISE_SEED_BASE = 1000


def cold_search(passes=PASSES, scaled_for=None):
    """The job: PCDD on 2 ms folded blocks (P = 2) over the whole code, at 20.46 Msps.

    The grid scaling follows the pass count, so a shortened copy of a longer job
    takes the longer job's count in scaled_for to keep the same DET_SCALE.
    """
    fields = dict(
        code_length=1023, rate=firmware.RATE_20M, log2n=11, detector=firmware.DET_PCDD,
        nrot=NROT, rot_first=ROT_FIRST, nsub=2, sub_step=SUB_HZ, carrier=CARRIER_HZ, p=2,
        excl_points=3, excl_bins=1, thresh_db=THRESH_DB, generator=cgen.ca_fields(PRN),
    )
    scale = firmware.Job(passes=scaled_for or passes, **fields).fields()["det_scale"]
    return firmware.Job(passes=passes, det_scale=scale, **fields)


def satellite(seed):
    """PRN 7 with random Doppler, code phase, carrier phase and data bits."""
    rng = np.random.default_rng(seed)
    return gen.Satellite(
        code=codes.ca(PRN), cn0_dbhz=CN0_DBHZ, doppler=float(rng.uniform(-SEARCH_HZ, SEARCH_HZ)),
        code_phase=float(rng.uniform(0.0, 1023.0)), carrier_phase=float(rng.random()),
        data=rng.integers(0, 2, size=200), data_periods=20,
    )


def snapshot_codes(stream, count, seed):
    """2-bit snapshot codes of a stream, made in chunks to keep memory small."""
    rng = np.random.default_rng(seed + 7919)
    i_codes = np.empty(count, dtype=np.int8)
    q_codes = np.empty(count, dtype=np.int8)

    # A fixed threshold for every chunk: the noise has unit variance per component
    # and a 25 dB-Hz signal adds only about 1.5e-5 to it.
    threshold = gen.SNAP_THRESHOLD
    for start in range(0, count, CHUNK_SAMPLES):
        length = min(CHUNK_SAMPLES, count - start)
        x = gen.baseband(stream, length, rng, start)
        i_codes[start : start + length] = gen.snap_quantize(x.real, threshold)
        q_codes[start : start + length] = gen.snap_quantize(x.imag, threshold)
    return i_codes, q_codes


def run_streamed(desc, i_codes, q_codes, dump=False):
    """job.run() without keeping blocks or frames: passes go through in small batches. Returns the report
    words, and with dump the report words and the grid dump."""
    log2n = firmware.unpack(desc, "log2n")
    scale = firmware.unpack(desc, "scale")
    nrot = firmware.unpack(desc, "nrot")
    nsub = firmware.unpack(desc, "nsub")
    planes = firmware.unpack(desc, "planes")
    passes = firmware.unpack(desc, "passes")
    rotations = [fft.rotation(firmware.unpack(desc, "rot_first"), firmware.unpack(desc, "rot_step"), r, log2n)
                 for r in range(nrot)]

    cfg = det.DetConfig.from_descriptor(desc)
    grid = det.Grid(cfg)
    search = pk.PeakSearch(cfg.n, firmware.unpack(desc, "excl_points"), firmware.unpack(desc, "excl_bins"))
    code_block = wipe.code_block(desc, job.generator(desc))
    code = fft.code_frame(code_block.re, code_block.im, code_block.exp, log2n, scale)
    fft_sat = code.saturations

    order = [(p, h, s) for p in range(passes) for h in range(planes) for s in range(nsub)]
    batch = max(1, 256 // nrot)
    for first in range(0, len(order), batch):
        chunk = []
        for p, h, s in order[first : first + batch]:
            block = wipe.data_block(desc, i_codes, q_codes, p, h, s)
            block.last_pass = int(p == passes - 1)
            chunk.append(block)
        signals = fft.forward_frames(np.stack([b.re for b in chunk]), np.stack([b.im for b in chunk]),
                                     [b.exp for b in chunk], log2n, scale)
        fft_sat += sum(signal.saturations for signal in signals)
        rows = [(i, rot) for i in range(len(chunk)) for rot in rotations]
        outs = fft.inverse_frames(signals, code, rows, log2n, scale)
        for index, out in enumerate(outs):
            block = chunk[index // nrot]
            b = (index % nrot) * nsub + block.sub
            fft_sat += out.saturations
            writebacks = grid.frame(out.re, out.im, out.idx, out.exp, block.pass_index, block.plane, b,
                                    block.last_pass)
            if writebacks.final:
                for value, point in zip(writebacks.value.tolist(), writebacks.point.tolist()):
                    search.cell(value, point, b, block.plane)

    fft_sat = min(fft_sat, job.MASK32)
    words = grid.dump() if dump else None
    if search.peaks:
        top = search.peaks[0]
        search.remove_zone(grid.zone(top.plane, top.bin, top.point, search.excl_bins, search.excl_points))
    report = pk.report_words(desc, search, cfg, grid.passes_done, fft_sat, grid.sat_count)
    return (report, words) if dump else report


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def true_cell(sat, desc, report):
    """Code-phase point of the signal at the report's reference tick, and its Doppler."""
    rate_hz = gen.RATE_HZ[firmware.unpack(desc, "rate")]
    n = 1 << firmware.unpack(desc, "log2n")
    chip = gen.satellite_chips(sat, report["ref_tick"] / rate_hz) % len(sat.code)

    # A point sums the samples from its own start to the next point, while the
    # replica takes the chip at the point's start, so the peak sits half a point low.
    return (-chip * n / len(sat.code) - 0.5) % n, sat.doppler


def judge(desc, report, point, doppler):
    rate_hz = gen.RATE_HZ[firmware.unpack(desc, "rate")]
    n = 1 << firmware.unpack(desc, "log2n")
    peak = report["peaks"][0]
    found_hz = signed32(peak["carrier"]) * rate_hz / 2.0**32
    distance = abs((peak["point"] - point + n / 2) % n - n / 2)
    right_bin = abs(found_hz - doppler) <= SUB_HZ / 2 + EDGE_HZ
    return dict(found_hz=found_hz, distance=distance, right_bin=right_bin,
                detected=bool(peak["valid"] and right_bin and distance <= 1.0))


def trial(task):
    seed, passes, with_signal = task
    started = time.time()
    desc = cold_search(passes).descriptor()
    sat = satellite(seed)
    stream = gen.Stream(rate=gen.FS_FE, satellites=[sat] if with_signal else [])
    i_codes, q_codes = snapshot_codes(stream, wipe.samples_needed(desc), seed)
    report = firmware.report_fields(run_streamed(desc, i_codes, q_codes))
    point, doppler = true_cell(sat, desc, report)
    out = dict(seed=seed, signal=with_signal, doppler=doppler, point=point, psnr=report["psnr"] / 256.0,
               peak_point=report["peaks"][0]["point"], decision=report["decision"],
               grid_sat=report["grid_sat_count"], seconds=time.time() - started)
    out.update(judge(desc, report, point, doppler))
    return out


def self_check():
    """The streamed runner must give the same report words as job.run on a short job."""
    desc = cold_search(4).descriptor()
    sat = satellite(0)
    sat.cn0_dbhz = 45.0
    stream = gen.Stream(rate=gen.FS_FE, satellites=[sat])
    i_codes, q_codes = snapshot_codes(stream, wipe.samples_needed(desc), 0)
    return run_streamed(desc, i_codes, q_codes) == job.run(desc, i_codes, q_codes).report


def threshold_for(noise_psnrs, rate):
    """Lowest Q8.8 threshold that at most rate x trials of the noise-only PSNRs reach."""
    ordered = sorted(noise_psnrs, reverse=True)
    allowed = int(math.floor(rate * len(ordered)))
    if allowed >= len(ordered):
        return min(ordered)
    return ordered[allowed] + 1.0 / 256.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--passes", type=int, default=PASSES)
    parser.add_argument("--noise-trials", type=int, default=NOISE_TRIALS, help="trials without a signal")
    parser.add_argument("--noise-base", type=int, default=NOISE_SEED_BASE, help="seed of the first noise-only trial")
    parser.add_argument("--false-alarm", type=float, default=FALSE_ALARM,
                        help="share of noise-only trials allowed to reach the threshold it derives")
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args()
    started = time.time()

    desc = cold_search(args.passes).descriptor()
    reason = firmware.refusal(desc)
    print(f"descriptor: PCDD, P = 2, NSUB = 2, NROT = {NROT}, N = 2048, {args.passes} passes, "
          f"push result {reason or 'accepted'}")
    if reason:
        return 1
    if not self_check():
        print("streamed runner differs from job.run")
        return 1

    tasks = [(seed, args.passes, True) for seed in range(args.seeds)]
    tasks += [(args.noise_base + seed, args.passes, False) for seed in range(args.noise_trials)]
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for result in pool.imap_unordered(trial, tasks):
            # one line per finished trial, so a run cut short still leaves its trials
            print(f"trial seed {result['seed']} signal {int(result['signal'])} psnr {result['psnr']:.3f} "
                  f"detected {int(result['detected'])}", flush=True)
            results.append(result)
    results.sort(key=lambda r: (not r["signal"], r["seed"]))

    print(f"{'seed':>5} {'Doppler Hz':>11} {'true pt':>8} {'peak pt':>8} {'peak Hz':>8} {'PSNR dB':>8} "
          f"{'decision':>9} {'grid sat':>9} {'result':>9}")
    for r in results:
        if r["signal"]:
            verdict = "found" if r["detected"] else "MISS"
            print(f"{r['seed']:5d} {r['doppler']:11.1f} {r['point']:8.1f} {r['peak_point']:8d} "
                  f"{r['found_hz']:8.0f} {r['psnr']:8.2f} {r['decision']:9d} {r['grid_sat']:9d} {verdict:>9}")
        else:
            print(f"{r['seed']:5d} {'no signal':>11} {'':>8} {r['peak_point']:8d} {r['found_hz']:8.0f} "
                  f"{r['psnr']:8.2f} {r['decision']:9d} {r['grid_sat']:9d} {'':>9}")

    # Judged on the strongest peak alone. DECISION is listed beside it because at
    # this level the weakest seeds and the noise-only trials overlap in PSNR.
    detected = sum(r["detected"] for r in results if r["signal"])
    declared = sum(r["detected"] and r["decision"] for r in results if r["signal"])
    alarms = sum(r["decision"] for r in results if not r["signal"])
    required = math.ceil(REQUIRED_SHARE * args.seeds)
    ok = detected >= required
    print(f"right cell in {detected} of {args.seeds} (need {required}), {declared} of them above "
          f"THRESH {THRESH_DB} dB; {alarms} of {args.noise_trials} noise-only trials above THRESH; "
          f"{time.time() - started:.0f} s: {'PASS' if ok else 'FAIL'}")
    noise = [r["psnr"] for r in results if not r["signal"]]
    if noise:
        threshold = threshold_for(noise, args.false_alarm)
        alarms = sum(psnr >= threshold for psnr in noise)
        found = sum(r["detected"] and r["psnr"] >= threshold for r in results if r["signal"])
        print(f"threshold for a false-alarm rate of {args.false_alarm:g}: {threshold:.3f} dB "
              f"(0x{round(threshold * 256):04x}); {alarms} of {len(noise)} noise-only trials reach it "
              f"({alarms / len(noise):.3f}); right cell at or above it in {found} of {args.seeds} seeds "
              f"({found / max(args.seeds, 1):.2f})")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""BOC acceptance case on the bit-accurate model: an E1-like BOC(1,1) search over the whole code and ±500 Hz."""
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from accept_l5 import circular_distance  # noqa: E402
from mgn_model import boc, firmware, gen, job, segment  # noqa: E402

CN0_DBHZ = 34.0
SEEDS = 20
REQUIRED = 18
NOISE_TRIALS = 100
NOISE_SEED_BASE = 5000
FALSE_ALARM = 0.01

RATE = firmware.RATE_4M
RATE_HZ = gen.RATE_HZ[RATE]
TICKS_PER_SAMPLE = round(gen.FS_FE / RATE_HZ)
CHIP_RATE = 1.023e6
CODE_LENGTH = boc.E1_LENGTH
OVERLAY_LENGTH = boc.E1C_OVERLAY
LOG2N = 13
HALF = (1 << LOG2N) // 2
SEGMENTS = 4
PERIOD_POINTS = SEGMENTS * HALF
PERIOD_SAMPLES = 16368
SNAPSHOT_SAMPLES = 262144

# nine bins 125 Hz apart over ±500 Hz. WIN_LEN of a segmented job is at most 8,192 points, so each bin
# takes two jobs of two rows.
BIN_HZ = 125.0
HALVES = (0, 2 * HALF)
BINS = tuple(-500.0 + BIN_HZ * k for k in range(9))
DOPPLER_SPAN = 500.0
# the true bin may be either neighbour when the signal sits this close to their edge
EDGE_HZ = 12.5
# a quarter chip in points
CELL_POINTS = 0.25 * PERIOD_POINTS / CODE_LENGTH
# the side peaks sit half a chip either side, so the zone covers one chip each way
EXCL_POINTS = 5

DATA_BASE, PILOT_BASE, OVERLAY_BASE = 0x0100, 0x0180, 0x0200


def codes_for(seed):
    """Data (E1-B-like) and pilot (E1-C-like) codes and the pilot's overlay."""
    return boc.e1_like(2 * seed + 11), boc.e1_like(2 * seed + 12), boc.overlay_like(OVERLAY_LENGTH, seed + 13)


def memory_for(pilot, data=None):
    memory = boc.Memory()
    memory.load(PILOT_BASE, pilot)
    if data is not None:
        memory.load(DATA_BASE, data)
    return memory


def search_job(carrier_hz, passes, tag, start_tick=0, dump_addr=None, win_start=0):
    """One segmented PCND job over half the pilot code in one bin."""
    fields = boc.memory_fields(CODE_LENGTH, PILOT_BASE, boc_k=2)
    search = firmware.Job(
        code_length=CODE_LENGTH, chip_rate=CHIP_RATE, stream=firmware.STREAM_A, band=firmware.BAND_L1, rate=RATE,
        detector=firmware.DET_PCND, log2n=LOG2N, nrot=1, rot_first=0, passes=passes, carrier=carrier_hz,
        win_start=win_start, win_len=2 * HALF, excl_points=EXCL_POINTS, excl_bins=0, tag=tag, generator=fields,
        start_tick=start_tick, dump=dump_addr is not None, dump_addr=dump_addr or 0,
    )
    return segment.descriptor(search, SEGMENTS, BIN_HZ)


def cold_passes():
    """Whole-period passes that the snapshot holds, the last row needing S more segments."""
    segment_samples = PERIOD_SAMPLES / SEGMENTS
    return int((SNAPSHOT_SAMPLES / segment_samples - SEGMENTS) // SEGMENTS)


def jobs(passes, start_tick=0, dump_addr=None):
    return [search_job(hz, passes, 0xB0 + 2 * k + h, start_tick, dump_addr, win_start)
            for k, hz in enumerate(BINS) for h, win_start in enumerate(HALVES)]


def job_carrier(desc):
    return BINS[(firmware.unpack(desc, "tag") - 0xB0) // 2]


def satellites(seed, cn0=CN0_DBHZ):
    rng = np.random.default_rng(seed)
    doppler = float(rng.uniform(-DOPPLER_SPAN, DOPPLER_SPAN))
    code_phase = float(rng.uniform(0.0, CODE_LENGTH))
    carrier_phase = float(rng.random())
    data_code, pilot_code, overlay = codes_for(seed)
    bits = rng.integers(0, 2, size=64)
    common = dict(chip_rate=CHIP_RATE, carrier_hz=gen.CARRIER_HZ[firmware.BAND_L1], cn0_dbhz=cn0, doppler=doppler,
                  code_phase=code_phase, carrier_phase=carrier_phase, boc_k=2)
    data = gen.Satellite(code=data_code, data=bits, data_periods=1, **common)
    pilot = gen.Satellite(code=pilot_code, overlay=tuple(int(b) for b in overlay), **common)
    return data, pilot


def snapshot_codes(stream, seed):
    rng = np.random.default_rng(seed * 7919 + 1)
    x = gen.baseband(stream, SNAPSHOT_SAMPLES, rng, 0)
    return gen.snap_quantize(x.real, gen.SNAP_THRESHOLD), gen.snap_quantize(x.imag, gen.SNAP_THRESHOLD)


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def true_point(sat, tick):
    """Code-phase point of the signal at a tick; the peak sits half a point below the chip."""
    chip = gen.satellite_chips(sat, tick / gen.FS_FE) % CODE_LENGTH
    return (-chip * PERIOD_POINTS / CODE_LENGTH - 0.5) % PERIOD_POINTS


def run_search(passes, i_codes, q_codes, memory):
    """Every job; the firmware keeps the one with the highest PSNR."""
    results = []
    for desc in jobs(passes):
        carrier = job_carrier(desc)
        generator = job.generator(desc, memory=memory)
        outcome = segment.run(desc, i_codes, q_codes, generator)
        report = firmware.report_fields(outcome.report)
        word = outcome.report[8]
        point = (firmware.unpack(desc, "win_start") + ((word >> 32) & 0xFFFF)) % PERIOD_POINTS
        results.append(dict(psnr=report["psnr"] / 256.0, point=point, carrier=carrier,
                            ref_tick=report["ref_tick"], valid=bool(word >> 63)))
    return max(results, key=lambda r: r["psnr"]), results


def trial(task):
    seed, passes, with_signal, cn0 = task
    started = time.time()
    data, pilot = satellites(seed, cn0)
    stream = gen.Stream(rate=RATE_HZ, satellites=[data, pilot] if with_signal else [])
    i_codes, q_codes = snapshot_codes(stream, seed)
    best, _ = run_search(passes, i_codes, q_codes, memory_for(codes_for(seed)[1]))
    out = dict(seed=seed, signal=with_signal, psnr=best["psnr"], found_point=best["point"], found_hz=best["carrier"],
               doppler=pilot.doppler, seconds=time.time() - started)
    # The cells hold the code phase at the job's first sample and whole periods after it. REF_TICK lies
    # 0.8 samples past such a start here, so the truth is taken at the job start instead.
    point = true_point(pilot, 0)
    out.update(point=point, distance=circular_distance(best["point"], point, PERIOD_POINTS),
               right_bin=abs(best["carrier"] - pilot.doppler) <= BIN_HZ / 2 + EDGE_HZ)
    out["right"] = with_signal and out["right_bin"] and out["distance"] <= CELL_POINTS
    return out


def threshold_for(noise_psnrs, rate):
    """Lowest PSNR (in 1/256 dB) that at most rate × trials of the noise-only searches reach."""
    allowed = math.floor(rate * len(noise_psnrs))
    ordered = sorted(noise_psnrs, reverse=True)
    return (round(ordered[allowed] * 256) + 1) / 256.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--noise-trials", type=int, default=NOISE_TRIALS)
    parser.add_argument("--cn0", type=float, default=CN0_DBHZ, help="C/N0 of each component, dB-Hz")
    parser.add_argument("--passes", type=int, default=None, help="passes per job (default: what the snapshot holds)")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    passes = args.passes or cold_passes()

    refused = [(firmware.unpack(d, "tag"), firmware.refusal(d)) for d in jobs(passes) if firmware.refusal(d)]
    print(f"search: {len(jobs(passes))} single-bin segmented PCND jobs, two of {2 * HALF} cells for each bin from "
          f"{BINS[0]:.0f} to {BINS[-1]:.0f} Hz, N = {2 * HALF}, S = {SEGMENTS}, {passes} passes at 4.092 Msps; BOC(1,1) E1-B-like data and "
          f"E1-C-like pilot with a {OVERLAY_LENGTH}-bit overlay, {args.cn0:.1f} dB-Hz each, pilot code searched; "
          f"{args.seeds} seeds and {args.noise_trials} noise-only searches", flush=True)
    if refused:
        print(f"refused at push (tag, reason): {refused}")
        return 1

    tasks = [(seed, passes, True, args.cn0) for seed in range(args.seeds)]
    tasks += [(NOISE_SEED_BASE + k, passes, False, args.cn0) for k in range(args.noise_trials)]
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for r in pool.imap_unordered(trial, tasks):
            print(f"trial seed {r['seed']} {'signal' if r['signal'] else 'noise'} psnr {r['psnr']:.2f} dB "
                  f"peak {r['found_point']} at {r['found_hz']:.0f} Hz, true {r['point']:.1f} at {r['doppler']:.1f} Hz"
                  + (f", {'right' if r['right'] else 'WRONG'} cell" if r["signal"] else "")
                  + f" {r['seconds']:.0f} s", flush=True)
            results.append(r)

    noise = [r["psnr"] for r in results if not r["signal"]]
    signals = sorted((r for r in results if r["signal"]), key=lambda r: r["seed"])
    if not noise:
        print("no noise-only search ran, so no threshold: FAIL")
        return 1
    threshold = threshold_for(noise, FALSE_ALARM)
    alarms = sum(p >= threshold for p in noise)
    found = sum(r["right"] and r["psnr"] >= threshold for r in signals)
    ok = found >= REQUIRED * len(signals) / SEEDS and len(noise) * FALSE_ALARM >= 1
    print(f"threshold {threshold:.3f} dB for a false-alarm rate of {FALSE_ALARM:g} per search; "
          f"{alarms} of {len(noise)} noise-only searches reach it")
    print(f"right cell and bin at or above the threshold in {found} of {len(signals)} seeds "
          f"(need {REQUIRED} of {SEEDS}); {time.time() - started:.0f} s: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

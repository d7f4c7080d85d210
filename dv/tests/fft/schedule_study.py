#!/usr/bin/env python3
"""Inverse-frame headroom on the bit-accurate model, for picking the default inverse schedules."""
import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

from mgn_model import cgen, codes, fft, firmware, floatmodel, job, scenario, wipe  # noqa: E402

RATES = {"2.046": firmware.RATE_2M, "4.092": firmware.RATE_4M, "20.46": firmware.RATE_20M}
PRN = 7
DEFAULT_INVERSE = firmware.DEFAULT_INVERSE_SCHEDULE


def stage_maxima(re, im, log2n):
    """Largest part after every stage of an unhalved, unclamped inverse frame, and the output.

    Entry k of the result belongs to stage L - 1 - k and covers the butterfly and its twiddle.
    """
    n = 1 << log2n
    y_re = np.array(re, dtype=np.int64).reshape(-1, n)
    y_im = np.array(im, dtype=np.int64).reshape(-1, n)
    rows = y_re.shape[0]
    entry = log2n - 1
    maxima = []
    for stage in range(entry, -1, -1):
        span = 1 << stage
        if stage % 2 == 0 and stage != entry:
            view_re = y_re.reshape(rows, -1, 4, span)
            view_im = y_im.reshape(rows, -1, 4, span)
            a = view_re[:, :, 3, :].copy()
            b = view_im[:, :, 3, :].copy()
            view_re[:, :, 3, :], view_im[:, :, 3, :] = -b, a
        pair_re = y_re.reshape(rows, -1, 2, span)
        pair_im = y_im.reshape(rows, -1, 2, span)
        y_re = np.stack([pair_re[:, :, 0] + pair_re[:, :, 1], pair_re[:, :, 0] - pair_re[:, :, 1]], axis=2)
        y_im = np.stack([pair_im[:, :, 0] + pair_im[:, :, 1], pair_im[:, :, 0] - pair_im[:, :, 1]], axis=2)
        y_re = y_re.reshape(rows, n)
        y_im = y_im.reshape(rows, n)
        top = np.maximum(np.abs(y_re).max(axis=1), np.abs(y_im).max(axis=1))
        found = fft._TWIDDLES.get(log2n, stage, True)
        if found is not None:
            active, cos, sin = found
            t_re = fft.round_shift(y_re * cos - y_im * sin, 15)
            t_im = fft.round_shift(y_re * sin + y_im * cos, 15)
            y_re = np.where(active, t_re, y_re)
            y_im = np.where(active, t_im, y_im)
            top = np.maximum(top, np.maximum(np.abs(y_re).max(axis=1), np.abs(y_im).max(axis=1)))
        maxima.append(top)
    return np.stack(maxima, axis=1), y_re, y_im


def job_for(code_name, rate_name, log2n, periods):
    if code_name == "ca":
        return scenario.ca_job(PRN, log2n=log2n, rate=RATES[rate_name], p=periods, passes=2)
    length = int(code_name)
    generator = cgen.test127_fields() if length == 127 else cgen.test255_fields()
    chips = codes.test127() if length == 127 else codes.test255()
    setup = firmware.Job(code_length=length, rate=RATES[rate_name], log2n=log2n, p=periods, passes=2,
                         generator=generator)
    return setup, chips, codes.CA_CHIP_RATE


def trial(task):
    code_name, rate_name, log2n, p, cn0, seed = task
    rng = np.random.default_rng(seed)
    setup, code, chip_rate = job_for(code_name, rate_name, log2n, p)
    stream, _ = scenario.signal(setup, code, chip_rate, rng, cn0)
    desc = setup.descriptor()
    i_codes, q_codes, _ = floatmodel.snapshot_samples(stream, desc, rng)
    scale = firmware.unpack(desc, "scale")
    blocks = wipe.job_blocks(desc, i_codes, q_codes, job.generator(desc))
    code_spectrum = fft.code_frame(blocks[0].re, blocks[0].im, blocks[0].exp, log2n, scale)
    data = blocks[1:]
    signals = fft.forward_frames(np.stack([b.re for b in data]), np.stack([b.im for b in data]),
                                 [b.exp for b in data], log2n, scale)
    halved = firmware.scale_word(scale, DEFAULT_INVERSE)
    rows = [(i, 0) for i in range(len(signals))]
    halved_frames = fft.inverse_frames(signals, code_spectrum, rows, log2n, halved)
    out = []
    for signal, halved_frame in zip(signals, halved_frames):
        x_re = signal.re << signal.shift
        x_im = signal.im << signal.shift
        y_re = fft.round_shift(x_re * code_spectrum.re - x_im * code_spectrum.im, 15)
        y_im = fft.round_shift(x_re * code_spectrum.im + x_im * code_spectrum.re, 15)
        product_max = max(int(np.abs(y_re).max()), int(np.abs(y_im).max()))
        maxima, o_re, o_im = stage_maxima(y_re, y_im, log2n)
        power = o_re[0].astype(float) ** 2 + o_im[0].astype(float) ** 2
        peak = int(np.argmax(power))
        keep = np.ones(power.size, dtype=bool)
        keep[max(0, peak - 4) : peak + 5] = False
        noise_rms = float(np.sqrt(np.mean(power[keep]) / 2.0))
        e_y = signal.exp - signal.shift + code_spectrum.exp + 15
        out.append((maxima[0].tolist(), noise_rms, product_max, e_y, halved_frame.saturations))
    return task, out


def largest_part(maxima, log2n, schedule):
    """Largest part of a frame under a schedule, from its unhalved stage maxima, to within rounding."""
    worst = 0.0
    halved = 0
    for k, top in enumerate(maxima):
        halved += (schedule >> (log2n - 1 - k)) & 1
        worst = max(worst, top / 2.0**halved)
    return worst


def case_line(case, frames):
    _, rate, log2n, periods, cn0 = case
    top = max(max(maxima) for maxima, *_ in frames)
    rms = np.mean([noise for _, noise, *_ in frames])
    product = max(value for _, _, value, *_ in frames)
    e_y = sorted({e for _, _, _, e, _ in frames})
    last = max(min(s for s in range(log2n + 1) if largest_part(maxima, log2n, (1 << s) - 1) <= fft.DATA_MAX)
               for maxima, *_ in frames)
    clamped = sum(frame[4] for frame in frames)
    return (f"{rate:>6} L={log2n:2d} P={periods:2d} {cn0:4.0f} dB-Hz  stage max 2^{np.log2(top):5.2f}  "
            f"noise rms 2^{np.log2(rms):5.2f}  product max {product:6d}  e_Y {e_y[0]} to {e_y[-1]}  "
            f"last stages needed {last}  saturations at 0x{DEFAULT_INVERSE:04X} {clamped}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", choices=("ca", "127", "255"), default="ca")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--rates", default="2.046,4.092,20.46")
    parser.add_argument("--sizes", default="8,9,10,11,12,13")
    parser.add_argument("--periods", default="1,2,5,10,20")
    parser.add_argument("--cn0", default="25,35,45,49,52,55,58,62")
    args = parser.parse_args()
    cases = [(args.code, rate, int(log2n), int(periods), float(cn0)) for rate in args.rates.split(",")
             for log2n in args.sizes.split(",") for periods in args.periods.split(",")
             for cn0 in args.cn0.split(",")]
    tasks = [case + (seed,) for case in cases for seed in range(args.seeds)]
    results = {case: [] for case in cases}
    done = {case: 0 for case in cases}
    with multiprocessing.Pool(args.jobs) as pool:
        for task, out in pool.imap_unordered(trial, tasks):
            case = task[:5]
            results[case].extend(out)
            done[case] += 1
            if done[case] == args.seeds:
                print(case_line(case, results[case]), flush=True)

    # worst case over rates and sizes, as in the engine document
    periods = sorted({case[3] for case in cases})
    levels = sorted({case[4] for case in cases})
    print("log2 of the largest unhalved part, worst over rates and sizes")
    print("  C/N0  " + "".join(f"  P = {p:<3d}" for p in periods))
    for cn0 in levels:
        row = [max(max(max(m) for m, *_ in results[case]) for case in cases if case[3] == p and case[4] == cn0)
               for p in periods]
        print(f"  {cn0:4.0f}  " + "".join(f"  {np.log2(value):7.2f}" for value in row))
    frames = [frame for case in cases for frame in results[case]]
    print(f"{len(frames)} inverse frames, {sum(frame[4] for frame in frames)} saturations at 0x{DEFAULT_INVERSE:04X}")


if __name__ == "__main__":
    main()

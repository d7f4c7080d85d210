#!/usr/bin/env python3
"""Steady-state C/N0 estimate of the loop assist against the true C/N0, on the bit-accurate model."""
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import cgen, fe, lpa, trk, trkloop, trksig  # noqa: E402

RATE = trksig.RATE_2M
RATE_HZ = trksig.TICK_HZ / 10
PRN = 7
DOPPLER_HZ = 1_250.0
SIGMA = 30.0
START_TICK = 2009

# loop bandwidths per dump length (PLL, FLL, DLL in Hz), chosen so that B × T stays small; the channel starts
# on the signal's carrier, so the FLL, whose noise is large at low C/N0, stays off
LOOPS = {1: (15.0, 0.0, 1.0), 5: (10.0, 0.0, 0.5), 20: (5.0, 0.0, 0.5)}
# windows of 32 dumps, the reset value of CN_LOG2W; the first ones cover the loops settling
WINDOW_LOG2 = 5
WINDOW = 1 << WINDOW_LOG2
SETTLE_MS = {1: 300, 5: 500, 20: 1_000}
WINDOWS = {1: 40, 5: 16, 20: 8}
# the longer dumps have no FLL and a narrow PLL, which cannot follow a drift, so drift runs use 1 ms dumps only
DRIFTS = {1: (0.0, 20.0), 5: (0.0,), 20: (0.0,)}


def limits(dump_ms, cn0_dbhz):
    """Allowed error of the mean estimate against the C/N0 at the correlators, in dB."""
    floor_dbhz = 30.0 if dump_ms < 5 else 25.0
    if cn0_dbhz >= floor_dbhz:
        return -1.0, 1.0
    if dump_ms < 5 and cn0_dbhz >= 25.0:
        return -1.0, 3.0
    return None


def db(ratio):
    return 10.0 * math.log10(ratio) if ratio > 0 else -math.inf


def window_estimates(dumps):
    """Each full window's CN0 in the first form of the specification, as it is now, and in two other forms.

    Every form goes through the same logarithm and dump-length offset, so all read
    in dB-Hz as unsigned Q8.8. The first form had no S3 (den = S2 × W - S1²). The
    quadrature-mean form, which the specification and the model now use, also
    removes the mean of Q, folded by the sign of I so that data bits cancel. The
    headroom form does the same with the window's shift one above the first
    dump's, so that no later dump of the window saturates at 15 bits. The envelope
    form sums the prompt magnitude m that the CORDIC already gives for the phase
    discriminator, brought to the window's shift, instead of |Iw|, with S2 the sum
    of m² and the ratio halved (den doubled), because the spread of m holds the
    noise of one component only. The CORDIC gain cancels in the ratio.
    """
    estimates = []
    for first in range(0, len(dumps) - WINDOW + 1, WINDOW):
        window = dumps[first:first + WINDOW]
        shift = lpa.norm_shift((window[0].sums[4], window[0].sums[5]))
        values = [window[-1].tick]
        ms = window[-1].ms
        for form, extra in (("without S3", 0), ("with S3", 0), ("headroom", 1)):
            s1 = s2 = s3 = 0
            for dump in window:
                i_w = min(max(dump.sums[4] >> (shift + extra), lpa.LOW15), lpa.HIGH15)
                q_w = min(max(dump.sums[5] >> (shift + extra), lpa.LOW15), lpa.HIGH15)
                s1 += abs(i_w)
                s2 += i_w * i_w + q_w * q_w
                s3 += q_w if i_w >= 0 else -q_w
            den = s2 * WINDOW - s1 * s1
            values.append(lpa.cn0_dbhz(s1 * s1, den if form == "without S3" else den - s3 * s3, ms))
        s1 = s2 = 0
        for dump in window:
            s_p = lpa.norm_shift((dump.sums[4], dump.sums[5]))
            _, m = lpa.cordic(dump.sums[4] >> s_p, dump.sums[5] >> s_p)
            m_w = min((m << s_p) >> shift, (1 << 17) - 1)
            s1 += m_w
            s2 += m_w * m_w
        values.append(lpa.cn0_dbhz(s1 * s1, 2 * (s2 * WINDOW - s1 * s1), ms))
        estimates.append(tuple(values))
    return estimates


def trial(task):
    """One locked channel: the estimator's windows after settling, and the C/N0 at the estimator's input.

    The channel starts on the true carrier and code, so the loops are locked from the
    start. The very early and very late taps sit one chip off the prompt, where the
    code correlation is zero, so they measure the noise of a dump. The signal is the
    mean prompt I, which the PLL keeps on the I axis and which has no data bits.
    """
    cn0_dbhz, dump_ms, drift, seed, length_ms = task
    rng = np.random.default_rng(1000 * seed + int(10 * cn0_dbhz) + dump_ms + int(drift))
    signal = trksig.l1ca(PRN, cn0_dbhz=cn0_dbhz, doppler=DOPPLER_HZ, drift=drift, code_phase=rng.uniform(0, 1023),
                         carrier_phase=rng.random())
    stream = trksig.stream_samples([signal], RATE, 0, 10 * int(length_ms * RATE_HZ / 1000), rng, sigma=SIGMA)
    start = trk.start_for(signal, START_TICK, RATE_HZ)
    config = trk.ChannelConfig(fields=cgen.ca_fields(PRN), dump_ms=dump_ms, epoch_steps=1023, spacing_el=128,
                               spacing_v=256)
    pll, fll, dll = LOOPS[dump_ms]
    dump_s = dump_ms * 1e-3
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(RATE_HZ, dump_s, pll_bn=pll, fll_bn=fll)
    dk1, dk2, dg = trkloop.code_coefficients(RATE_HZ, dump_s, dll_bn=dll)
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=WINDOW_LOG2))
    assist.coefficients[0] = lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)

    # note every closed window as the dumps go through the loop assist
    windows = []
    handle = assist.handle

    def watched(dump, gen):
        out = handle(dump, gen)
        if assist.state[0].cn_count == 0 and not out.stale:
            windows.append((dump.tick, assist.state[0].cn0))
        return out

    assist.handle = watched
    dumps, outcomes = trkloop.close_loop(trk.Channel(config, start), stream, assist)
    settle_tick = START_TICK + SETTLE_MS[dump_ms] * trksig.TICK_HZ // 1000
    estimates = window_estimates(dumps)
    assert [(t, c) for t, _, c, *_ in estimates] == windows, "window arithmetic differs from the model's"
    values = [values for tick, *values in estimates if tick >= settle_tick]
    steady = [d for d in dumps if d.tick >= settle_tick]
    # the C/N0 at the estimator's input: Q's spread is the noise of one component, and I's power less that
    # noise is the signal, which neither cycle slips nor a static phase error disturb
    in_phase = np.array([d.sums[4] for d in steady], dtype=np.float64)
    quadrature = np.array([d.sums[5] for d in steady], dtype=np.float64)
    noise_power = 2.0 * np.var(quadrature)
    signal_power = np.mean(in_phase**2) - np.var(quadrature)
    losses = sum("loss" in o.events for o in outcomes)
    return dict(cn0=cn0_dbhz, dump_ms=dump_ms, drift=drift, seed=seed, values=values,
                input_dbhz=db(signal_power / noise_power / dump_s), losses=losses)


def handoff_trial(task):
    """Acceptance case 6's tracking on the model: 45 dB-Hz, 20 Hz/s, a start off in carrier and code.

    The signal goes through 2-bit port samples and the front-end model as at the
    top level, because the decimation filters round the code correlation. On raw
    samples at exactly two per chip the early-minus-late discriminator has flat
    steps, and a code error left by the start comes back each time the code slides
    half a chip across the sample grid. Returns the carrier error every 50 dumps,
    the dumps with lock events, every window's estimate and the bit-sync decision
    against the true edge.
    """
    error_hz, seed, length_ms = task
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, 64)
    signal = trksig.l1ca(PRN, data=data, cn0_dbhz=45.0, doppler=5_630.0, drift=20.0, code_phase=rng.uniform(0, 1023),
                         carrier_phase=rng.random())
    ports, _ = trksig.port_samples([signal], int(length_ms * trksig.TICK_HZ) // 1000, rng, bits=2)
    stream = fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, RATE)
    start = trk.start_for(signal, START_TICK, RATE_HZ)
    start.carr_freq = trk.hz_to_word(signal.doppler_at(START_TICK) + error_hz, RATE_HZ) & 0xFFFFFFFF
    # the decimation filters delay the 2.046 Msps stream by 31 ticks, and the hand-off of the shortened run
    # left the channel about 0.31 chips behind the code it sees
    position = (start.chip + start.code_phase / 2**32 - 31 * signal.chip_rate / trksig.TICK_HZ - 0.31) % 1023
    start.chip, start.code_phase = int(position), int(position % 1 * 2**32)
    config = trk.ChannelConfig(fields=cgen.ca_fields(PRN), dump_ms=1, epoch_steps=1023, spacing_el=128,
                               spacing_v=256)
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(RATE_HZ, 1e-3, pll_bn=15.0, fll_bn=10.0)
    dk1, dk2, dg = trkloop.code_coefficients(RATE_HZ, 1e-3, dll_bn=1.0)
    assist = lpa.LoopAssist()
    assist.coefficients[0] = lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)
    dumps, outcomes = trkloop.close_loop(trk.Channel(config, start), stream, assist)
    errors = [round(trk.signed32(d.carr_freq) * RATE_HZ / 2**32 - signal.doppler_at(d.tick)) for d in dumps[::50]]
    events = [(k, e) for k, o in enumerate(outcomes) for e in o.events if e in ("lock", "loss", "bitsync")]
    estimates = window_estimates(dumps)
    windows = [round(v / 256, 1) for _, v, *_ in estimates]
    folded = [round(v / 256, 1) for _, _, v, *_ in estimates]
    first_period = math.floor(signal.code_chips([dumps[0].first_tick])[0] / 1023)
    decision = next((o.bitsync for o in outcomes if o.bitsync is not None), None)
    return dict(error_hz=error_hz, seed=seed, errors=errors, events=events, windows=windows, folded=folded,
                decision=decision,
                edge=(1 - first_period) % 20)


def summary(results, dump_ms, drift, cn0_dbhz, form):
    rows = [r for r in results if r["dump_ms"] == dump_ms and r["drift"] == drift and r["cn0"] == cn0_dbhz]
    values = [v[form] for r in rows for v in r["values"]]
    errors = np.array([v / 256 - cn0_dbhz for v in values])
    correlators = np.mean([r["input_dbhz"] for r in rows]) - cn0_dbhz
    return dict(windows=len(values), mean=errors.mean(), spread=errors.std(), low=errors.min(), high=errors.max(),
                input=correlators, against_input=errors.mean() - correlators,
                capped=sum(v == lpa.CN0_MAX for v in values), losses=sum(r["losses"] for r in rows))


def verdict(row, dump_ms, cn0_dbhz):
    bounds = limits(dump_ms, cn0_dbhz)
    if bounds is None:
        return "no limit"
    if row["windows"] == 0:
        return "MISS (no windows)"
    if row["capped"]:
        return "MISS (saturated)"
    low, high = bounds
    return "pass" if low <= row["against_input"] <= high else "MISS"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, nargs="+", default=[25.0, 30.0, 35.0, 40.0, 45.0, 50.0, 55.0])
    parser.add_argument("--dump-ms", type=int, nargs="+", default=[1, 5, 20], choices=sorted(LOOPS))
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--length-ms", type=int, default=0,
                        help="run length, 0 for the settling time plus 40, 16 or 8 windows at 1, 5 or 20 ms")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--handoff", type=float, nargs="*", default=None,
                        help="instead, acceptance case 6's tracking from these carrier errors in Hz")
    args = parser.parse_args()

    if args.handoff is not None:
        tasks = [(error, 61 + seed, args.length_ms or 1_000) for error in args.handoff for seed in range(args.seeds)]
        with multiprocessing.Pool(args.jobs) as pool:
            for r in pool.map(handoff_trial, tasks):
                print(f"start {r['error_hz']:+.0f} Hz, seed {r['seed']}: carrier error every 50 dumps {r['errors']} Hz")
                print(f"  events {r['events']}, bit sync {r['decision']} (true edge {r['edge']})")
                print(f"  windows of 32 dumps (dB-Hz): {r['windows']}")
                print(f"  the same in the quadrature-mean form: {r['folded']}")
        return 0

    tasks = []
    for dump_ms in args.dump_ms:
        length = args.length_ms or SETTLE_MS[dump_ms] + WINDOWS[dump_ms] * dump_ms * WINDOW
        tasks += [(cn0, dump_ms, drift, seed, length) for drift in DRIFTS[dump_ms] for cn0 in args.cn0
                  for seed in range(args.seeds)]
    started = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(trial, tasks)
    print(f"{len(tasks)} runs of {args.seeds} seeds, windows of {WINDOW} dumps, {time.time() - started:.0f} s")

    print("Specified estimator, errors in dB: the C/N0 at the correlators against the truth, the estimate against "
          "the truth (mean ± standard deviation over the windows after settling, [lowest, highest] window), "
          "and the mean estimate against the C/N0 at the correlators, which the limit applies to")
    print("dump  drift    C/N0 windows correlators  estimate                        against   limit          "
          "verdict            capped losses")
    misses = 0
    for dump_ms in args.dump_ms:
        for drift in DRIFTS[dump_ms]:
            for cn0 in args.cn0:
                r = summary(results, dump_ms, drift, cn0, 1)
                bounds = limits(dump_ms, cn0)
                limit = f"{bounds[0]:+.0f} to {bounds[1]:+.0f} dB" if bounds else "none"
                outcome = verdict(r, dump_ms, cn0)
                misses += outcome.startswith("MISS")
                print(f"{dump_ms:2d} ms {drift:3.0f} Hz/s {cn0:4.0f} {r['windows']:5d}   {r['input']:+6.2f}      "
                      f"{r['mean']:+5.2f} ±{r['spread']:4.2f} [{r['low']:+5.1f},{r['high']:+5.1f}]  "
                      f"{r['against_input']:+6.2f}   {limit:14s} {outcome:18s} {r['capped']:3d} {r['losses']:5d}")
    print(f"{misses} points outside the limit")

    print("Other forms, mean error against the truth in dB [windows at 65,535]")
    forms = ("without S3 (first form)", "with S3 (specified)", "S3 and headroom", "envelope")
    print("dump  drift    C/N0  " + "".join(f"{name:26s}" for name in forms))
    for dump_ms in args.dump_ms:
        for drift in DRIFTS[dump_ms]:
            for cn0 in args.cn0:
                rows = [summary(results, dump_ms, drift, cn0, form) for form in range(len(forms))]
                text = "".join(f"{r['mean']:+6.2f} [{r['capped']:3d}]{'':14s}" for r in rows)
                print(f"{dump_ms:2d} ms {drift:3.0f} Hz/s {cn0:4.0f}  {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""BOC acceptance case, hand-off step: the search's report handed off into a BOC(1,1) pilot channel at 40 dB-Hz."""
import argparse
import dataclasses
import multiprocessing
import pathlib
import sys
import time
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import accept_boc  # noqa: E402
from accept_l5 import circular_distance  # noqa: E402
from mgn_model import boc, fe, firmware, gen, job, lpa, segment, trk, trkloop  # noqa: E402
from mgn_model.tickorder import wrap  # noqa: E402

CN0_DBHZ = 40.0
SEEDS = 20
PASSES = 4
TRACK_MS = 400
CHANNEL = 0
RATE_HZ = accept_boc.RATE_HZ
TICKS = accept_boc.TICKS_PER_SAMPLE
LENGTH = accept_boc.CODE_LENGTH
PERIOD_SAMPLES = accept_boc.PERIOD_SAMPLES
PERIOD_POINTS = accept_boc.PERIOD_POINTS
GROUP_DELAY = fe.GROUP_DELAY_TICKS[fe.RATE_4M]

# the capture starts this far into the play
CAPTURE_LEAD_TICKS = 2_000
HO_MARGIN = 1_000
HO_RATIO = 0x2A8E4C
RECENTRE_TAG = 0xC0

# 1 ms epochs on the 4,092-chip code keep the FLL's range at ±250 Hz
EPOCH_STEPS = 1023
SPACING_EL = 32
SPACING_V = 128
PLL_BN, FLL_BN, DLL_BN = 15.0, 10.0, 5.0
SPM_WINDOW, SPM_MARGIN = 100, 64
# at 40 dB-Hz a 1 ms prompt reads about 0.26 rad of phase noise, so a locked channel's lock average sits
# near 2,500 and the reset PL_ON of 2,048 flickers; noise alone still reads 8,192
SETTINGS = lpa.Settings(pl_on=0x1000, pl_off=0x1800, pl_shift=4)
LOOP_LATENCY_TICKS = 120

# pass marks at the end of the run
CODE_LIMIT_CHIPS = 0.15
CARRIER_LIMIT_HZ = 5.0
CARRIER_MEAN_DUMPS = 100


def port_samples(seed, count, cn0=CN0_DBHZ, chunk=1 << 21):
    """2-bit port samples of both components at 20.46 Msps; sample 0 is time 0 of the signal."""
    data, pilot = accept_boc.satellites(seed, cn0)
    stream = gen.Stream(rate=gen.FS_FE, satellites=[data, pilot])
    rng = np.random.default_rng(seed + 7919)
    parts = [gen.front_end(stream, min(chunk, count - start), rng, bits=2, step=gen.AGC_STEP[2], start=start)
             for start in range(0, count, chunk)]
    ports = gen.FrontEndSamples(*(np.concatenate([getattr(p, name) for p in parts])
                                  for name in ("i", "q", "mode", "valid")))
    return ports, data, pilot


def stream_a(ports, t0):
    return fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, fe.RATE_4M, first_tick=t0)


def snap_threshold(out, tick):
    """THRESH for the snapshot, from the level of a snapshot's length of stream A from this tick."""
    index = int(np.searchsorted(out.tick, tick))
    window = slice(index, index + accept_boc.SNAPSHOT_SAMPLES)
    values = np.concatenate([out.i[window], out.q[window]]).astype(np.float64)
    return int(round(gen.SNAP_THRESHOLD * np.std(values)))


def snapshot(out, first, threshold):
    index = int(np.searchsorted(out.tick, first))
    assert out.tick[index] == first, f"tick {first} is no sample of stream A"
    window = slice(index, index + accept_boc.SNAPSHOT_SAMPLES)
    codes_i = gen.snap_quantize(out.i[window], threshold)
    codes_q = gen.snap_quantize(out.q[window], threshold)
    assert len(codes_i) == accept_boc.SNAPSHOT_SAMPLES, "the stream does not fill the snapshot"
    return codes_i, codes_q


@dataclass
class JobResult:
    desc: list
    report: list
    dump: list
    psnr: float
    window_index: int
    point: int
    carrier: int
    ref_tick: int
    seq: int = None


def run_job(desc, codes_i, codes_q, memory, offset=0):
    """A segmented job on the snapshot, whose sample 0 is offset samples into it."""
    outcome = segment.run(desc, codes_i[offset:], codes_q[offset:], job.generator(desc, memory=memory))
    fields = firmware.report_fields(outcome.report)
    peak = fields["peaks"][0]
    point = (firmware.unpack(desc, "win_start") + peak["point"]) % PERIOD_POINTS
    return JobResult(desc=desc, report=outcome.report, dump=outcome.dump, psnr=fields["psnr"] / 256.0,
                     window_index=peak["point"], point=point, carrier=peak["carrier"], ref_tick=fields["ref_tick"])


def bin_jobs(descs, carrier_hz):
    return [d for d in descs if accept_boc.job_carrier(d) == carrier_hz]


def recentre_shift(point):
    """Samples to move a job's start by so that a peak at this code point lands mid-window of a first-half job."""
    return round((point - accept_boc.HALF) * PERIOD_SAMPLES / PERIOD_POINTS) % PERIOD_SAMPLES


def recentre_job(best, passes, first, dump_addr=None):
    """A job of the peak's bin in a first-half window, from a start that puts the peak mid-window."""
    shift = recentre_shift(best.point)
    desc = accept_boc.search_job(accept_boc.job_carrier(best.desc), passes, RECENTRE_TAG,
                                 start_tick=first + TICKS * shift, dump_addr=dump_addr, win_start=0)
    assert shift + segment.samples_needed(desc) <= accept_boc.SNAPSHOT_SAMPLES, "re-centred job outside the snapshot"
    return desc, shift


def job_fields(desc):
    names = ("start_tick", "rate", "carr_freq", "carr_rate", "point_rate", "chip_rate", "gen_len", "segment",
             "segments", "log2n", "win_start")
    return lpa.JobFields(**{name: firmware.unpack(desc, name) for name in names})


def handoff(result, t_start):
    return lpa.handoff(job_fields(result.desc), result.ref_tick, result.window_index, result.carrier, t_start,
                       HO_RATIO)


def true_chip(pilot, tick, t0):
    """The pilot's code chip that a stream-A sample of this tick carries, behind the decimation filter."""
    return float(gen.satellite_chips(pilot, (tick - t0 - GROUP_DELAY) / gen.FS_FE)) % LENGTH


def chip_error(position, pilot, tick, t0):
    return (position - true_chip(pilot, tick, t0) + LENGTH / 2) % LENGTH - LENGTH / 2


def channel_config(memory):
    fields = boc.memory_fields(LENGTH, accept_boc.PILOT_BASE, boc_k=2)
    return trk.ChannelConfig(fields=fields, memory=memory, dump_ms=1, epoch_steps=EPOCH_STEPS,
                             spacing_el=SPACING_EL, spacing_v=SPACING_V)


def boc_code_gain(dll_bn, spacing_el=SPACING_EL, dump_s=1e-3):
    """DK1 and DG of a first-order DLL on BOC(1,1), whose main peak falls three times as fast as a BPSK one:
    inside the early and late offset d, the normalized discriminator reads 3τ / (1 - 3d) for an error τ."""
    d = spacing_el / 256
    unit = 2**32 / RATE_HZ * 2**24
    chips_per_count = (1 - 3 * d) / 3 / 32768
    for shift in range(16):
        dk1 = round(4 * dll_bn * chips_per_count * unit / 2**shift)
        if abs(dk1) <= 32767:
            return dk1, shift
    raise ValueError("code loop gain too large")


def coefficients(pll_bn=PLL_BN, fll_bn=FLL_BN, dll_bn=DLL_BN):
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(RATE_HZ, 1e-3, pll_bn=pll_bn, fll_bn=fll_bn)
    dk1, dg = boc_code_gain(dll_bn)
    return lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=0, dg=dg)


class FirmwareAssist(lpa.LoopAssist):
    """The loop assist with firmware clearing CKF after the dump that sets PLOCK. With 1 ms dumps at 40 dB-Hz
    the FLL's noise alone slips the Costas loop by half a cycle now and then, so it only serves the pull-in."""

    def __init__(self, coefs):
        super().__init__(SETTINGS)
        self.coefficients[CHANNEL] = coefs
        self.monitor.configure(CHANNEL, on=True, window=SPM_WINDOW, margin=SPM_MARGIN)
        self.fll_cleared_after = None
        self.handled = 0

    def handle(self, dump, trk_gen):
        out = super().handle(dump, trk_gen)
        if dump.ch == CHANNEL and "lock" in out.events and self.fll_cleared_after is None:
            self.fll_cleared_after = dump.tick
            self.coefficients[CHANNEL] = dataclasses.replace(self.coefficients[CHANNEL], ckf=0)
        return out


def loop_assist(coefs=None):
    return FirmwareAssist(coefs or coefficients())


def start_of(ho):
    return trk.Start(tick=ho.tick, chip=ho.chip, code_phase=ho.code_phase, carr_phase=0, carr_freq=ho.carr_freq,
                     code_freq=ho.code_freq)


def clip_stream(out, last_tick):
    keep = out.tick <= last_tick
    return fe.StreamOut(out.tick[keep], out.i[keep], out.q[keep], out.gap[keep])


@dataclass
class Tracking:
    dumps: list
    outcomes: list
    channel: object
    lock_dump: int = None
    losses: int = 0
    jumps: list = field(default_factory=list)


def track(out, start, memory, track_ms=TRACK_MS, coefs=None):
    channel = trk.Channel(channel_config(memory), start)
    assist = loop_assist(coefs)
    last = wrap(start.tick + int(track_ms * 1e-3 * gen.FS_FE))
    dumps, outcomes = trkloop.close_loop(channel, clip_stream(out, last), assist, channel_index=CHANNEL,
                                         latency_ticks=LOOP_LATENCY_TICKS)
    result = Tracking(dumps=dumps, outcomes=outcomes, channel=channel)
    for k, outcome in enumerate(outcomes):
        if "lock" in outcome.events and result.lock_dump is None:
            result.lock_dump = k
        result.losses += "loss" in outcome.events
        if outcome.side_peak is not None and outcome.side_peak.jump is not None:
            result.jumps.append((k, outcome.side_peak.direction))
    result.assist = assist
    return result


def end_position(channel):
    """Tick of the sample after the last one taken, and the prompt's code position there in chips."""
    return channel.previous_tick + TICKS, (channel.code_total / 2**32) % LENGTH


def mean_carrier(outcomes, count=CARRIER_MEAN_DUMPS):
    """Mean of the last carrier words in Hz; one word carries the proportional term's noise."""
    words = [o.update[0] for o in outcomes if o.update is not None][-count:]
    return float(np.mean([trk.signed32(w) for w in words])) * RATE_HZ / 2**32


def command_tick(first, passes):
    """Where the study issues the command: after the samples of the search, with room for a re-centred job."""
    return first + TICKS * PERIOD_SAMPLES * (passes + 6)


def trial(task):
    seed, passes, track_ms, cn0, recentre = task
    started = time.time()
    t0 = 1_000
    first_guess = t0 + CAPTURE_LEAD_TICKS
    t_cmd = command_tick(first_guess, passes)
    count = max(t_cmd - t0 + HO_MARGIN + int((track_ms + 5) * 1e-3 * gen.FS_FE),
                first_guess - t0 + TICKS * (accept_boc.SNAPSHOT_SAMPLES + 16))
    ports, data, pilot = port_samples(seed, count, cn0)
    out = stream_a(ports, t0)
    first = int(out.tick[np.searchsorted(out.tick, first_guess)])
    threshold = snap_threshold(out, t0)
    codes_i, codes_q = snapshot(out, first, threshold)
    memory = accept_boc.memory_for(accept_boc.codes_for(seed)[1])

    # whole search, strongest job
    results = [run_job(d, codes_i, codes_q, memory) for d in accept_boc.jobs(passes, start_tick=first)]
    best = max(results, key=lambda r: r.psnr)
    truth_point = accept_boc.true_point(pilot, first - t0 - GROUP_DELAY)
    distance = circular_distance(best.point, truth_point, PERIOD_POINTS)
    right_bin = abs(accept_boc.job_carrier(best.desc) - pilot.doppler) <= accept_boc.BIN_HZ / 2 + accept_boc.EDGE_HZ
    second_half = firmware.unpack(best.desc, "win_start") != 0

    t_start = lpa.start_tick(t_cmd, HO_MARGIN)
    direct = handoff(best, t_start)
    direct_error = chip_error(direct.chip + direct.code_phase / 2**32, pilot, t_start, t0)
    handed = best
    recentred = recentre and second_half
    if recentred:
        desc, shift = recentre_job(best, passes, first)
        handed = run_job(desc, codes_i, codes_q, memory, offset=shift)
    ho = handoff(handed, t_start)
    refusal = trk.refusal(channel_config(memory), ho.code_freq)
    start = start_of(ho)
    start_error = chip_error(ho.chip + ho.code_phase / 2**32, pilot, t_start, t0)
    carrier_start = trk.signed32(ho.carr_freq) * RATE_HZ / 2**32 - pilot.doppler

    tracking = track(out, start, memory, track_ms)
    end_tick, position = end_position(tracking.channel)
    end_error = chip_error(position, pilot, end_tick, t0)
    state = tracking.assist.state[CHANNEL]
    carrier_end = mean_carrier(tracking.outcomes) - pilot.doppler
    lock_ms = None
    if tracking.lock_dump is not None:
        lock_ms = (tracking.dumps[tracking.lock_dump].tick - start.tick) / gen.FS_FE * 1e3
    # a refused hand-off starts no channel; the run after it shows what the loops would have done
    locked = bool(state.plock and abs(end_error) <= CODE_LIMIT_CHIPS and abs(carrier_end) <= CARRIER_LIMIT_HZ)
    right_cell = bool(right_bin and distance <= accept_boc.CELL_POINTS)
    ok = right_cell and locked and not refusal
    return dict(seed=seed, psnr=best.psnr, point=best.point, truth_point=truth_point, distance=distance,
                right_cell=right_cell, second_half=second_half, recentred=recentred,
                direct_error=direct_error, recentre_psnr=handed.psnr if recentred else None,
                start_error=start_error, carrier_start=carrier_start, doppler=pilot.doppler, lock_ms=lock_ms,
                losses=tracking.losses, jumps=tracking.jumps, plock=state.plock, cn0=state.cn0 / 256,
                end_error=end_error, carrier_end=carrier_end, dumps=len(tracking.dumps), refusal=refusal,
                code_freq=ho.code_freq, locked=locked, ok=bool(ok),
                seconds=time.time() - started)


def run_task(task):
    if task[0] == "noise":
        return accept_boc.trial(task[1:])
    return trial(task[1:])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--first-seed", type=int, default=0)
    parser.add_argument("--noise-trials", type=int, default=accept_boc.NOISE_TRIALS)
    parser.add_argument("--passes", type=int, default=PASSES)
    parser.add_argument("--track-ms", type=int, default=TRACK_MS)
    parser.add_argument("--cn0", type=float, default=CN0_DBHZ, help="C/N0 of each component, dB-Hz")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--recentre", action="store_true",
                        help="search a second-half peak again in a first-half window and hand that report off")
    args = parser.parse_args()
    started = time.time()
    coefs = coefficients()
    print(f"search: {2 * len(accept_boc.BINS)} half-code jobs of {args.passes} passes, {args.cn0:.0f} dB-Hz per "
          f"component, {args.noise_trials} noise-only searches for the threshold; hand-off into a BOC(1,1) pilot "
          f"channel, 1 ms dumps (EPOCH_STEPS {EPOCH_STEPS}), SPACING EL {SPACING_EL} V {SPACING_V}, PLL {PLL_BN:g} Hz, "
          f"FLL {FLL_BN:g} Hz until PLOCK, DLL {DLL_BN:g} Hz ({coefs}), PL_ON {SETTINGS.pl_on:#x} PL_OFF "
          f"{SETTINGS.pl_off:#x} PL_SHIFT {SETTINGS.pl_shift}, monitor WINDOW {SPM_WINDOW} MARGIN {SPM_MARGIN}; "
          f"{args.track_ms} ms of tracking; "
          f"{'second-half peaks re-centred' if args.recentre else 'every report handed off as it stands'}", flush=True)
    tasks = [("signal", seed, args.passes, args.track_ms, args.cn0, args.recentre)
             for seed in range(args.first_seed, args.first_seed + args.seeds)]
    tasks += [("noise", accept_boc.NOISE_SEED_BASE + k, args.passes, False, args.cn0) for k in range(args.noise_trials)]
    results, noise = [], []
    with multiprocessing.Pool(args.jobs) as pool:
        for r in pool.imap_unordered(run_task, tasks):
            if "signal" in r:
                noise.append(r["psnr"])
                continue
            lock = "none" if r["lock_ms"] is None else f"{r['lock_ms']:.0f} ms"
            print(f"seed {r['seed']}: PSNR {r['psnr']:.2f} dB, point {r['point']} (signal {r['truth_point']:.1f} at "
                  f"{r['doppler']:+.1f} Hz, {'right' if r['right_cell'] else 'WRONG'} cell), "
                  + ("first half; " if not r["second_half"] else
                     f"second half, direct hand-off {r['direct_error']:+.3f} chips off, re-centred PSNR "
                     f"{r['recentre_psnr']:.2f} dB; " if r["recentred"] else "second half; ")
                  + (f"REFUSED (reason {r['refusal']}, CODE_FREQ {r['code_freq']:#x}), run anyway: " if r["refusal"]
                     else "taken, ")
                  + f"start {r['start_error']:+.3f} chips and {r['carrier_start']:+.1f} Hz off; lock at {lock}, "
                  f"{r['losses']} losses, jumps {r['jumps']}; end {r['end_error']:+.4f} chips and "
                  f"{r['carrier_end']:+.2f} Hz off, PLOCK {int(r['plock'])}, C/N0 {r['cn0']:.1f} dB-Hz: "
                  f"{'pass' if r['ok'] else 'FAIL'} ({r['seconds']:.0f} s)", flush=True)
            results.append(r)

    threshold = accept_boc.threshold_for(noise, accept_boc.FALSE_ALARM) if noise else None
    detected = sum(threshold is not None and r["psnr"] >= threshold for r in results)
    good = [r["ok"] and threshold is not None and r["psnr"] >= threshold for r in results]
    passed = sum(good)
    locks = [r["lock_ms"] for r in results if r["lock_ms"] is not None]
    starts = [abs(r["start_error"]) for r in results]
    ends = [abs(r["end_error"]) for r in results]
    if threshold is None:
        print("no noise-only search ran, so no threshold")
    else:
        print(f"threshold {threshold:.3f} dB for a false-alarm rate of {accept_boc.FALSE_ALARM:g} per search from "
              f"{len(noise)} noise-only searches (strongest {max(noise):.2f} dB); {detected} of {len(results)} "
              f"searches reach it")
    second = [g for r, g in zip(results, good) if r["second_half"]]
    print(f"right cell in {sum(r['right_cell'] for r in results)} of {len(results)}; "
          f"{len(second)} strongest reports in a second-half window, {sum(second)} of them pass; "
          f"start error up to {max(starts):.3f} chips; lock after {min(locks, default=0):.0f} to "
          f"{max(locks, default=0):.0f} ms; {sum(r['losses'] for r in results)} losses; "
          f"{sum(len(r['jumps']) for r in results)} jumps; end error up to {max(ends):.4f} chips")
    refused = [r for r in results if r["refusal"]]
    dopplers = ", ".join(f"{r['doppler']:+.0f}" for r in sorted(refused, key=lambda r: r["doppler"]))
    where = f" (Doppler {dopplers} Hz)" if refused else ""
    print(f"hand-off refused in {len(refused)} of {len(results)} seeds{where}; locked on the main peak in "
          f"{sum(r['locked'] for r in results)} of {len(results)} runs, refused ones included")
    ok = passed == len(results) and threshold is not None
    print(f"detected and locked on the main peak (PLOCK, within {CODE_LIMIT_CHIPS} chips and {CARRIER_LIMIT_HZ} Hz) "
          f"in {passed} of {len(results)} seeds; {time.time() - started:.0f} s: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

"""Acceptance case 6 at full C/A length under Verilator: a cold-search report handed off into tracking,
through phase lock and bit sync (make acceptance-trk, by hand)."""
import math
import os

import cocotb
import numpy as np

from mgn_model import cgen as model_cgen
from mgn_model import firmware as model_fw
from mgn_model import lpa, trk, trkloop, trksig
from top_trk import PAGE, TRK_PAGE_OFFSETS, TRK_REG, RATE_HZ, TrackingTop, Watched

PRN = 7
CN0_DBHZ = 45.0
DOPPLER_HZ = 5_630.0
DRIFT_HZ_S = 20.0
SAMPLES_PER_MS = 20_460


@cocotb.test()
async def acceptance_handoff_to_lock(tb):
    """A PCND job over MGN_ACCEPT6_PASSES passes finds an L1 C/A signal in rotation +6. A refine job of
    MGN_ACCEPT6_REFINE passes with three carrier sub-offsets around that rotation narrows the carrier to a
    third of a bin (0 skips it). The hand-off starts channel MGN_ACCEPT6_CH (0 unless set) on the last
    report's peak and the loops run for MGN_ACCEPT6_MS milliseconds of 1 ms dumps."""
    passes = int(os.environ.get("MGN_ACCEPT6_PASSES", "4"))
    refine_passes = int(os.environ.get("MGN_ACCEPT6_REFINE", "10"))
    track_ms = int(os.environ.get("MGN_ACCEPT6_MS", "600"))
    ch = int(os.environ.get("MGN_ACCEPT6_CH", "0"))
    settings = lpa.Settings(bs_min=int(os.environ.get("MGN_ACCEPT6_BS_MIN", "8")))
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    rng = np.random.default_rng(seed + 60)
    top = TrackingTop(tb)
    rate = trksig.RATE_2M
    rate_hz = RATE_HZ[rate]
    await top.start(rate_a=rate, rate_b=trksig.RATE_20M)
    data = rng.integers(0, 2, 64)
    signal = trksig.l1ca(PRN, data=data, cn0_dbhz=CN0_DBHZ, doppler=DOPPLER_HZ, drift=DRIFT_HZ_S,
                         code_phase=rng.uniform(0, 1023), carrier_phase=rng.random())
    samples = (passes + refine_passes + track_ms + 45) * SAMPLES_PER_MS
    await top.play([signal], [], samples, rng, bits=2)
    tb._log.info(f"playing {samples} samples, {passes} + {refine_passes} passes, {track_ms} ms of tracking")

    # cold search over 16 rotations
    job = model_fw.Job(code_length=1023, rate=rate, log2n=11, nrot=16, rot_first=-8, passes=passes,
                       detector=model_fw.DET_PCND, generator=model_cgen.ca_fields(PRN), tag=0x66, thresh_db=6.0)
    job.start_tick = top.capture_tick + 100
    rotation_hz = rate_hz / job.spp_exact()
    report, peak, desc = await run_job(top, job, [(job.rot_first + b) * rotation_hz for b in range(16)], signal)

    # refine: one rotation, sub-offsets a third of a bin either side, starting a whole number of code periods
    # after the cold job so that the code phase stays in the same point
    if refine_passes:
        centre = (job.rot_first + peak.bin) * rotation_hz
        periods = math.ceil((top.now_tick() - job.start_tick) / SAMPLES_PER_MS) + 2
        refine = model_fw.Job(code_length=1023, rate=rate, log2n=11, nrot=1, nsub=3, passes=refine_passes,
                              carrier=centre - rotation_hz / 3, sub_step=rotation_hz / 3,
                              detector=model_fw.DET_PCND, generator=model_cgen.ca_fields(PRN), tag=0x67,
                              thresh_db=6.0)
        refine.start_tick = job.start_tick + periods * SAMPLES_PER_MS
        report, peak, desc = await run_job(top, refine, [centre + (s - 1) * rotation_hz / 3 for s in range(3)], signal)

    # channel 0 on the report's peak, loops of 15 Hz (PLL), 10 Hz (FLL) and 1 Hz (DLL) at 1 ms
    config = trk.ChannelConfig(fields=model_cgen.ca_fields(PRN), dump_ms=1, epoch_steps=1023, spacing_el=128,
                               spacing_v=256)
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(rate_hz, 1e-3, pll_bn=15.0, fll_bn=10.0)
    dk1, dk2, dg = trkloop.code_coefficients(rate_hz, 1e-3, dll_bn=1.0)
    coefficients = lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)
    await top.set_coefficients(ch, coefficients)
    await top.lpa_write("LOCK_CFG", settings.pl_shift | settings.cn_log2w << 8 | settings.bs_min << 16)
    for name, value in config.register_writes(0):
        await top.trk_write(PAGE * ch + TRK_PAGE_OFFSETS[name], value)
    await top.lpa_write("HO_SEQ", report.seq)
    command_tick = top.now_tick()
    status = await top.handoff(ch)
    assert status >> 4 & 7 == lpa.TAKEN, f"hand-off result {status >> 4 & 7}"
    got = await top.check_handoff(desc, report, peak)

    # review case R1: start within a code period, phase within half a sample of the report carried forward
    local, ref_local = got["tick"] - top.t0, report.ref_tick - top.t0
    reported = -(peak.point + 0.5) * 1023 / 2048
    true_rate = np.mean([signal.chip_rate_at(t) for t in np.linspace(ref_local, local, 33)])
    carried = reported + true_rate * (local - ref_local) / trksig.TICK_HZ
    loaded = got["chip"] + got["code_phase"] / 2**32
    error = (loaded - carried + 511.5) % 1023 - 511.5
    true_error = (loaded - signal.code_chips([local])[0] + 511.5) % 1023 - 511.5
    half_sample = 0.5 * 1.023e6 / rate_hz
    offset_hz = trk.signed32(got["carr_freq"]) * rate_hz / 2**32 - signal.doppler_at(local)
    tb._log.info(f"hand-off {got['tick'] - command_tick} ticks after the command, {(local - ref_local) / 20460:.1f} ms "
                 f"after the reference tick; phase {error:+.4f} chips from the report, {true_error:+.4f} chips from "
                 f"the signal; carrier {offset_hz:+.1f} Hz off")
    assert got["tick"] - command_tick < 20_460, "start more than one code period after the command"
    assert abs(error) < half_sample, f"phase {error:+.4f} chips off the reported one, limit {half_sample}"

    watched = Watched(channel=ch, stream=0, config=config, gen=1,
                      start=trk.Start(tick=got["tick"], chip=got["chip"], code_phase=got["code_phase"],
                                      carr_phase=0, carr_freq=got["carr_freq"], code_freq=got["code_freq"]))
    watched.words = [(watched.start.tick, watched.start.carr_freq, watched.start.code_freq)]
    top.watched[ch] = watched
    await top.enable_dump_irq()
    # the lock and bit-sync flags are read every 10 ms, which is all the resolution the report needs; the run
    # ends early once the channel is locked, has bit sync and two C/N0 windows have closed since the lock
    lock_tick = None
    decided_tick = None
    end_tick = top.t0 + samples - 3 * SAMPLES_PER_MS
    while top.now_tick() < end_tick:
        await top.follow([ch], min(top.now_tick() + 10 * SAMPLES_PER_MS, end_tick))
        status = await top.lpa_read(0x280 + 4 * ch)
        if lock_tick is None and status & 1:
            lock_tick = top.now_tick()
        if decided_tick is None and status >> 2 & 1:
            decided_tick = top.now_tick()
        words = watched.words[-1]
        offset = trk.signed32(words[1]) * rate_hz / 2**32 - signal.doppler_at(words[0] - top.t0)
        tb._log.info(f"{(top.now_tick() - got['tick']) / SAMPLES_PER_MS:.0f} ms: {len(watched.dumps)} dumps, carrier "
                     f"{offset:+.1f} Hz off, CH_STATUS {status:#010x}, C/N0 {(status >> 16) / 256:.1f} dB-Hz")
        if lock_tick and decided_tick and status & 1 and top.now_tick() - lock_tick > 70 * SAMPLES_PER_MS:
            break

    # the final status is read once the last dump's loop word is in, so the engine has finished that dump and
    # the next one is almost a millisecond away
    count = len(watched.dumps)
    while len(watched.dumps) == count or ch in top.waiting:
        assert top.now_tick() < top.t0 + samples - SAMPLES_PER_MS // 2, "no dump left to read the final status after"
        await top.follow([ch], top.now_tick() + 2_000)
    status = await top.lpa_read(0x280 + 4 * ch)
    tb._log.info(f"tracking followed for {(top.now_tick() - got['tick']) / SAMPLES_PER_MS:.0f} ms")

    # bit-exact chain through the loops, with the bit-sync pulse after the deciding dump
    assist = lpa.LoopAssist(settings)
    assist.coefficients[ch] = coefficients
    decision = None
    lock_dump = None
    windows = []
    first = min(range(len(watched.dumps)), key=lambda k: watched.dumps[k].seq)
    dumps = watched.dumps[first:]
    channel = trk.Channel(config, watched.start, freq_changes=watched.words[1:], gens=[(0, 1)])
    for k, dump in enumerate(dumps):
        bus = trkloop.BusDump.from_sums(ch, dump)
        out = assist.handle(bus, 1)
        if "lock" in out.events and lock_dump is None:
            lock_dump = k
        if assist.state[ch].cn_count == 0:
            windows.append((k, assist.state[ch].cn0))
        if out.bitsync is not None and decision is None:
            decision = (k, out.bitsync)
    if decision is not None:
        channel.bitsync = [(dumps[decision[0]].tick + 1000, decision[1])]
    expected = channel.run(top.outputs[0]).dumps
    problems = top.compare_dumps(watched, expected)
    found, _ = top.check_loop_words(watched, expected, trk_loop_assist(ch, coefficients, settings))
    problems += found
    for text in problems[:12]:
        top.env.log.error(text)
    tb._log.info(f"{len(dumps)} dumps, {len(watched.words) - 1} loop words; {len(problems)} mismatches")
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"

    # lock, C/N0, bit sync
    cn0 = (status >> 16) / 256
    state = assist.state[ch]
    flags = dict(plock=bool(status & 1), clock=bool(status >> 1 & 1), cn0=status >> 16)
    model_flags = dict(plock=state.plock, clock=state.clock, cn0=state.cn0)
    first_period = math.floor(signal.code_chips([expected[0].first_tick - top.t0])[0] / 1023)
    edge = (1 - first_period) % 20
    to_db = [round(value / 256, 1) for _, value in windows]
    settled = [db for (k, _), db in zip(windows, to_db) if lock_dump is not None and k >= lock_dump + 32]
    final = dumps[-1]
    carrier_error = trk.signed32(expected[-1].carr_freq) * rate_hz / 2**32 - signal.doppler_at(final.tick - top.t0)
    lock_ms = None if lock_dump is None else round((dumps[lock_dump].tick - got["tick"]) / 20460)
    tb._log.info(f"phase lock at dump {lock_dump} ({lock_ms} ms after the start), seen by the 10 ms poll {((lock_tick or 0) - got['tick']) / 20460:.0f} ms after it; "
                 f"carrier {carrier_error:+.2f} Hz off at the end")
    tb._log.info(f"C/N0 windows (dB-Hz): {to_db}")
    tb._log.info(f"C/N0 {cn0:.1f} dB-Hz at the end, windows after lock {settled} for {CN0_DBHZ} dB-Hz")
    tb._log.info(f"bit sync at dump {None if decision is None else decision[0]}, seen "
                 f"{((decided_tick or 0) - got['tick']) / 20460:.0f} ms after the start on epoch "
                 f"{status >> 4 & 0x1F} (data edge at {edge})")
    assert flags == model_flags, f"CH_STATUS {status:#010x} reads {flags}, model {model_flags}"
    assert status & 1, "no phase lock at the end"
    assert abs(cn0 - CN0_DBHZ) < 2.0, f"C/N0 estimate {cn0:.1f} dB-Hz for a {CN0_DBHZ} dB-Hz signal"
    assert status >> 2 & 1 and status >> 4 & 0x1F == edge, f"bit sync on epoch {status >> 4 & 0x1F}, data edge {edge}"
    aligned = [d for d in expected if d.flags & 2]
    starts = {math.floor(signal.code_chips([d.first_tick - top.t0])[0] / 1023) % 20 for d in aligned}
    assert starts == {0}, f"aligned dumps begin at code periods {starts} modulo 20, the data bits at 0"


async def run_job(top, job, carriers, signal):
    """Push a job and take its report; the strongest peak must be in the bin nearest the signal's carrier
    halfway through the job."""
    middle = job.start_tick - top.t0 + job.passes * SAMPLES_PER_MS // 2
    signal_bin = int(np.argmin([abs(c - signal.doppler_at(middle)) for c in carriers]))
    desc = job.descriptor()
    result = await top.fw.push(desc)
    assert result.accepted, f"push of job {job.tag:#x} refused with reason {result.reason}"
    (report,) = await top.fw.wait_reports(1, timeout_cycles=(job.passes + 10) * 200_000, poll_cycles=20_000)
    await top.fw.consume(1)
    peak = report.peaks[0]
    top.env.log.info(f"job {job.tag:#x}: status {report.status}, PSNR {report.psnr_db:.1f} dB, peak point "
                     f"{peak.point} bin {peak.bin} ({carriers[peak.bin] - signal.doppler_at(middle):+.0f} Hz from "
                     f"the signal)")
    assert report.status == 0 and peak.valid and peak.bin == signal_bin, \
        f"job {job.tag:#x}: peak in bin {peak.bin}, signal in bin {signal_bin}"
    return report, peak, desc


def trk_loop_assist(channel, coefficients, settings):
    assist = lpa.LoopAssist(settings)
    assist.coefficients[channel] = coefficients
    return assist

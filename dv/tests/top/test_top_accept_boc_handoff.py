"""The BOC acceptance case's hand-off step through the top for one seed, bit-exact to the model (make
acceptance-boc-handoff-rtl, by hand)."""
import dataclasses
import json
import os
import time

import cocotb
import numpy as np

import accept_boc
import accept_boc_handoff as study
from accept_rtl import hex_lines
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import lpa, trk, trkloop, trksig
from mgn_model.tickorder import after
from test_top_boc import JUMP_LATENCY_CYCLES, JUMP_TICK, REFUSE, SPM_CFG, SPM_STATUS
from test_top_jobs import check_report, compare_dump
from test_top_trk import read_latch, start_epochs
from top_jobs import LEAD_IN, StreamSetup
from top_trk import LPA_CH_STATUS, PAGE, TRK_PAGE_OFFSETS, TrackingTop, Watched

SIGNAL_SEED = int(os.environ.get("MGN_BOC_SEED", "0"))
PASSES = int(os.environ.get("MGN_BOC_HO_PASSES", str(study.PASSES)))
TRACK_MS = int(os.environ.get("MGN_BOC_HO_MS", "350"))
RECENTRE = os.environ.get("MGN_BOC_HO_RECENTRE", "0") == "1"
CH = study.CHANNEL
DIRECT_CH = 1
DUMP_BASE = 0x0800_0000
PASS_CYCLES = accept_boc.SEGMENTS * (1 + 2 * 2) * (2 * accept_boc.HALF) + 2000
SAMPLES_PER_MS = 20_460
# the jobs wait for capture, so the hand-off comes about 45 ms into the play
LEAD_MS = 80
CARR_F = 0x180
CH_CONFIG = 8
TRK_STOP = 2


def write_samples(path, ports):
    quiet = np.zeros(LEAD_IN, dtype=np.int64)
    field = model_gen.player_field(ports)
    with open(path, "wb") as handle:
        handle.write(hex_lines(quiet, quiet))
        for start in range(0, len(field), 1 << 21):
            part = field[start:start + (1 << 21)]
            handle.write(hex_lines(part, part))


async def run_job(top, desc, expected, problems):
    """Push a job, take its report and grid dump, and compare both with the model."""
    result = await top.fw.push(desc)
    assert result.accepted, f"push of job {model_fw.unpack(desc, 'tag'):#x} refused with reason {result.reason}"
    (report,) = await top.fw.wait_reports(1, timeout_cycles=(PASSES + 8) * PASS_CYCLES + 3_000_000,
                                          poll_cycles=20_000)
    await top.fw.consume(1)
    try:
        check_report(report, expected, desc, result.seq)
        compare_dump(top.env.mem.qwords(DUMP_BASE, len(expected.dump)), expected.dump, desc)
    except AssertionError as error:
        problems.append(f"job {model_fw.unpack(desc, 'tag'):#x}: {error}")
    expected.seq = result.seq
    fields = model_fw.report_fields(report.words)
    top.env.log.info(f"job {model_fw.unpack(desc, 'tag'):#x}: PSNR {fields['psnr'] / 256:.2f} dB, window index "
                     f"{report.peaks[0].point}, REF_TICK {report.ref_tick}")
    return report


async def hand_off(top, channel, config, report, result):
    for name, value in config.register_writes(0):
        await top.trk_write(PAGE * channel + TRK_PAGE_OFFSETS[name], value)
    await top.lpa_write("HO_SEQ", report.seq)
    await top.lpa_write("HO_CTRL", channel | 1 << 31)
    # the command ends when the channel starts, HO_MARGIN ticks on, so the status is read once after that
    status = 1
    for _ in range(4):
        await top.env.cycles(3 * study.HO_MARGIN + 1_000)
        status = await top.lpa_read("HO_STATUS")
        if not status & 1:
            break
    assert not status & 1, "hand-off still busy"
    got = await top.handoff_words()
    model = study.handoff(result, got["tick"])
    want = dict(tick=model.tick, chip=model.chip, code_phase=model.code_phase, code_freq=model.code_freq,
                carr_freq=model.carr_freq)
    assert got == want, f"hand-off words {got}, model {want}"
    refusal = trk.refusal(config, model.code_freq)
    result_code = status >> 4 & 0xF
    assert result_code == (CH_CONFIG if refusal else lpa.TAKEN), \
        f"hand-off into channel {channel}: result {result_code}, model refusal {refusal}"
    if refusal:
        reason = await top.trk_read(PAGE * channel + REFUSE) & 0xF
        assert reason == refusal, f"REFUSE reads {reason}, model {refusal}"
    return model, refusal


def replay(watched, expected, coefs, cleared_tick):
    """The design's dumps through the model's loop assist, with CKF cleared from the first dump that closed
    after firmware's write: loop words, monitor events, lock and bit sync, in order."""
    assist = lpa.LoopAssist(study.SETTINGS)
    assist.coefficients[CH] = coefs
    assist.monitor.configure(CH, on=True, window=study.SPM_WINDOW, margin=study.SPM_MARGIN)
    updates, events, outcomes = [], [], []
    decision = None
    for dump, model in zip(watched.dumps, expected):
        if cleared_tick is not None and after(dump.tick, cleared_tick):
            assist.coefficients[CH] = dataclasses.replace(coefs, ckf=0)
        bus = trkloop.BusDump.from_sums(CH, dump, model.carr_freq, model.code_freq, boc=True)
        out = assist.handle(bus, watched.gen)
        outcomes.append(out)
        if out.update is not None:
            updates.append(out.update)
        if out.side_peak is not None:
            events.append((dump.tick, out.side_peak))
        if out.bitsync is not None and decision is None:
            decision = (dump.tick, out.bitsync)
    return assist, updates, events, outcomes, decision


@cocotb.test()
async def boc_handoff_one_seed(tb):
    """The E1-like BOC(1,1) signal of the acceptance case at 40 dB-Hz per component, captured one-shot at
    4.092 Msps. The model runs all 18 jobs of the search on the snapshot and the top runs the two of the
    strongest job's bin, which make the same report, at MGN_BOC_HO_PASSES passes. HO_CTRL hands the
    strongest report off as it stands, a second-half window's included, into a BOC(1,1) pilot channel that
    tracks for MGN_BOC_HO_MS milliseconds of 1 ms dumps with the side-peak monitor on, and
    firmware clears CKF at phase lock. Every report, grid dump, hand-off word, tracking dump, loop word,
    jump and SPM_STATUS equals the model; the channel ends in phase lock, its mean carrier within 5 Hz of
    the signal and its code phase at an epoch latch within 0.15 chip of the signal's."""
    started = time.time()
    top = TrackingTop(tb)
    await top.start(rate_a=trksig.RATE_4M, rate_b=trksig.RATE_20M, band_b=0)
    count = (LEAD_MS + TRACK_MS + 10) * SAMPLES_PER_MS
    ports, _, pilot = study.port_samples(SIGNAL_SEED, count)
    memory = accept_boc.memory_for(accept_boc.codes_for(SIGNAL_SEED)[1])

    # stream B at full rate gives the tick of the first sample, then stream A is captured one-shot
    full = StreamSetup(top.env, stream=1)
    await full.start_capture()
    path = top.env.build_dir / "boc_handoff_samples.txt"
    write_samples(path, ports)
    top.env.player.play(path)
    await top.env.cycles(3 * (LEAD_IN + 64))
    top.t0 = t0 = await full.session_tick()
    top.play_cycle = top.env.now_cycles() - 3 * 64
    out = study.stream_a(ports, t0)
    top.outputs = {0: out}
    threshold = study.snap_threshold(out, t0)
    snap = StreamSetup(top.env, stream=0)
    snap.rate = trksig.RATE_4M
    tag = await snap.session_tag()
    await snap.start_capture(one_shot=True, threshold=threshold)
    while await snap.session_tag() == tag:
        assert top.now_tick() < t0 + 10_000, "no capture session on stream A"
        await top.env.cycles(300)
    first = await snap.session_tick()
    codes_i, codes_q = study.snapshot(out, first, threshold)
    await top.env.write("cgen", "MEM_ADDR", accept_boc.PILOT_BASE)
    for offset in range(-(-accept_boc.CODE_LENGTH // 32)):
        await top.env.write("cgen", "MEM_DATA", memory.read(accept_boc.PILOT_BASE + offset))

    # the model's whole search picks the bin; the top runs that bin's two jobs
    searched = [study.run_job(d, codes_i, codes_q, memory)
                for d in accept_boc.jobs(PASSES, start_tick=first, dump_addr=DUMP_BASE)]
    best = max(searched, key=lambda r: r.psnr)
    carrier_hz = accept_boc.job_carrier(best.desc)
    truth = accept_boc.true_point(pilot, first - t0 - study.GROUP_DELAY)
    tb._log.info(f"model search: strongest job {model_fw.unpack(best.desc, 'tag'):#x} at {carrier_hz:+.0f} Hz, PSNR "
                 f"{best.psnr:.2f} dB, point {best.point} (signal at {truth:.1f} and {pilot.doppler:+.1f} Hz)")
    problems = []
    reports = {}
    for result in [r for r in searched if accept_boc.job_carrier(r.desc) == carrier_hz]:
        reports[model_fw.unpack(result.desc, "tag")] = (await run_job(top, result.desc, result, problems), result)
    strongest = max(reports.values(), key=lambda pair: model_fw.report_fields(pair[0].words)["psnr"])
    assert strongest[1] is best, "the strongest of the bin's reports is not the model search's strongest"

    handed = reports[model_fw.unpack(best.desc, "tag")]
    second_half = model_fw.unpack(best.desc, "win_start") != 0
    recentre = RECENTRE and second_half
    if recentre:
        desc, shift = study.recentre_job(best, PASSES, first, dump_addr=DUMP_BASE)
        recentred = study.run_job(desc, codes_i, codes_q, memory, offset=shift)
        handed = (await run_job(top, desc, recentred, problems), recentred)
    assert not problems, "; ".join(problems)

    # with MGN_BOC_HO_RECENTRE=1, the second-half report as it stands goes into a channel that is stopped again
    config = study.channel_config(memory)
    coefs = study.coefficients()
    direct_error = None
    if recentre:
        direct, refused = await hand_off(top, DIRECT_CH, config, reports[model_fw.unpack(best.desc, "tag")][0],
                                         best)
        direct_error = study.chip_error(direct.chip + direct.code_phase / 2**32, pilot, direct.tick, t0)
        if not refused:
            await top.command(DIRECT_CH, TRK_STOP, trk.Start(tick=0, chip=0, code_phase=0, carr_phase=0,
                                                            carr_freq=0, code_freq=0))
        tb._log.info(f"second-half report handed off as it stands: {direct_error:+.2f} chips from the signal")

    # the channel: loops, lock detector and monitor, then the hand-off
    await top.set_coefficients(CH, coefs)
    settings = study.SETTINGS
    await top.lpa_write("PL_CFG", settings.pl_on | settings.pl_off << 16)
    await top.lpa_write("LOCK_CFG", settings.pl_shift | settings.cn_log2w << 8 | settings.bs_min << 16)
    await top.lpa_write(SPM_CFG + 4 * CH, 1 | study.SPM_WINDOW << 8 | study.SPM_MARGIN << 16)
    model, refused = await hand_off(top, CH, config, handed[0], handed[1])
    start = study.start_of(model)
    start_error = study.chip_error(model.chip + model.code_phase / 2**32, pilot, model.tick, t0)
    carrier_start = trk.signed32(model.carr_freq) * study.RATE_HZ / 2**32 - pilot.doppler
    tb._log.info(f"hand-off at tick {model.tick}, {(model.tick - t0) / SAMPLES_PER_MS:.1f} ms into the play: "
                 f"{start_error:+.3f} chips and {carrier_start:+.1f} Hz from the signal, CODE_FREQ "
                 f"{model.code_freq:#x}, {'refused' if refused else 'taken'}")
    assert not refused, (f"the channel refused the hand-off as the model does (REFUSE {refused}): CODE_FREQ "
                         f"{model.code_freq:#x} at {carrier_hz:+.0f} Hz gives BOC_K x CODE_FREQ above 2^31 + 2^20")
    end_tick = model.tick + TRACK_MS * SAMPLES_PER_MS
    assert end_tick + 5 * SAMPLES_PER_MS < t0 + count, "the played samples end before the tracking does"

    # the latch for the code-phase check, 5 ms before the end
    epoch_tick = lpa.first_epoch(end_tick - 5 * SAMPLES_PER_MS)
    await start_epochs(top, 0xFFFF_FFFF, epoch_tick)

    watched = Watched(channel=CH, stream=0, config=config, start=start, gen=1)
    watched.words = [(start.tick, start.carr_freq, start.code_freq)]
    watched.jumps = []
    top.watched[CH] = watched
    await top.lpa_write("IRQ_STATUS", 1 << 9)
    last_jump = await top.trk_read(PAGE * CH + JUMP_TICK)
    cleared_tick = None
    lock_tick = None
    while top.now_tick() < end_tick:
        await top.follow([CH], min(top.now_tick() + SAMPLES_PER_MS, end_tick))
        low = await top.trk_read(PAGE * CH + JUMP_TICK)
        if low != last_jump:
            status = await top.lpa_read(SPM_STATUS + 4 * CH)
            watched.jumps.append((top.full_tick(0, low, top.now_tick()), status >> 8 & 1))
            last_jump = low
        if cleared_tick is None and await top.lpa_read(LPA_CH_STATUS + 4 * CH) & 1:
            lock_tick = top.now_tick()
            await top.lpa_write(CARR_F + 4 * CH, dataclasses.replace(coefs, ckf=0).words()[1])
            cleared_tick = top.now_tick()
        if len(watched.dumps) % 50 == 0 and watched.dumps:
            tb._log.info(f"{(top.now_tick() - start.tick) / SAMPLES_PER_MS:.0f} ms: {len(watched.dumps)} dumps, "
                         f"{time.time() - started:.0f} s of wall time")

    # the final status once the last dump's loop word is in
    dumps = len(watched.dumps)
    while len(watched.dumps) == dumps or CH in top.waiting:
        assert top.now_tick() < t0 + count - SAMPLES_PER_MS, "no dump left to read the final status after"
        await top.follow([CH], top.now_tick() + 2_000)
    status = await top.lpa_read(LPA_CH_STATUS + 4 * CH)
    spm_status = await top.lpa_read(SPM_STATUS + 4 * CH)
    assert await top.lpa_read("EPOCH_COUNT") >= 1, "the epoch for the latch has not come"
    latch = await read_latch(top, CH)

    # the chain against the model; a bit-sync decision, which the overlay should never give, is fed back
    decision = None
    for _ in range(2):
        channel = trk.Channel(config, start, freq_changes=list(watched.words[1:]), gens=[(0, watched.gen)],
                              jumps=list(watched.jumps), bitsync=[] if decision is None else [decision])
        expected = channel.run(out, epoch_ticks=[epoch_tick])
        assist, updates, events, outcomes, found = replay(watched, expected.dumps, coefs, cleared_tick)
        if found is None or decision is not None:
            break
        decision = (found[0] + 1000, found[1])
    problems = top.compare_dumps(watched, expected.dumps)
    seen = [(c, k) for _, c, k in watched.words[1:]]
    if seen != updates[:len(seen)]:
        first_bad = next((k for k, (a, b) in enumerate(zip(seen, updates)) if a != b), min(len(seen), len(updates)))
        problems.append(f"loop word {first_bad}: design {seen[first_bad] if first_bad < len(seen) else None}, "
                        f"model {updates[first_bad] if first_bad < len(updates) else None}")
    if len(updates) - len(seen) > 1:
        problems.append(f"{len(seen)} loop words read back, the model sent {len(updates)}")
    model_latch = expected.latches.get(epoch_tick)
    if latch != model_latch:
        problems.append(f"latch at tick {epoch_tick}: design {latch}, model {model_latch}")
    top.check_problems(problems)
    check_jumps(watched, events, spm_status)
    state = assist.state[CH]
    flags = dict(plock=bool(status & 1), clock=bool(status >> 1 & 1), cn0=status >> 16)
    model_flags = dict(plock=state.plock, clock=state.clock, cn0=state.cn0)
    assert flags == model_flags, f"CH_STATUS {status:#010x} reads {flags}, model {model_flags}"

    # lock and main peak
    lock_dump = next((k for k, o in enumerate(outcomes) if "lock" in o.events), None)
    losses = sum("loss" in o.events for o in outcomes)
    end_error = study.chip_error(latch.index + latch.code / 2**32, pilot, epoch_tick, t0)
    words = [c for c, _ in updates][-study.CARRIER_MEAN_DUMPS:]
    carrier_end = float(np.mean([trk.signed32(w) for w in words])) * study.RATE_HZ / 2**32 - pilot.doppler
    summary = dict(seed=SIGNAL_SEED, passes=PASSES, track_ms=TRACK_MS, best_tag=model_fw.unpack(best.desc, "tag"),
                   psnr=round(best.psnr, 2), point=best.point, truth_point=round(truth, 2), second_half=second_half,
                   recentred=recentre, doppler=round(pilot.doppler, 1), code_freq=model.code_freq,
                   direct_error=direct_error, start_error=round(start_error, 4), carrier_start=round(carrier_start, 2),
                   dumps=len(watched.dumps), loop_words=len(seen), jumps=watched.jumps, spm_status=spm_status,
                   lock_ms=None if lock_dump is None
                   else round((watched.dumps[lock_dump].tick - start.tick) / SAMPLES_PER_MS),
                   lock_seen_ms=None if lock_tick is None else round((lock_tick - start.tick) / SAMPLES_PER_MS),
                   losses=losses, ch_status=status, cn0=round((status >> 16) / 256, 1), end_error=round(end_error, 4),
                   carrier_end=round(carrier_end, 2), wall_seconds=round(time.time() - started))
    (top.env.build_dir / "acceptance_boc_handoff_rtl.json").write_text(json.dumps(summary, indent=1))
    tb._log.info(f"BOC hand-off on the RTL: {summary}")
    assert status & 1, "no phase lock at the end"
    assert abs(carrier_end) <= study.CARRIER_LIMIT_HZ, f"mean carrier {carrier_end:+.2f} Hz off the signal"
    assert abs(end_error) <= study.CODE_LIMIT_CHIPS, f"code phase {end_error:+.4f} chips off the main peak"


def check_jumps(watched, events, status):
    """Design jumps and SPM_STATUS against the monitor's events on the same dumps. At 4.092 Msps the first
    slewed sample may come one sample period later than the 20.46 Msps bound of the BOC tests."""
    requested = [(tick, e.jump[2]) for tick, e in events if e.jump is not None]
    assert [d for _, d in watched.jumps] == [d for _, d in requested][:len(watched.jumps)], \
        f"jumps {watched.jumps}, monitor asked for {requested}"
    assert len(watched.jumps) >= len(requested) - 1, f"jumps {watched.jumps}, monitor asked for {requested}"
    for (tick, _), (close, _) in zip(watched.jumps, requested):
        bound = close + 1 + JUMP_LATENCY_CYCLES // 3 + 1 + accept_boc.TICKS_PER_SAMPLE
        assert close < tick <= bound, f"jump at tick {tick}, window closed by the dump ending {close}, bound {bound}"
    model = lpa.SpmStatus(events=min(len(events), 255), direction=events[-1][1].direction if events else 0,
                          override=events[-1][1].override if events else False)
    assert status == model.word(), f"SPM_STATUS {status:#x}, model {model.word():#x}"

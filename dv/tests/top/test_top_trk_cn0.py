"""C/N0 in dB-Hz through mgn_top: 20-epoch dumps at 50 dB-Hz, and CLOCK against thresholds in dB-Hz."""
import dataclasses
import math
import os

import cocotb
import numpy as np

from mgn_watchdog import watchdog
from mgn_model import cgen as model_cgen
from mgn_model import fe as model_fe
from mgn_model import lpa, trk, trkloop, trksig
from top_trk import LPA_CH_STATUS, PAGE, RATE_HZ, TRK_REG, TrackingTop, Watched, first_sample_tick

CHANNEL = 4
STEPS = 0.5
EPOCH_CHIPS = 17
DUMP_MS = 20
CN0_DBHZ = 50.0
WINDOWS = 4
REFERENCE_WINDOWS = 20
START_TICK = 1_000
CN_CFG_RESET = 0x1E002100
LPA_IRQ_CN_LOSS = 1 << 2
# half a dB in Q8.8, far above the few LSB by which the prediction could miss a window
MARGIN = 128


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def cn_cfg(cn_on, cn_off):
    return cn_on | cn_off << 16


def dump_seconds():
    return DUMP_MS * EPOCH_CHIPS / (STEPS * RATE_HZ[trksig.RATE_20M])


def coefficients_for(dump_s):
    """PLL and DLL bandwidths of 0.02 and 0.002 per dump, no FLL (the start is on the carrier)."""
    rate_hz = RATE_HZ[trksig.RATE_20M]
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(rate_hz, dump_s, pll_bn=0.02 / dump_s, fll_bn=0.0)
    dk1, dk2, dg = trkloop.code_coefficients(rate_hz, dump_s, dll_bn=0.002 / dump_s)
    return lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)


def window_closes(dumps, coefficients, schedule=()):
    """The loop assist on these dumps: per closed window, its last dump, CN0, PLOCK, CLOCK and C/N0 loss.

    ``schedule`` holds (dump index, CN_CFG) pairs, each in force from that dump on.
    """
    assist = lpa.LoopAssist()
    assist.coefficients[CHANNEL] = coefficients
    changes = dict(schedule)
    closes = []
    lock_dump = None
    for k, dump in enumerate(dumps):
        if k in changes:
            assist.settings.cn_on, assist.settings.cn_off = changes[k] & 0xFFFF, changes[k] >> 16
        bus = dump if isinstance(dump, trkloop.BusDump) else trkloop.BusDump.from_sums(CHANNEL, dump)
        out = assist.handle(bus, 1)
        if "lock" in out.events and lock_dump is None:
            lock_dump = k
        state = assist.state[CHANNEL]
        if state.cn_count == 0:
            closes.append(dict(dump=k, cn0=state.cn0, plock=state.plock, clock=state.clock,
                               loss="cn_loss" in out.events))
    return closes, lock_dump


def reference_dbhz(signal, config, coefficients, rng):
    """C/N0 at the correlators for this signal, front end and loops, from a long run of the model chain.

    The run has its own noise and covers REFERENCE_WINDOWS windows, so its figure scatters far less than
    the few windows of the simulation do.
    """
    rate_hz = RATE_HZ[trksig.RATE_20M]
    samples = START_TICK + (REFERENCE_WINDOWS + 1) * 32 * int(dump_seconds() * rate_hz) + 2_000
    ports, _ = trksig.port_samples([signal], samples, rng, bits=4)
    stream = model_fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, trksig.RATE_20M)
    assist = lpa.LoopAssist()
    assist.coefficients[CHANNEL] = coefficients
    start = trk.start_for(signal, first_sample_tick(START_TICK, trksig.RATE_20M), rate_hz)
    dumps, _ = trkloop.close_loop(trk.Channel(config, start), stream, assist, channel_index=CHANNEL)
    return correlator_dbhz(dumps[32:], DUMP_MS)


def correlator_dbhz(dumps, dump_ms):
    """C/N0 at the correlators: Q's spread is the noise of one component, I's power less that noise the signal."""
    in_phase = np.array([d.sums[4] for d in dumps], dtype=np.float64)
    quadrature = np.array([d.sums[5] for d in dumps], dtype=np.float64)
    noise = 2.0 * np.var(quadrature)
    power = np.mean(in_phase**2) - np.var(quadrature)
    return 10 * math.log10(power / noise) + 10 * math.log10(1000 / dump_ms)


@cocotb.test()
@watchdog(900_000)
async def cn0_in_db_hz_and_clock(tb):
    """One channel on 20-epoch dumps at 50 dB-Hz with windows of 32 dumps. The mean CN0 of the windows after
    phase lock is within 1 dB of the C/N0 at the correlators and never saturates, and CLOCK follows CN_ON
    and CN_OFF set half a dB around the model's expected windows: set at reset thresholds, held between
    them, cleared with a CNLOSS event, and set again. Dumps, loop words and every status read are bit-exact."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 61)
    rate = trksig.RATE_20M
    rate_hz = RATE_HZ[rate]
    dump_s = dump_seconds()
    samples = START_TICK + (WINDOWS * 32 + 3) * int(dump_s * rate_hz) + 2_000

    # 17-chip epochs keep the dumps short for the simulator; the signal gets the C/N0 that gives each dump
    # the SNR of a 20 ms dump at 50 dB-Hz, since CN0 takes the dump to be DUMP_MS milliseconds long
    fields = model_cgen.test255_fields()
    code = model_cgen.Generator(fields).chips(0, 255)
    signal_dbhz = CN0_DBHZ + 10 * math.log10(DUMP_MS * 1e-3 / dump_s)
    # That is about 5 dB of SNR per sample. A carrier within a few hundred hertz of zero would then leave
    # 4-bit quantization error that drifts over many dumps and reads as Q noise, so it is kept 2 to 3 kHz off.
    doppler = rng.choice((-1.0, 1.0)) * rng.uniform(2_000, 3_000)
    signal = trksig.short_code(code, chip_rate=STEPS * rate_hz, cn0_dbhz=signal_dbhz, doppler=doppler,
                               code_phase=rng.uniform(0, 255), carrier_phase=rng.random())
    config = trk.ChannelConfig(fields=fields, dump_ms=DUMP_MS, epoch_steps=EPOCH_CHIPS, spacing_el=128,
                               spacing_v=256)
    coefficients = coefficients_for(dump_s)
    await top.set_coefficients(CHANNEL, coefficients)
    reset_cfg = await top.lpa_read("CN_CFG")
    await top.play([signal], [], samples, rng)

    absolute = first_sample_tick(top.t0 + START_TICK, rate)
    start = trk.start_for(signal, absolute - top.t0, rate_hz)
    start.tick = absolute
    watched = Watched(channel=CHANNEL, stream=0, config=config, start=start)

    # the model chain ahead of the run gives the windows that the thresholds are set around
    assist = lpa.LoopAssist()
    assist.coefficients[CHANNEL] = coefficients
    predicted_dumps, _ = trkloop.close_loop(trk.Channel(config, dataclasses.replace(start)), top.outputs[0], assist,
                                            channel_index=CHANNEL, max_dumps=WINDOWS * 32 + 1)
    predicted, _ = window_closes([trkloop.BusDump.from_model(CHANNEL, d) for d in predicted_dumps], coefficients)
    assert len(predicted) >= WINDOWS, f"the model closed only {len(predicted)} windows"
    expected_cn0 = [w["cn0"] for w in predicted[:WINDOWS]]
    plans = [CN_CFG_RESET,
             cn_cfg(expected_cn0[1] + MARGIN, expected_cn0[1] - MARGIN),
             cn_cfg(expected_cn0[2] + 2 * MARGIN, expected_cn0[2] + MARGIN),
             cn_cfg(expected_cn0[3] - MARGIN, expected_cn0[3] - 2 * MARGIN)]
    wanted_clock = [True, True, False, True]
    tb._log.info(f"signal at {signal_dbhz:.1f} dB-Hz for dumps of {dump_s * 1e6:.2f} us; windows expected at "
                 f"{[round(v / 256, 2) for v in expected_cn0]} dB-Hz")

    await top.start_channel(watched)
    limit = top.now_tick() + samples

    async def follow_to(count):
        while len(watched.dumps) < count:
            assert top.now_tick() < limit, f"{len(watched.dumps)} of {count} dumps read"
            await top.follow([CHANNEL], top.now_tick() + 200)

    # one status read per window, once the next window's first dump is in; thresholds then change for it
    reads = []
    schedule = []
    for n in range(WINDOWS):
        closing = predicted[n]["dump"]
        await follow_to(closing + 2)
        reads.append(dict(status=await top.lpa_read(LPA_CH_STATUS + 4 * CHANNEL),
                          cnloss=await top.lpa_read("CNLOSS_EVT") >> CHANNEL & 1,
                          irq=bool(await top.lpa_read("IRQ_STATUS") & LPA_IRQ_CN_LOSS)))
        if reads[-1]["cnloss"] or reads[-1]["irq"]:
            await top.lpa_write("CNLOSS_EVT", 1 << CHANNEL)
            await top.lpa_write("IRQ_STATUS", LPA_IRQ_CN_LOSS)
        if n + 1 < WINDOWS:
            await top.lpa_write("CN_CFG", plans[n + 1])
            schedule.append((closing + 2, plans[n + 1]))
    overruns = (await top.trk_read(PAGE * CHANNEL + TRK_REG["STATUS"])) >> 16

    # dumps and loop words
    problems = []
    expected = top.model_run(watched).dumps
    problems += top.compare_dumps(watched, expected)
    found, _ = top.check_loop_words(watched, expected, assist_for(coefficients))
    problems += found
    if reset_cfg != CN_CFG_RESET:
        problems.append(f"CN_CFG reads {reset_cfg:#010x} after reset, {CN_CFG_RESET:#010x} expected")
    if overruns:
        problems.append(f"{overruns} dumps overwritten before the bench read them")

    # every status read against the model fed the design's dumps and the same thresholds
    closes, lock_dump = window_closes(watched.dumps, coefficients, schedule)
    seen_cn0 = []
    for n, read in enumerate(reads):
        status = read["status"]
        model = closes[n] if n < len(closes) else None
        seen = dict(dump=predicted[n]["dump"], cn0=status >> 16, clock=bool(status >> 1 & 1))
        seen_cn0.append(status >> 16)
        if model is None or seen != {key: model[key] for key in seen}:
            problems.append(f"window {n + 1}: CH_STATUS {status:#010x} reads {seen}, model {model}")
            continue
        if model["clock"] != wanted_clock[n]:
            problems.append(f"window {n + 1}: CN0 {model['cn0']} against CN_CFG {plans[n]:#010x} leaves CLOCK "
                            f"{model['clock']} in the model, the plan wants {wanted_clock[n]}")
        if (read["cnloss"], read["irq"]) != (model["loss"], model["loss"]):
            problems.append(f"window {n + 1}: CNLOSS_EVT bit {read['cnloss']} and CN_LOSS status {read['irq']}, "
                            f"model loss {model['loss']}")
    for text in problems[:12]:
        top.env.log.error(text)
    tb._log.info(f"{len(watched.dumps)} dumps and {len(watched.words) - 1} loop words read; windows read "
                 f"{[round(v / 256, 2) for v in seen_cn0]} dB-Hz, CLOCK {[bool(r['status'] >> 1 & 1) for r in reads]}")
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"

    # accuracy of the windows that begin after phase lock
    assert lock_dump is not None and reads[-1]["status"] & 1, f"no phase lock (model's lock at dump {lock_dump})"
    settled = [w for n, w in enumerate(closes[:WINDOWS]) if n and closes[n - 1]["dump"] >= lock_dump]
    assert settled, f"no window after phase lock at dump {lock_dump}"
    assert all(w["cn0"] < lpa.CN0_MAX for w in closes[:WINDOWS]), "a window saturated"
    first = closes[closes.index(settled[0]) - 1]["dump"] + 1
    played = correlator_dbhz(watched.dumps[first:settled[-1]["dump"] + 1], DUMP_MS)
    reference = reference_dbhz(signal, config, coefficients, np.random.default_rng(seed() * 7 + 62))
    mean = np.mean([w["cn0"] for w in settled]) / 256
    tb._log.info(f"phase lock at dump {lock_dump}; mean of {len(settled)} windows {mean:.2f} dB-Hz, C/N0 at the "
                 f"correlators {reference:.2f} dB-Hz over {REFERENCE_WINDOWS} windows of the model chain "
                 f"({played:.2f} dB-Hz over the same dumps), signal {CN0_DBHZ} dB-Hz")
    assert abs(mean - reference) <= 1.0, \
        f"mean estimate {mean:.2f} dB-Hz, {mean - reference:+.2f} dB from the C/N0 at the correlators"


def assist_for(coefficients):
    assist = lpa.LoopAssist()
    assist.coefficients[CHANNEL] = coefficients
    return assist

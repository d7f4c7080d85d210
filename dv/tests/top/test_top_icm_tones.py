"""Interference monitor through the top: tone tables across sweeps and excision of the tones found."""
import dataclasses
import os

import numpy as np

import cocotb

import top_fe
import top_jobs
import top_tones
from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import icm as model_icm
from mgn_model import job as model_job
from test_top_jobs import JobBench, check_report, satellite, seed

FS = model_gen.FS_FE
SWEEP = model_icm.sweep_length(top_tones.LOG2K)
LONG = os.environ.get("MGN_LONG") == "1"


async def capture_and_sweep(bench, tone, sat, rng_seed):
    """Capture the tone beside the satellite and sweep the snapshot; the tone-free codes come from the same noise.

    Returns the tone-free snapshot codes, the model's tone table after the sweep and the sweep's mismatches.
    """
    count = SWEEP + 20000
    with_tone = top_tones.tone_source([tone], [sat])
    step = model_gen.agc_step(model_gen.baseband(with_tone, count, np.random.default_rng(rng_seed)), 2)
    clean = model_gen.front_end(top_tones.tone_source([], [sat]), count, np.random.default_rng(rng_seed), bits=2,
                                step=step)
    clean_i, clean_q = top_fe.snapshot_codes(clean, bench.stream.threshold)
    await top_tones.capture(bench, with_tone, count, rng_seed, step=step)

    await bench.stream.wait_captured(bench.t0 + SWEEP, timeout_cycles=4 * SWEEP + 20000)
    expected, reader = await top_tones.snapshot_sweep(bench, 0)
    table = model_icm.ToneTable()
    table.update(expected.peaks)
    problems = await top_tones.check_sweep(bench.env, expected, table, top_tones.SOURCE_SNAP, reader)
    tone_bin = model_icm.frequency_bin(tone.freq, FS)
    assert any(e.valid and abs(e.bin - tone_bin) <= 1 for e in table.entries), "the model missed the tone"
    return clean_i, clean_q, table, problems


@cocotb.test()
async def tone_appears_and_vanishes(tb):
    """Three snapshot sweeps: a steady tone, one that appears and one that vanishes between sweeps."""
    bench = JobBench(tb)
    env = bench.env
    tones = [model_gen.Tone(-1.8e6, 3.0), model_gen.Tone(4.1e6, 0.0, start=1.2 * SWEEP / FS),
             model_gen.Tone(0.9e6, 0.0, stop=0.8 * SWEEP / FS)]
    await top_tones.capture(bench, top_tones.tone_source(tones), 3 * SWEEP + 64, seed() + 53)
    await env.write("icm", "TONE_CFG", top_tones.tone_cfg(match=1, age_max=0))

    table = model_icm.ToneTable(match=1, age_max=0)
    problems = []
    for index in range(3):
        offset = index * SWEEP
        await bench.stream.wait_captured(bench.t0 + offset + SWEEP, timeout_cycles=4 * SWEEP + 20000)
        await env.write("icm", "STATUS", 0x7F)
        expected, reader = await top_tones.snapshot_sweep(bench, offset)
        new, lost, _ = table.update(expected.peaks)
        problems += [f"sweep {index}: {text}" for text in
                     await top_tones.check_sweep(env, expected, table, top_tones.SOURCE_SNAP, reader)]
        status = await env.read("icm", "STATUS")
        if (status & 1, status >> 1 & 1) != (int(new), int(lost)):
            problems.append(f"sweep {index}: NEW_A {status & 1} LOST_A {status >> 1 & 1}, model {int(new)} "
                            f"{int(lost)}")
    assert not problems, "; ".join(problems[:8])


def excised_descriptor(bench, job):
    """The job placed after the sweep, with EXCISE set."""
    desc = bench.place(job, SWEEP)
    desc[0] |= 1 << 9
    return desc


async def run_excised(bench, desc, expected_job, problems, timeout_cycles, dump=False):
    """Push the excised job and check its report, and with dump its grid dump, against the model; mismatches
    go to problems."""
    result = await bench.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await bench.fw.wait_reports(1, timeout_cycles=timeout_cycles)
    await bench.fw.consume(1)
    try:
        check_report(report, expected_job, desc, result.seq)
    except AssertionError as error:
        problems.append(str(error))
    if dump:
        words = bench.env.mem.qwords(model_fw.unpack(desc, "dump_addr"), len(expected_job.dump))
        if words != [int(w) & (2**64 - 1) for w in expected_job.dump]:
            problems.append("grid dump differs from the model")


def check_excision(problems, expected_job, plain, centre, points):
    """An applied range covers the tone's bin, and the excised job finds the tone-free job's peak cell."""
    covered = [r for r in expected_job.excision if r is not None and (centre - r[0]) % points < r[1]]
    if not covered:
        problems.append(f"no applied range covers bin {centre}: {expected_job.excision}")
    tone_free = (plain.peaks.peaks[0].bin, plain.peaks.peaks[0].point)
    excised = (expected_job.peaks.peaks[0].bin, expected_job.peaks.peaks[0].point)
    if excised != tone_free:
        problems.append(f"excised peak {excised}, tone-free peak {tone_free}")


@cocotb.test()
async def tone_on_spectral_line_excised(tb):
    """A tone on a line of the 127-chip code: found, its bins excised, the tone-free peak cell kept."""
    bench = JobBench(tb)
    line_hz = 1.023e6 / 127
    tone = model_gen.Tone(31 * line_hz, 3.0)
    sat = satellite(code=127, cn0=56.0, doppler=300.0, code_phase=61.5)
    clean_i, clean_q, table, problems = await capture_and_sweep(bench, tone, sat, seed() + 54)

    job = top_jobs.short_job_model(code=127, log2n=8, nrot=4, rot_first=-2, passes=3, detector=model_fw.DET_PCND,
                                   tag=0x60, thresh_db=6.0, dump=True)
    desc = excised_descriptor(bench, job)
    tones = [(e.valid, e.freq) for e in table.entries]
    expected_job = model_icm.excised_job(desc, bench.codes_i[SWEEP:], bench.codes_q[SWEEP:], tones)
    plain = model_job.run(desc, clean_i[SWEEP:], clean_q[SWEEP:])
    await run_excised(bench, desc, expected_job, problems, 400000, dump=True)
    check_excision(problems, expected_job, plain, round(tone.freq / FS * 2540) % 256, 256)
    assert not problems, "; ".join(problems[:8])


async def acceptance_tone_excision_ca(tb):
    """Acceptance case 5 on the design at full C/A length: sweep, excised PCND job, bit-exact.

    At 20.46 Msps a table entry is only good to a spectrum bin of the monitor (20 kHz),
    which is 20 bins of a C/A block, so this job widens the ranges (HALF 12 bins, MAX 32).
    """
    bench = JobBench(tb)
    env = bench.env
    tone = model_gen.Tone(150e3, 0.0)
    sat = model_gen.Satellite(code=model_codes.ca(3), cn0_dbhz=45.0, doppler=200.0, code_phase=511.3)
    count = SWEEP + 3 * 20460
    await top_tones.capture(bench, top_tones.tone_source([tone], [sat]), count, seed() + 55)
    await bench.stream.wait_captured(bench.t0 + SWEEP, timeout_cycles=4 * SWEEP + 20000)
    expected, reader = await top_tones.snapshot_sweep(bench, 0)
    table = model_icm.ToneTable()
    table.update(expected.peaks)
    problems = await top_tones.check_sweep(env, expected, table, top_tones.SOURCE_SNAP, reader)
    half, widest = 12 << 8, 32
    await env.write("icm", "EXC_CFG", half | widest << 16)

    job = model_fw.Job(code_length=1023, rate=model_fw.RATE_20M, log2n=11, nrot=3, rot_first=-1, passes=2,
                       detector=model_fw.DET_PCND, tag=0x61, thresh_db=6.0, dump=True, excl_points=3,
                       generator=model_cgen.ca_fields(3))
    desc = excised_descriptor(bench, job)
    tones = [(e.valid, e.freq) for e in table.entries]
    expected_job = model_icm.excised_job(desc, bench.codes_i[SWEEP:], bench.codes_q[SWEEP:], tones, half, widest)
    await run_excised(bench, desc, expected_job, problems, 1_000_000, dump=True)
    tb._log.info("ranges %s, peak %s", expected_job.excision, expected_job.peaks.peaks[:1])
    assert not problems, "; ".join(problems[:8])


if LONG:
    acceptance_tone_excision_ca = cocotb.test()(acceptance_tone_excision_ca)


@cocotb.test()
async def excision_far_carrier_and_rate(tb):
    """A tone at +150 kHz against a job carrier of -3.2 kHz that moves at 33 MHz/s: bins from the offset, widened."""
    bench = JobBench(tb)

    # At this rate the low edge of the range moves by a bin both with the rate term and with the carrier.
    carrier, rate = -3200.0, 33e6
    start = SWEEP / FS
    tone = model_gen.Tone(150e3, 3.0)

    # the satellite carrier meets the job carrier at the job start
    sat = model_gen.Satellite(code=model_codes.test127(), cn0_dbhz=56.0, doppler=carrier - rate * start,
                              drift=rate, code_phase=61.5)
    clean_i, clean_q, table, problems = await capture_and_sweep(bench, tone, sat, seed() + 56)

    # excised job
    job = top_jobs.short_job_model(code=127, log2n=8, nrot=4, rot_first=-2, passes=3, detector=model_fw.DET_PCND,
                                   tag=0x62, thresh_db=6.0, dump=True, carrier=carrier, carrier_rate=rate)
    desc = excised_descriptor(bench, job)
    tones = [(e.valid, e.freq) for e in table.entries]
    expected_job = model_icm.excised_job(desc, bench.codes_i[SWEEP:], bench.codes_q[SWEEP:], tones)
    plain = model_job.run(desc, clean_i[SWEEP:], clean_q[SWEEP:])
    steady = dataclasses.replace(job, carrier_rate=0.0).descriptor()
    steady[0] |= 1 << 9
    unwidened, _ = model_icm.excision_ranges(steady, tones)
    centred = dataclasses.replace(job, carrier=0.0).descriptor()
    centred[0] |= 1 << 9
    uncarried, _ = model_icm.excision_ranges(centred, tones)
    assert model_fw.unpack(desc, "carr_rate") != 0, "the descriptor lost the carrier rate"
    assert any(r is not None for r in expected_job.excision), f"no range applied: {expected_job.excision}"
    widened = [(a, b) for a, b in zip(expected_job.excision, unwidened) if a is not None and b is not None]
    assert any(a[1] > b[1] for a, b in widened), \
        f"the rate term does not widen any range: {expected_job.excision} against {unwidened}"
    assert expected_job.excision != uncarried, \
        f"the job carrier does not move any range: {expected_job.excision} against {uncarried}"

    await run_excised(bench, desc, expected_job, problems, 400000, dump=True)

    # tone bin from the offset and the block duration
    block = job.spp_exact() / FS
    centre = round((tone.freq - carrier) * block) % job.n
    check_excision(problems, expected_job, plain, centre, job.n)
    tb._log.info("tone bin %d, ranges %s, without the rate %s, peak %s", centre, expected_job.excision, unwidened,
                 expected_job.peaks.peaks[:1])
    assert not problems, "; ".join(problems[:8])

"""Noncoherent and differential jobs of nearly 2,000 passes: the grid holds the noise, bit-exact."""
import os

import cocotb
import numpy as np

import top_jobs
from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import det as model_det
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import snap as model_snap
from test_top_frontend import arm_capture, session_start
from test_top_jobs import check_report, compare_dump
from top_env import TopEnv
from top_fw import Firmware

PASSES = 1990
# passes actually run; a shorter run keeps the scaling of the full one
RUN_PASSES = int(os.environ.get("MGN_LONG_PASSES", str(PASSES)))
CHIP_RATE = 2.046e6
DUMP_BASE = 0x0A00_0000
SNAP_THRESH = 24
# noise mean of a PCND sum and noise rms of a PCDD sum aimed at by the default scaling
PCND_NOISE_BITS = 24
PCDD_NOISE_BITS = 20


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def long_job(detector, start_tick):
    """127-chip code at 2.046 Mcps on a 4.092 Msps stream, 2048 points, one bin."""
    fields = dict(code_length=127, chip_rate=CHIP_RATE, rate=model_fw.RATE_4M, log2n=11, detector=detector,
                  tag=0x70 + detector, dump=True, dump_addr=DUMP_BASE, start_tick=start_tick, excl_points=20,
                  thresh_db=6.0, generator=model_cgen.test127_fields())
    scale = model_fw.Job(passes=PASSES, **fields).fields()["det_scale"]
    return model_fw.Job(passes=RUN_PASSES, det_scale=scale, **fields)


async def long_noise_job(tb, detector):
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    await env.start()
    await fw.setup_ring()
    await env.write("fe", "A_CTRL", 1 | model_fw.RATE_4M << 1)
    await top_jobs.configure_front_end(env, 1, top_jobs.RATE_20M, 0)

    # a 40 dB-Hz signal in noise, long enough for every pass and the filter start
    job_ticks = 5 * int(RUN_PASSES * 127 * 4.092e6 / CHIP_RATE)
    count = job_ticks + 20000
    rng = np.random.default_rng(seed() + 80 + detector)
    sat = model_gen.Satellite(code=model_codes.test127(), chip_rate=CHIP_RATE, cn0_dbhz=40.0, doppler=150.0,
                              code_phase=float(rng.uniform(0, 127)))
    ports_a = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=[sat]), count, rng, bits=2)
    ports_b = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE), count, rng, bits=2)
    stream = top_jobs.StreamSetup(env)
    old_tag = await arm_capture(env, 1, SNAP_THRESH)
    await stream.play_samples(ports_a, ports_b, name=f"long_samples_{detector}.txt")
    first_tick = await session_start(env, 1, old_tag)
    t0 = await session_start(env, 0, await arm_capture(env, 0, SNAP_THRESH))

    out = model_fe.run_stream(ports_a.i, ports_a.q, ports_a.mode, ports_a.valid, model_fw.RATE_4M,
                              first_tick=first_tick)
    i_codes, q_codes = model_snap.job_samples(out, SNAP_THRESH, t0, model_fw.RATE_4M)
    desc = long_job(detector, t0).descriptor()
    ref_exp = model_det.DetConfig.from_descriptor(desc).ref_exp
    assert ref_exp > 31, f"REF_EXP {ref_exp} fits the old 6-bit field, so the job shows nothing new"
    assert top_jobs.samples_needed(desc) <= len(i_codes), "sample file too short for the job"
    expected = model_job.run(desc, i_codes, q_codes)

    result = await fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await fw.wait_reports(1, timeout_cycles=3 * count + 2_000_000, poll_cycles=50_000)
    check_report(report, expected, desc, result.seq)
    compare_dump(env.mem.qwords(DUMP_BASE, len(expected.dump)), expected.dump, desc)
    assert not report.grid_sat and report.grid_sat_count == 0, f"{report.grid_sat_count} grid saturations"
    assert not report.fft_sat, f"{report.fft_sat_count} FFT saturations on the default schedule"

    # the noise level of the sums sits where the scaling put it
    mean = report.noise_sum / report.noise_cells
    if detector == model_fw.DET_PCND:
        level = np.log2(mean)
        target = PCND_NOISE_BITS
    else:
        variance = report.noise_sumsq / report.noise_cells - mean * mean
        level = np.log2(np.sqrt(variance))
        target = PCDD_NOISE_BITS
    tb._log.info("%d passes, REF_EXP %d, noise at 2^%.2f (aimed at 2^%d), PSNR %.2f dB", RUN_PASSES, ref_exp, level,
                 target, report.psnr_db)
    assert abs(level - target) < 1.0, f"noise at 2^{level:.2f}, aimed at 2^{target}"


@cocotb.test()
async def pcnd_near_2000_passes(tb):
    """PCND, 1,990 passes of 2048 points with REF_EXP above 31: no grid saturation, bit-exact."""
    await long_noise_job(tb, model_fw.DET_PCND)


@cocotb.test()
async def pcdd_near_2000_passes(tb):
    """PCDD (magnitude), 1,990 passes with REF_EXP above 31: no grid saturation, bit-exact."""
    await long_noise_job(tb, model_fw.DET_PCDD)

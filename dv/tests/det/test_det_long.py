"""2,000-pass noise jobs at the recommended grid scaling: the sums hold the noise."""
import math

import cocotb
import numpy as np

from mgn_watchdog import watchdog
from det_env import DetBench, run_checked
from det_ref import MODE_PCDD, MODE_PCND, Frame, Job

PASSES = 2000
# 2.046 Msps, N = 256, P = 1: noise rms 2^21.4 per component in true units,
# sent as 16-bit cells of rms 2^11.4 at exponent 10
LEVEL = 21.4
EXP = 10


def noise_frames(job, rng):
    scale = 2.0 ** (LEVEL - EXP)
    frames = []
    for pass_index in range(job.passes):
        cells = np.clip(np.round(rng.normal(0.0, scale, (job.points, 2))), -32768, 32767).astype(int)
        frames.append(Frame(pass_index, 0, 0, EXP, [tuple(cell) for cell in cells.tolist()],
                            last_pass=pass_index == job.passes - 1))
    frames[-1].last = True
    return frames


@cocotb.test()
@watchdog(2_500_000)
async def pcnd_2000_passes(dut):
    bench = await DetBench.started(dut, seed=41)
    ref_exp = round(2 * LEVEL + 1 + math.log2(PASSES) - 24)
    job = Job(log2n=8, detector=MODE_PCND, passes=PASSES, ref_exp=ref_exp, excl_points=2)
    result = await run_checked(bench, job, noise_frames(job, np.random.default_rng(41)), limit=2_000_000)
    assert int(dut.det_sat_count.value) == 0, "PCND noise saturated"
    finals = [wb[0] for wb in result["writebacks"] if wb[4]]
    mean = sum(finals) / len(finals)
    dut._log.info("REF_EXP %d: final noise mean 2^%.2f", ref_exp, math.log2(mean))
    assert 2 ** 23 < mean < 2 ** 25, f"noise mean 2^{math.log2(mean):.2f}, expected near 2^24"


@cocotb.test()
@watchdog(2_500_000)
async def pcdd_2000_passes(dut):
    bench = await DetBench.started(dut, seed=42)
    ref_exp = round(2 * LEVEL + 0.5 + math.log2(PASSES - 1) / 2 - 20)
    prev_exp = math.ceil(LEVEL) - 11
    job = Job(log2n=8, detector=MODE_PCDD, passes=PASSES, ref_exp=ref_exp, prev_exp=prev_exp,
              excl_points=2, pcdd_real=True)
    result = await run_checked(bench, job, noise_frames(job, np.random.default_rng(42)), limit=2_000_000)
    assert int(dut.det_sat_count.value) == 0, "PCDD noise saturated"
    grid = result["grid"]
    real = np.array([cell.sum_re for cell in grid.cells.values()], dtype=float)
    rms = math.sqrt(float(np.mean(real ** 2)))
    dut._log.info("REF_EXP %d, PREV_EXP %d: real-sum noise rms 2^%.2f", ref_exp, prev_exp, math.log2(rms))
    assert 2 ** 18.5 < rms < 2 ** 21, f"noise rms 2^{math.log2(rms):.2f}, expected near 2^19.5"

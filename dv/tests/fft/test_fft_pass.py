"""Correlation engine pass time: 2048 points, 16 bins, back-to-back passes."""
import os

import cocotb
import numpy as np

from mgn_watchdog import watchdog
import fft_env
from fft_env import FULL, KIND_CODE, Bench, Job, check_frames, data_blocks, exponent_for, random_block

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
@watchdog(1_500_000)
async def pass_time(dut):
    """2048 points, 16 bins, 9 passes: interval between pass completions, and one isolated pass."""
    bench = Bench(dut, SEED)
    await bench.start()
    rng = np.random.default_rng(SEED + 80)
    n = 2048
    exp = exponent_for(11)
    nrot = 16
    passes = 9
    blocks = [random_block(rng, n, 16384, KIND_CODE, exp=exp)] + data_blocks(rng, n, passes, 16384, exp=exp)
    job = Job(11, nrot, 1, -8, 1, FULL, FULL, blocks)
    frames = await bench.run(job, gap=0)
    ends = [frame["end"] for number, frame in enumerate(frames) if number % nrot == nrot - 1]
    intervals = np.diff(ends)
    dut._log.info("pass completion intervals: %s cycles", list(intervals))
    longest, _ = await bench.read_reg(fft_env.REG_PASS_MAX)
    latest, _ = await bench.read_reg(fft_env.REG_PASS_LAST)
    dut._log.info("PASS_MAX %d, PASS_LAST %d", longest, latest)
    assert longest == max(intervals) and latest == intervals[-1], "pass registers disagree with the monitor"
    assert max(intervals) < 36000, f"pass interval {max(intervals)} cycles, target under 36,000"
    check_frames(job, frames, dut._log)

    # one pass on its own, from job start to its last cell
    blocks = [random_block(rng, n, 16384, KIND_CODE, exp=exp)] + data_blocks(rng, n, 1, 16384, exp=exp)
    job = Job(11, nrot, 1, -8, 1, FULL, FULL, blocks)
    frames = await bench.run(job, gap=0)
    first, _ = await bench.read_reg(fft_env.REG_PASS_FIRST)
    dut._log.info("isolated pass: %d cycles from job start to the last cell (PASS_FIRST %d)",
                  frames[-1]["end"] - bench.start_cycle, first)
    check_frames(job, frames, dut._log)

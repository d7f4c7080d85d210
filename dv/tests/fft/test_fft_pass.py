"""Correlation engine pass time: 2048 points, 16 bins, back-to-back passes; segmented frame gaps."""
import os

import cocotb
import numpy as np

from mgn_watchdog import watchdog
import fft_env
from cocotb.triggers import ReadOnly, RisingEdge

from fft_env import FULL, Bench, Job, check_frames, code_and_data, exponent_for, segmented_blocks

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
@watchdog(1_500_000)
async def pass_time(dut):
    """2048 points, 16 bins, 9 passes: interval between pass completions, and one isolated pass."""
    bench, rng = await Bench.started(dut, SEED, 80)
    n = 2048
    exp = exponent_for(11)
    nrot = 16
    passes = 9
    blocks = code_and_data(rng, n, passes, exp)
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
    blocks = code_and_data(rng, n, 1, exp)
    job = Job(11, nrot, 1, -8, 1, FULL, FULL, blocks)
    frames = await bench.run(job, gap=0)
    first, _ = await bench.read_reg(fft_env.REG_PASS_FIRST)
    dut._log.info("isolated pass: %d cycles from job start to the last cell (PASS_FIRST %d)",
                  frames[-1]["end"] - bench.start_cycle, first)
    check_frames(job, frames, dut._log)


async def count_input(dut, counts):
    """Cycles with a sample entering the pipeline, and the first and last such cycle."""
    cycle = 0
    while True:
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        cycle += 1
        if int(dut.u_fft.core_in_valid.value):
            counts["busy"] += 1
            counts.setdefault("first", cycle)
            counts["last"] = cycle


async def segmented_gaps(dut, name, log2n, segments, rows, bins, code_segments, seed):
    bench = Bench(dut, SEED)
    await bench.start()
    rng = np.random.default_rng(seed)
    n = 1 << log2n
    exp = exponent_for(log2n)
    blocks = segmented_blocks(rng, log2n, segments, rows, bins, 16384, exp, code_segments=code_segments)
    job = Job(log2n, bins, 1, 0, 0, FULL, FULL, blocks, segments=segments, win_start=0, win_len=rows * n // 2)
    counts = {"busy": 0}
    counter = cocotb.start_soon(count_input(dut, counts))
    frames = await bench.run(job, gap=0)
    counter.cancel()
    check_frames(job, frames, dut._log)
    frame_count = code_segments * (1 + 2 * rows * bins)
    assert counts["busy"] == frame_count * n, f"{counts['busy']} input cycles for {frame_count} frames"
    span = counts["last"] - counts["first"] + 1
    gap = span - counts["busy"]
    share = gap / counts["busy"]
    per_pass = segments * (1 + 2 * rows * bins) * n
    dut._log.info("%s: %d frames of %d points over %d code segments, %d cycles, %d gap cycles "
                  "(%.3f %% of the frame cycles); a full pass is %d frame cycles",
                  name, frame_count, n, code_segments, span, gap, 100 * share, per_pass)
    assert share < 0.034, f"{name}: gaps {100 * share:.2f} % of the frame cycles, target under 3.4 %"


@cocotb.test()
@watchdog(4_000_000)
async def segmented_gaps_cm(dut):
    """CM-like: 2048 points, 20 segments, 8 rows, 2 bins; three code segments."""
    await segmented_gaps(dut, "CM-like", 11, 20, 8, 2, 3, SEED + 90)


@cocotb.test()
@watchdog(4_000_000)
async def segmented_gaps_l5(dut):
    """L5-like: 8192 points, 5 segments, 2 rows, 2 bins; two code segments."""
    await segmented_gaps(dut, "L5-like", 13, 5, 2, 2, 2, SEED + 91)


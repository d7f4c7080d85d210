"""Correlation engine against NumPy: sizes, schedules, saturation, rotation, abort, registers."""
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from mgn_watchdog import watchdog
import fft_env
from fft_env import (FULL, KIND_CODE, KIND_DATA, Bench, Block, Job, check_frames, code_and_data, data_blocks,
                     exponent_for, random_block, segmented_blocks)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
@watchdog(20_000)
async def smoke(dut):
    """One 256-point job with two rotations."""
    bench, rng = await Bench.started(dut, SEED)
    n = 256
    exp = exponent_for(8)
    blocks = code_and_data(rng, n, 1, exp)
    job = Job(8, 2, 1, 3, 5, FULL, FULL, blocks)
    await bench.run_checked(job)
    assert int(dut.fft_sat_count.value) == 0


@cocotb.test()
@watchdog(360_000)
async def sizes_both_directions(dut):
    """Every size from 256 to 8192, halving at every stage, against NumPy."""
    bench, rng = await Bench.started(dut, SEED, 10)
    for log2n in range(8, 14):
        n = 1 << log2n
        exp = exponent_for(log2n)
        nrot = 1 if log2n == 13 else 2
        blocks = code_and_data(rng, n, 1, exp)
        job = Job(log2n, nrot, 1, int(rng.integers(-n, n)), int(rng.integers(-50, 50)), FULL, FULL, blocks)
        await bench.run_checked(job)
        assert int(dut.fft_sat_count.value) == 0, "saturation where the arithmetic cannot overflow"


@cocotb.test()
@watchdog(160_000)
async def random_schedules(dut):
    """Random schedules, sub-offsets, planes and grid stalls at 256 and 512 points."""
    bench, rng = await Bench.started(dut, SEED, 20)
    for trial in range(5):
        log2n = int(rng.choice([8, 9]))
        n = 1 << log2n
        mask = (1 << log2n) - 1

        # amplitudes that no schedule of this trial can overflow
        while True:
            schedule_fwd = int(rng.integers(0, 1 << 16))
            schedule_inv = int(rng.integers(0, 1 << 16))
            kept_fwd = log2n - bin(schedule_fwd & mask).count("1")
            kept_inv = log2n - bin(schedule_inv & mask).count("1")
            if kept_fwd + kept_inv <= 6:
                break
        halved = 2 * (log2n - kept_fwd) + (log2n - kept_inv)
        exp = -((halved + 15) // 2)
        nsub = int(rng.integers(1, 4))
        plane = int(rng.integers(0, 20))
        code = random_block(rng, n, 1 << (13 - kept_fwd - kept_inv), KIND_CODE, exp=exp)
        blocks = [code] + data_blocks(rng, n, 2 * nsub, 1 << (14 - kept_fwd), nsub=nsub, exp=exp, plane=plane)
        job = Job(log2n, int(rng.integers(1, 5)), nsub, int(rng.integers(-n, n)), int(rng.integers(-n, n)),
                  schedule_fwd, schedule_inv, blocks)
        dut._log.info("trial %d: N = %d, schedules 0x%04x 0x%04x, NSUB %d", trial, n, schedule_fwd,
                      schedule_inv, nsub)
        await bench.run_checked(job, busy=0.02)
        assert int(dut.fft_sat_count.value) == 0, "saturation where the arithmetic cannot overflow"


@cocotb.test()
@watchdog(56_000)
async def full_scale_inputs(dut):
    """Inputs on the full-scale circle with every stage halving, against NumPy."""
    bench, rng = await Bench.started(dut, SEED, 30)
    for log2n in (8, 11):
        n = 1 << log2n
        exp = exponent_for(log2n)

        # magnitude 32760 cannot grow through halved butterflies or twiddles
        def circle():
            phase = np.exp(2j * np.pi * rng.random(n))
            return np.round(32760 * phase.real).astype(np.int64), np.round(32760 * phase.imag).astype(np.int64)

        code = Block(KIND_CODE, *circle(), exp)
        data = Block(KIND_DATA, *circle(), exp, last_pass=1, last=1)
        job = Job(log2n, 2, 1, 7, -3, FULL, FULL, [code, data])
        await bench.run_checked(job)
        assert int(dut.fft_sat_count.value) == 0


@cocotb.test()
@watchdog(20_000)
async def saturating_inputs(dut):
    """Extreme corner values with every stage halving: clamps are counted, frames stay whole."""
    bench, rng = await Bench.started(dut, SEED, 35)
    n = 512
    corners = [-32768, 32767]
    code = Block(KIND_CODE, rng.choice(corners, n), rng.choice(corners, n), -12)
    data = Block(KIND_DATA, rng.choice(corners, n), rng.choice(corners, n), -12, last_pass=1, last=1)
    job = Job(9, 3, 1, 0, 5, FULL, FULL, [code, data])
    frames = await bench.run(job)
    count = int(dut.fft_sat_count.value)
    dut._log.info("corner values: fft_sat_count %d", count)
    assert count > 0, "corner values through the -j rotation must clamp somewhere"
    for frame in frames:
        assert [c[2] for c in frame["cells"]] == [int(format(t, "09b")[::-1], 2) for t in range(n)]


def wipe_like_block(rng, n):
    """Wiped 2-bit noise folded onto n points and normalized as the wipe does.

    A few samples get both parts equal to the block maximum, the case that clips in a
    twiddle rotation without headroom.
    """
    angle = rng.integers(0, 256, (n, 3))
    levels = rng.choice([-3, -1, 1, 3], (n, 3, 2))
    cos = np.floor(127 * np.cos(2 * np.pi * angle / 256) + 0.5).astype(np.int64)
    sin = np.floor(127 * np.sin(2 * np.pi * angle / 256) + 0.5).astype(np.int64)
    re = (levels[..., 0] * cos + levels[..., 1] * sin).sum(axis=1)
    im = (levels[..., 1] * cos - levels[..., 0] * sin).sum(axis=1)
    largest = int(max(np.abs(re).max(), np.abs(im).max()))
    for index, (sign_re, sign_im) in zip(rng.choice(n, 8, replace=False),
                                         [(1, 1), (1, -1), (-1, 1), (-1, -1)] * 2):
        re[index], im[index] = sign_re * largest, sign_im * largest
    shift = 13 - (largest.bit_length() - 1)
    return re << shift, im << shift, -shift


@cocotb.test()
@watchdog(60_000)
async def saturation_flag_meaning(dut):
    """Wipe-normalized blocks: the default schedule never clips, a weak one does."""
    bench, rng = await Bench.started(dut, SEED, 45)
    for log2n in (8, 11):
        n = 1 << log2n
        chips = rng.choice([-16384, 16384], n)
        code = Block(KIND_CODE, chips, np.zeros(n, dtype=np.int64), -14)
        re, im, exp = wipe_like_block(rng, n)
        assert int(max(np.abs(re).max(), np.abs(im).max())).bit_length() == 14
        data = Block(KIND_DATA, re, im, exp, last_pass=1, last=1)

        # default schedule: every forward stage halved, no inverse halving
        job = Job(log2n, 3, 1, -1, 1, FULL, 0, [code, data])
        await bench.run_checked(job)
        count = int(dut.fft_sat_count.value)
        assert count == 0, f"N = {n}: default schedule saturated {count} times"

        # two forward stages left unhalved: the spectrum outgrows 16 bits
        weak = FULL & ~0b11
        job = Job(log2n, 3, 1, -1, 1, weak, 0, [code, data])
        await bench.run(job)
        count = int(dut.fft_sat_count.value)
        assert count > 0, f"N = {n}: weak schedule {weak:#x} did not saturate"


@cocotb.test()
@watchdog(120_000)
async def segmented_frames(dut):
    """Segmented job: padded code frames, one unrotated inverse frame per data block, tags."""
    bench, rng = await Bench.started(dut, SEED, 47)
    for log2n, segments, rows, bins, first_row in ((8, 3, 2, 2, 2), (9, 4, 3, 1, 1)):
        n = 1 << log2n
        exp = exponent_for(log2n)
        blocks = segmented_blocks(rng, log2n, segments, rows, bins, 16384, exp, seed_rows=first_row)
        job = Job(log2n, bins, 1, 5, 3, FULL, FULL, blocks, segments=segments,
                  win_start=first_row * n // 2, win_len=rows * n // 2)
        frames = await bench.run_checked(job, busy=0.01 if log2n == 9 else 0.0)
        assert int(dut.fft_sat_count.value) == 0
        assert len(frames) == segments * rows * bins
        # the last frame of the last code segment, row and bin closes the pass
        count, _ = await bench.read_reg(fft_env.REG_PASS_COUNT)
        assert count == 1, f"PASS_COUNT {count}, expected one segmented pass"


@cocotb.test()
@watchdog(20_000)
async def saturation_counts(dut):
    """No halving: constants and impulses whose clamp counts are known by hand."""
    bench, rng = await Bench.started(dut, SEED, 40)
    n = 256

    # a full-scale constant clamps every sum of every stage: N - 1 per forward frame
    code = Block(KIND_CODE, np.full(n, 32767), np.zeros(n, dtype=np.int64), -20)
    data = Block(KIND_DATA, np.full(n, 32767), np.full(n, -32768), -20, last_pass=1, last=1)
    job = Job(8, 2, 1, 0, 1, 0, 0, [code, data])
    await bench.run(job)
    count = int(dut.fft_sat_count.value)
    total, err = await bench.read_reg(fft_env.REG_SAT_COUNT)
    assert err == 0 and total == count
    assert count == 2 * (n - 1), f"fft_sat_count {count}, expected {2 * (n - 1)}"

    # impulses give a constant product, which clamps the same way in each inverse frame
    impulse = np.zeros(n, dtype=np.int64)
    impulse[0] = 32767
    code = Block(KIND_CODE, impulse, np.zeros(n, dtype=np.int64), -20)
    data = Block(KIND_DATA, impulse, np.zeros(n, dtype=np.int64), -20, last_pass=1, last=1)
    job = Job(8, 2, 1, 0, 1, 0, 0, [code, data])
    await bench.run(job)
    count = int(dut.fft_sat_count.value)
    frame_sat, _ = await bench.read_reg(fft_env.REG_FRAME_SAT)
    assert count == 2 * (n - 1), f"fft_sat_count {count}, expected {2 * (n - 1)}"
    assert frame_sat == n - 1, f"FRAME_SAT {frame_sat}, expected {n - 1}"

    # small input through an unscaled forward transform stays exact
    exp = -20
    code = random_block(rng, n, 32, KIND_CODE, exp=exp)
    data = data_blocks(rng, n, 1, 64, exp=exp)
    job = Job(8, 2, 1, 5, 9, 0, FULL, [code] + data)
    await bench.run_checked(job)
    assert int(dut.fft_sat_count.value) == 0


@cocotb.test()
@watchdog(170_000)
async def rotation_edges(dut):
    """Rotations at the wrap: first -1 and N - 1, steps 0x8000 and 0x7FFF, 128 rotations."""
    bench, rng = await Bench.started(dut, SEED, 50)
    n = 256
    exp = exponent_for(8)
    cases = ((-1, 1, 4), (n - 1, -1, 4), (0, -32768, 3), (0x7FFF, 0x7FFF, 3), (-n, 3, 128))
    for rot_first, rot_step, nrot in cases:
        blocks = code_and_data(rng, n, 1, exp)
        job = Job(8, nrot, 1, rot_first, rot_step, FULL, FULL, blocks)
        dut._log.info("ROT_FIRST %d, ROT_STEP %d, NROT %d", rot_first, rot_step, nrot)
        await bench.run_checked(job, gap=0)


async def abort_when(bench, dut, condition, limit=200000):
    for _ in range(limit):
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        if condition():
            break
    else:
        raise AssertionError("abort point never reached")
    await RisingEdge(dut.clk_core)
    dut.ctl_job_abort.value = 1
    if bench.wipe_task is not None:
        bench.wipe_task.cancel()
    dut.wipe_blk_ready.value = 0
    dut.wipe_out_valid.value = 0
    await RisingEdge(dut.clk_core)
    dut.ctl_job_abort.value = 0
    frames_at_abort = len(bench.frames)
    for cycle in range(1, 4):
        await ReadOnly()
        assert int(dut.fft_out_valid.value) == 0, f"output {cycle} cycles after the abort"
        await RisingEdge(dut.clk_core)
    await ReadOnly()
    assert int(dut.fft_idle.value) == 1, "not idle after the abort"
    await ClockCycles(dut.clk_core, 3000)
    assert len(bench.frames) == frames_at_abort, "a frame of the aborted job came out"
    bench.current = None


@cocotb.test()
@watchdog(110_000)
async def abort_mid_frame(dut):
    """Abort inside an output frame and inside a wipe block, then run clean jobs."""
    bench, rng = await Bench.started(dut, SEED, 60)
    n = 512
    exp = exponent_for(9)

    def job_of(nrot, count):
        blocks = code_and_data(rng, n, count, exp)
        return Job(9, nrot, 1, 11, 7, FULL, FULL, blocks)

    # inside the second output frame
    await bench.start_job(job_of(4, 3))
    await abort_when(bench, dut, lambda: len(bench.frames) == 1 and bench.current is not None
                     and len(bench.current["cells"]) > 100)
    job = job_of(3, 2)
    await bench.run_checked(job)

    # inside the code block, while wipe streams it
    await bench.start_job(job_of(2, 2))
    await abort_when(bench, dut, lambda: int(dut.wipe_out_valid.value) == 1)
    job = job_of(2, 1)
    await bench.run_checked(job)

    # just after a forward frame was taken, between take and first sample
    await bench.start_job(job_of(2, 2))
    await abort_when(bench, dut, lambda: len(bench.take_cycles) == 2)
    job = job_of(2, 2)
    await bench.run_checked(job)


@cocotb.test()
@watchdog(20_000)
async def registers(dut):
    """Register values after a job, and errors on writes and holes."""
    bench, rng = await Bench.started(dut, SEED, 70)
    n = 256
    exp = exponent_for(8)
    blocks = code_and_data(rng, n, 3, exp)
    job = Job(8, 3, 1, 0, 1, FULL, FULL, blocks)
    frames = await bench.run(job)
    check_frames(job, frames, dut._log)
    status, err = await bench.read_reg(fft_env.REG_STATUS)
    assert err == 0 and status & 1 == 1 and status & 2 == 0, f"STATUS 0x{status:x}"
    value, _ = await bench.read_reg(fft_env.REG_FWD_FRAMES)
    assert value == 4, f"FWD_FRAMES {value}"
    value, _ = await bench.read_reg(fft_env.REG_INV_FRAMES)
    assert value == 9, f"INV_FRAMES {value}"
    value, _ = await bench.read_reg(fft_env.REG_PASS_COUNT)
    assert value == 3, f"PASS_COUNT {value}"
    value, _ = await bench.read_reg(fft_env.REG_EXPONENTS)
    assert fft_env.signed(value & 0xFF, 8) == frames[-1]["cells"][0][8], f"EXPONENTS 0x{value:08x}"
    assert fft_env.signed((value >> 8) & 0xFF, 8) == exp + 8, f"code exponent in 0x{value:08x}"
    value, _ = await bench.read_reg(fft_env.REG_SAT_COUNT)
    assert value == 0
    assert await bench.write_reg(fft_env.REG_STATUS, 1) == 1, "write to a read-only register accepted"
    _, err = await bench.read_reg(0x028)
    assert err == 1, "hole in the window did not give an error"
    _, err = await bench.read_reg(0xFFC)
    assert err == 1


@cocotb.test()
@watchdog(20_000)
async def reset_mid_job(dut):
    """Core reset inside a job, a register access in the first cycle after it, then a clean job."""
    bench, rng = await Bench.started(dut, SEED, 90)
    n = 256
    exp = exponent_for(8)

    def job_of(count):
        blocks = code_and_data(rng, n, count, exp)
        return Job(8, 3, 1, 2, 9, FULL, FULL, blocks)

    await bench.start_job(job_of(3))
    for _ in range(100000):
        await RisingEdge(dut.clk_core)
        if len(bench.frames) == 2 and bench.current is not None:
            break
    else:
        raise AssertionError("the job never reached the middle of its third output frame")
    bench.wipe_task.cancel()
    dut.core_rst_n.value = 0
    dut.wipe_blk_ready.value = 0
    dut.wipe_out_valid.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        assert int(dut.fft_out_valid.value) == 0 and int(dut.fft_blk_take.value) == 0, "output during reset"
        assert int(dut.fft_idle.value) == 1, "not idle during reset"
    bench.current = None
    await RisingEdge(dut.clk_core)
    dut.core_rst_n.value = 1

    # first cycle after reset: the window answers with reset values
    value, err = await bench.read_reg(fft_env.REG_SAT_COUNT)
    assert err == 0 and value == 0, "SAT_COUNT not cleared by reset"
    value, err = await bench.read_reg(fft_env.REG_STATUS)
    assert err == 0 and value == 1, f"STATUS 0x{value:x} after reset"
    job = job_of(2)
    await bench.run_checked(job)

"""Segmented (long-code) jobs against the segment-sum reference written from doc/det.rst."""
import cocotb

from mgn_watchdog import watchdog
from det_env import DetBench, abort_settles, check_job, run_checked, run_job
from det_ref import MODE_COH, MODE_PCDD, MODE_PCND
from det_seg_ref import SegGrid, SegJob, seg_frames

REG_CELL_ADDR = 0x014
REG_CELL_RE = 0x018
REG_CELL_IM = 0x01C
REG_CELL_PREV = 0x020


async def run_seg_job(bench, job, frames, gaps=(0,)):
    grid = SegGrid(job)
    result = await run_job(bench, job, frames, gaps=gaps, grid=grid)
    check_job(result, job, expect_dump=job.dump)
    dut = bench.dut
    assert int(dut.det_passes_done.value) == grid.result.passes_done, (
        f"det_passes_done {int(dut.det_passes_done.value)}, expected {grid.result.passes_done}")
    assert int(dut.det_sat_count.value) == grid.result.sat_count, (
        f"det_sat_count {int(dut.det_sat_count.value)}, expected {grid.result.sat_count}")
    return grid


@cocotb.test()
@watchdog(200_000)
async def seg_each_mode(dut):
    """Three segments, two kept rows that wrap past the end of the code period, two bins."""
    bench = await DetBench.started(dut, seed=11)
    for detector, ref_exp, prev_exp, planes in ((MODE_COH, -2, 0, 1), (MODE_PCND, 9, 0, 2),
                                                (MODE_PCDD, 5, 1, 1), (3, 9, 0, 1)):
        job = SegJob(log2n=8, detector=detector, nrot=2, nsub=1, planes=planes, passes=3,
                     segments=3, win_start=2 * 128, win_len=2 * 128, seg_exp=0, ref_exp=ref_exp,
                     prev_exp=prev_exp, stat_shift=6, excl_points=5, excl_bins=1, dump=True)
        frames = seg_frames(job, bench.rng, amplitude=2000, exp_choices=(-1, 0, 1))
        grid = await run_seg_job(bench, job, frames, gaps=(0, 1, 2, 5))
        assert grid.result.passes_done == job.passes
        assert grid.result.sat_count == 0


@cocotb.test()
@watchdog(200_000)
async def seg_pcdd_real_wide_window(dut):
    """PCDD with the real-part statistic, every row kept, 512-point frames, no dump."""
    bench = await DetBench.started(dut, seed=12)
    job = SegJob(log2n=9, detector=MODE_PCDD, pcdd_real=True, nrot=1, nsub=1, planes=1, passes=4,
                 segments=2, win_start=256, win_len=512, seg_exp=1, ref_exp=6, prev_exp=1,
                 excl_points=300, excl_bins=0)
    frames = seg_frames(job, bench.rng, amplitude=3000, exp_choices=(0, 2))
    await run_seg_job(bench, job, frames, gaps=(0, 3))


@cocotb.test()
@watchdog(200_000)
async def seg_saturation_and_cell_read(dut):
    """Clips of the segment term, the segment sum and the detector input, then debug reads."""
    bench = await DetBench.started(dut, seed=13)
    job = SegJob(log2n=8, detector=MODE_COH, nrot=1, nsub=1, planes=1, passes=2, segments=4,
                 win_start=3 * 128, win_len=4 * 128, seg_exp=-3, ref_exp=-3, stat_shift=12,
                 excl_points=2, excl_bins=0, dump=True)
    frames = seg_frames(job, bench.rng, amplitude=30000, exp_choices=(0, 3, 14))
    grid = await run_seg_job(bench, job, frames, gaps=(0, 1))
    assert grid.result.sat_count > 0, "the job was meant to saturate"
    for c in (0, 1, 127, 128, 300, 511):
        word = grid.word_index(0, 0, c)
        real, imag, prev = grid.store_words(0, 0, c)
        await bench.reg_access(REG_CELL_ADDR, write=True, data=2 * word)
        got_re = (await bench.reg_access(REG_CELL_RE))[0]
        got_im = (await bench.reg_access(REG_CELL_IM))[0]
        assert got_re == real & 0xFFFFFFFF, f"cell {c}: Sr {got_re:#x}, expected {real & 0xFFFFFFFF:#x}"
        assert got_im == imag & 0xFFFFFFFF, f"cell {c}: Si {got_im:#x}, expected {imag & 0xFFFFFFFF:#x}"


@cocotb.test()
@watchdog(200_000)
async def seg_pcnd_after_short_job(dut):
    """A segmented PCND job straight after a short-code job, with a segment exponent above the frame's."""
    from det_env import random_frames
    from det_ref import Job
    bench = await DetBench.started(dut, seed=14)
    short = Job(log2n=8, detector=MODE_PCDD, nrot=2, nsub=1, planes=1, passes=2, ref_exp=6)
    await run_checked(bench, short, random_frames(short, bench.rng, amplitude=3000))
    job = SegJob(log2n=8, detector=MODE_PCND, nrot=3, nsub=1, planes=1, passes=2, segments=5,
                 win_start=128, win_len=128, seg_exp=2, ref_exp=10, excl_points=40, excl_bins=2,
                 dump=True)
    frames = seg_frames(job, bench.rng, amplitude=8000, exp_choices=(0, 1, 4))
    await run_seg_job(bench, job, frames, gaps=(0, 7))


@cocotb.test()
@watchdog(40_000)
async def seg_abort_in_period_end(dut):
    """Abort inside a last-segment frame, then a fresh segmented job on the same cells."""
    bench = await DetBench.started(dut, seed=15)
    job = SegJob(log2n=8, detector=MODE_PCDD, nrot=1, nsub=1, planes=1, passes=3, segments=2,
                 win_start=0, win_len=256, seg_exp=0, ref_exp=5)
    frames = seg_frames(job, bench.rng, amplitude=3000)
    await bench.job_start(job)
    # frames 2 and 3 are segment 1 of pass 0; the abort lands while frame 2 writes back
    await bench.send_frames(job, frames, abort_at=(3, 20))
    await abort_settles(bench, 80)
    job = SegJob(log2n=8, detector=MODE_PCDD, nrot=1, nsub=1, planes=1, passes=3, segments=2,
                 win_start=0, win_len=256, seg_exp=0, ref_exp=5, dump=True)
    await run_seg_job(bench, job, seg_frames(job, bench.rng, amplitude=3000))


@cocotb.test()
@watchdog(600_000)
async def seg_full_grid(dut):
    """8192-point frames and the full 16,384 segmented cells, so every store bank is used."""
    bench = await DetBench.started(dut, seed=16)
    job = SegJob(log2n=13, detector=MODE_COH, nrot=2, nsub=1, planes=1, passes=2, segments=3,
                 win_start=2 * 4096, win_len=2 * 4096, seg_exp=0, ref_exp=0, stat_shift=8,
                 excl_points=9, excl_bins=1, dump=True)
    frames = seg_frames(job, bench.rng, amplitude=2000, exp_choices=(0, 1))
    grid = await run_seg_job(bench, job, frames, gaps=(0, 1))
    assert len(grid.cells) == 16384


@cocotb.test()
@watchdog(250_000)
async def seg_many_planes(dut):
    """Forty planes, as a code-planes job gives, so the plane tags need all seven bits."""
    bench = await DetBench.started(dut, seed=17)
    job = SegJob(log2n=8, detector=MODE_PCND, nrot=1, nsub=1, planes=40, passes=2, segments=2,
                 win_start=128, win_len=128, seg_exp=0, ref_exp=9, prev_exp=0, stat_shift=6,
                 excl_points=3, excl_bins=0, dump=True)
    frames = seg_frames(job, bench.rng, amplitude=2000, exp_choices=(0, 1))
    grid = await run_seg_job(bench, job, frames, gaps=(0, 2))
    assert grid.result.passes_done == job.passes

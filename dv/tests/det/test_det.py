"""Grid accumulation against the reference written from doc/det.rst."""
import random

import cocotb

from mgn_watchdog import watchdog
from det_env import DetBench, abort_settles, random_frames, run_checked
from det_ref import MODE_COH, MODE_PCDD, MODE_PCND, Frame, Grid, Job

REG_STATUS = 0x000
REG_LAST_FRAME = 0x004
REG_PASSES_DONE = 0x008
REG_SAT_COUNT = 0x00C
REG_FRAMES = 0x010
REG_CELL_ADDR = 0x014
REG_CELL_RE = 0x018
REG_CELL_IM = 0x01C
REG_CELL_PREV = 0x020


def renumber(frames, passes):
    """Give the frames new pass numbers, keeping the last-pass flags."""
    for frame in frames:
        frame.pass_index = passes[frame.pass_index]
    return frames


@cocotb.test()
@watchdog(20_000)
async def pcdd_from_random_state(dut):
    """First job after reset: nothing the stores held at power-up may reach a result."""
    bench = await DetBench.started(dut, seed=1)
    # the stores must really start with random contents for this test to mean anything
    seen = set()
    for slot in (0, 3, 700, 1501):
        await bench.reg_access(REG_CELL_ADDR, write=True, data=slot)
        for register in (REG_CELL_RE, REG_CELL_IM, REG_CELL_PREV):
            seen.add((await bench.reg_access(register))[0])
    assert len(seen) > 4, f"store contents after reset look cleared: {sorted(seen)}"
    job = Job(log2n=8, detector=MODE_PCDD, nrot=2, nsub=1, planes=2, passes=3, ref_exp=6,
              prev_exp=0, excl_points=4, excl_bins=1, dump=True)
    frames = random_frames(job, bench.rng, amplitude=4000, exp_choices=(-1, 0, 1))
    await run_checked(bench, job, frames, expect_dump=True)


@cocotb.test()
@watchdog(80_000)
async def each_mode(dut):
    bench = await DetBench.started(dut, seed=2)
    for detector, ref_exp, prev_exp in ((MODE_COH, -3, 0), (MODE_PCND, 5, 0), (MODE_PCDD, 4, 2),
                                        (3, 5, 0)):
        job = Job(log2n=8, detector=detector, nrot=2, nsub=2, planes=1, passes=3, ref_exp=ref_exp,
                  prev_exp=prev_exp, stat_shift=7, excl_points=5, excl_bins=1, dump=True)
        frames = random_frames(job, bench.rng, amplitude=6000, exp_choices=(-2, 0, 3))
        await run_checked(bench, job, frames, gaps=(0, 1, 2, 5), expect_dump=True)


@cocotb.test()
@watchdog(20_000)
async def pcdd_after_coherent(dut):
    bench = await DetBench.started(dut, seed=3)
    coherent = Job(log2n=8, detector=MODE_COH, nrot=3, nsub=1, planes=1, passes=2, ref_exp=0,
                   stat_shift=10)
    await run_checked(bench, coherent, random_frames(coherent, bench.rng, amplitude=20000))
    pcdd = Job(log2n=8, detector=MODE_PCDD, nrot=3, nsub=1, planes=1, passes=3, ref_exp=8,
               excl_points=2)
    await run_checked(bench, pcdd, random_frames(pcdd, bench.rng, amplitude=3000))


@cocotb.test()
@watchdog(72_000)
async def windows(dut):
    """Windows shorter than half a frame, longer with odd row bases, and wrapping."""
    bench = await DetBench.started(dut, seed=4)
    cases = [
        dict(detector=MODE_PCND, win_start=200, win_len=100, nrot=3),
        dict(detector=MODE_COH, win_start=5, win_len=129, nrot=3),
        dict(detector=MODE_PCDD, win_start=250, win_len=255, nrot=2),
        dict(detector=MODE_PCDD, win_start=17, win_len=3, nrot=5),
    ]
    for case in cases:
        job = Job(log2n=8, nsub=1, planes=2, passes=2, ref_exp=3, stat_shift=6, dump=True,
                  excl_points=6, excl_bins=2, rot_step=1, code_slip=0x0180_0000, **case)
        frames = random_frames(job, bench.rng, amplitude=5000)
        await run_checked(bench, job, frames, gaps=(0, 1, 3), expect_dump=True)


@cocotb.test()
@watchdog(27_000)
async def shared_word_forwarding(dut):
    """Rows that share a store word, updated two cycles apart across a frame boundary."""
    bench = await DetBench.started(dut, seed=5)
    for detector in (MODE_PCND, MODE_PCDD, MODE_COH):
        # one kept point per row: rows 0 and 1 share word 0. In pass 1 the kept cell of bin 0
        # is the last of its frame and that of bin 1 the first of the next frame.
        job = Job(log2n=8, detector=detector, nrot=2, nsub=1, planes=1, passes=4, win_start=255,
                  win_len=1, rot_first=0, rot_step=1, code_slip=1 << 24, ref_exp=2, dump=True)
        frames = random_frames(job, bench.rng, amplitude=8000)
        await run_checked(bench, job, frames, gaps=(0,), expect_dump=True)


@cocotb.test()
@watchdog(43_000)
async def outer_bin_offsets(dut):
    """Large rotations and sub-offset slips over passes up to 1999."""
    bench = await DetBench.started(dut, seed=6)
    job = Job(log2n=8, detector=MODE_PCND, nrot=4, nsub=2, planes=1, passes=4, rot_first=-60,
              rot_step=40, code_slip=0x0037_4BC6, sub_slip=-0x0123_4567, ref_exp=6, dump=True,
              excl_points=3)
    frames = random_frames(job, bench.rng, amplitude=3000)
    renumber(frames, [0, 1997, 1998, 1999])
    grid_offsets = {job.offset(b, p) for b in range(job.bins) for p in (1997, 1998, 1999)}
    assert len(grid_offsets) > 4, "test offsets do not spread"
    await run_checked(bench, job, frames, expect_dump=True)


@cocotb.test()
@watchdog(30_000)
async def saturation(dut):
    """Large inputs clip terms and sums; the count follows the reference."""
    bench = await DetBench.started(dut, seed=7)
    for detector, ref_exp in ((MODE_PCND, -8), (MODE_COH, -16), (MODE_PCDD, -2)):
        job = Job(log2n=8, detector=detector, nrot=1, nsub=2, planes=1, passes=4, ref_exp=ref_exp,
                  prev_exp=0, stat_shift=30, excl_points=2)
        frames = random_frames(job, bench.rng, amplitude=32000, exp_choices=(0, 2))
        renumber(frames, [0, 1, 1998, 1999])
        result = await run_checked(bench, job, frames)
        expected = result["grid"].result.sat_count
        assert expected > 0, "the case does not saturate"
        assert int(dut.det_sat_count.value) == expected, (
            f"det_sat_count {int(dut.det_sat_count.value)}, expected {expected}")
        value, error, _ = await bench.reg_access(REG_SAT_COUNT)
        assert not error and value == expected
        status, _, _ = await bench.reg_access(REG_STATUS)
        assert status & 0x10, "GRID_SAT status bit not set"


@cocotb.test()
@watchdog(40_000)
async def long_job_scaling(dut):
    """REF_EXP above 31, as 2,000-pass jobs at large N need: no saturation, sums as specified."""
    bench = await DetBench.started(dut, seed=13)
    for detector, ref_exp, prev_exp, exps in ((MODE_PCND, 56, 0, (20, 24)),
                                              (MODE_PCDD, 46, 21, (20, 21)),
                                              (MODE_COH, 36, 0, (30, 31)),
                                              (MODE_PCND, 127, 0, (31,))):
        job = Job(log2n=8, detector=detector, nrot=2, nsub=1, planes=1, passes=4, ref_exp=ref_exp,
                  prev_exp=prev_exp, stat_shift=0, excl_points=3, dump=True)
        frames = random_frames(job, bench.rng, amplitude=6000, exp_choices=exps)
        renumber(frames, [0, 1, 1998, 1999])
        result = await run_checked(bench, job, frames, expect_dump=True)
        grid = result["grid"]
        assert grid.result.sat_count == 0, f"reference saturates at REF_EXP {ref_exp}"
        assert int(dut.det_sat_count.value) == 0, f"det_sat_count at REF_EXP {ref_exp}"
        if ref_exp < 100:
            assert max(wb[0] for wb in result["writebacks"]) > 1000, "sums too small to mean anything"


@cocotb.test()
@watchdog(20_000)
async def pcdd_quarter_bin(dut):
    """A signal turning a quarter cycle per pass: Re{y conj(prev)} is zero, |sum| is not."""
    bench = await DetBench.started(dut, seed=8)
    job = Job(log2n=8, detector=MODE_PCDD, nrot=1, nsub=2, planes=1, passes=6, ref_exp=8,
              excl_points=2)
    frames = random_frames(job, bench.rng, amplitude=1500, signal=(0, 1, 77, 3000, 1))
    result = await run_checked(bench, job, frames)
    finals = [wb for wb in result["writebacks"] if wb[4]]
    peak = max(finals, key=lambda wb: wb[0])
    assert (peak[1], peak[2]) == (77, 1), f"peak at point {peak[1]} bin {peak[2]}"
    others = sorted(wb[0] for wb in finals if (wb[1], wb[2]) != (77, 1))
    assert peak[0] > 3 * others[-1], f"peak {peak[0]} against next {others[-1]}"
    grid = result["grid"]
    cell = grid.cells[(0, 1, 77)]
    assert abs(cell.sum_re) * 8 < abs(cell.sum_im), "the real part should stay near zero"


@cocotb.test()
@watchdog(30_000)
async def pcdd_real_part(dut):
    """PCDD_REAL: the statistic is the real sum plus 2^31, a negative sum stays below 2^31."""
    bench = await DetBench.started(dut, seed=14)
    # turn 0 keeps the phase (positive real part), turn 2 flips it every pass (negative)
    for turn, point in ((0, 77), (2, 190)):
        job = Job(log2n=8, detector=MODE_PCDD, nrot=1, nsub=2, planes=1, passes=6, ref_exp=8,
                  excl_points=2, pcdd_real=True, dump=True)
        frames = random_frames(job, bench.rng, amplitude=1500, signal=(0, 1, point, 3000, turn))
        result = await run_checked(bench, job, frames, gaps=(0, 2), expect_dump=True)
        finals = {(wb[1], wb[2]): wb[0] for wb in result["writebacks"] if wb[4]}
        value = finals[(point, 1)]
        noise = sorted(v for key, v in finals.items() if key != (point, 1))
        if turn == 0:
            assert value > (1 << 31) and value - (1 << 31) > 3 * (noise[-1] - (1 << 31)), (
                f"in-phase signal {value:#x}, strongest noise {noise[-1]:#x}")
        else:
            assert value < (1 << 31) and (1 << 31) - value > 3 * ((1 << 31) - noise[0]), (
                f"flipping signal {value:#x}, weakest noise {noise[0]:#x}")
        # the noise is centred on the offset: both signs occur
        assert noise[0] < (1 << 31) < noise[-1]
    # first pass of a plane: the sum is zero, so the statistic is exactly 2^31
    job = Job(log2n=8, detector=MODE_PCDD, nrot=1, nsub=1, planes=1, passes=1, ref_exp=8,
              pcdd_real=True)
    result = await run_checked(bench, job, random_frames(job, bench.rng, amplitude=1500))
    assert {wb[0] for wb in result["writebacks"]} == {1 << 31}


@cocotb.test()
@watchdog(20_000)
async def dump_backpressure(dut):
    bench = await DetBench.started(dut, seed=9)
    bench.dump_ready_prob = 0.35
    job = Job(log2n=8, detector=MODE_COH, nrot=2, nsub=1, planes=2, passes=2, ref_exp=0,
              win_start=30, win_len=140, dump=True, excl_points=1, stat_shift=4)
    frames = random_frames(job, bench.rng, amplitude=9000)
    await run_checked(bench, job, frames, expect_dump=True)
    assert bench.dump_last_seen == 1, "det_dump_last count"
    bench.dump_ready_prob = 1.0


@cocotb.test()
@watchdog(20_000)
async def abort_mid_frame(dut):
    bench = await DetBench.started(dut, seed=10)
    job = Job(log2n=8, detector=MODE_PCDD, nrot=2, nsub=1, planes=1, passes=3, ref_exp=5)
    frames = random_frames(job, bench.rng, amplitude=3000)
    await bench.job_start(job)
    await bench.send_frames(job, frames, abort_at=(3, 101))
    await abort_settles(bench, 50)
    # the next job must not see anything of the aborted one
    job = Job(log2n=8, detector=MODE_PCDD, nrot=2, nsub=1, planes=1, passes=3, ref_exp=5,
              dump=True)
    await run_checked(bench, job, random_frames(job, bench.rng, amplitude=3000), expect_dump=True)


@cocotb.test()
@watchdog(20_000)
async def zone_none_and_registers(dut):
    bench = await DetBench.started(dut, seed=12)
    _, error, _ = await bench.reg_access(0x800)
    assert error, "unmapped offset must give an error"
    _, error, _ = await bench.reg_access(REG_FRAMES, write=True, data=1)
    assert error, "write to a read-only register must give an error"
    job = Job(log2n=8, detector=MODE_PCDD, nrot=3, nsub=1, planes=2, passes=3, ref_exp=5,
              win_start=100, win_len=200)
    frames = random_frames(job, bench.rng, amplitude=3000)
    result = await run_checked(bench, job, frames, zone_none=True)
    grid = result["grid"]
    value, error, _ = await bench.reg_access(REG_FRAMES)
    assert not error and value == len(frames)
    value, _, _ = await bench.reg_access(REG_PASSES_DONE)
    assert value == grid.result.passes_done == 3
    assert int(dut.det_passes_done.value) == 3
    value, _, _ = await bench.reg_access(REG_LAST_FRAME)
    last = frames[-1]
    assert value == last.pass_index | (last.plane << 16) | (last.bin_index << 24)
    status, _, _ = await bench.reg_access(REG_STATUS)
    assert status & 1, "not idle after the job"
    # debug reads of a few cells
    rng = random.Random(5)
    for _ in range(6):
        plane, bin_index, index = rng.randrange(2), rng.randrange(3), rng.randrange(200)
        slot = job.slot(plane, bin_index, index)
        _, error, cycles = await bench.reg_access(REG_CELL_ADDR, write=True, data=slot)
        assert not error and cycles <= 16
        cell = grid.cells[(plane, bin_index, index)]
        got_re, _, _ = await bench.reg_access(REG_CELL_RE)
        got_im, _, _ = await bench.reg_access(REG_CELL_IM)
        got_prev, _, _ = await bench.reg_access(REG_CELL_PREV)
        status, _, _ = await bench.reg_access(REG_STATUS)
        assert status & 0x20, "CELL_VALID not set"
        assert got_re == cell.sum_re & 0xFFFFFFFF, f"slot {slot} real sum"
        assert got_im == cell.sum_im & 0xFFFFFFFF, f"slot {slot} imaginary sum"
        assert got_prev == ((cell.prev_im & 0xFFFF) << 16) | (cell.prev_re & 0xFFFF)

"""Grid accumulation and peak search together: the zone comes back through the grid."""
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mgn_watchdog import watchdog
from det_env import DetBench, random_frames
from det_ref import MODE_COH, MODE_PCDD, MODE_PCND, Grid, Job
from pk_ref import PeakSearch


async def run_full_job(bench, job, frames, fft_sat=0, gaps=(0,)):
    grid = Grid(job)
    for frame in frames:
        grid.frame(frame)
    search = PeakSearch(job, grid)
    search.run(grid.result.writebacks)
    bench.dut.use_pk.value = 1
    bench.dut.fft_sat_count.value = fft_sat
    done = bench.pk_done
    dumped = len(bench.dump_words)
    await bench.job_start(job)
    await bench.send_frames(job, frames, gaps=gaps)
    assert await bench.wait_for("pk_done", done + 1, 100000), "no pk_done"
    words = await bench.report()
    expected = search.report(grid.result.passes_done, fft_sat, grid.result.sat_count)
    for index, (have, want) in enumerate(zip(words, expected)):
        assert have == want, f"report word {index}: got {have:#018x}, expected {want:#018x}"
    if job.dump:
        assert bench.dump_words[dumped:] == grid.dump(), "dump differs"
    for _ in range(5):
        await RisingEdge(bench.dut.clk_core)
    assert bench.dut.det_idle.value and bench.dut.pk_idle.value
    bench.dut.use_pk.value = 0
    return grid, search, words


@cocotb.test()
@watchdog(25_000)
async def multi_plane_peak_in_plane_zero(dut):
    """Peaks of every plane in one list; the zone of the plane-0 peak leaves the noise."""
    bench = await DetBench.started(dut, seed=31)
    job = Job(log2n=8, detector=MODE_PCND, nrot=2, nsub=1, planes=3, passes=3, ref_exp=8,
              win_start=20, win_len=150, excl_points=4, excl_bins=1, dump=True, rot_first=-1,
              rot_step=2, code_slip=0x0050_0000, thresh=0x0600, rate=0, start_tick=987654,
              spp=(2046 << 24) + 12345, prefilter=1, carr_freq=0x0123_4567, rot_freq=0x0020_0000)
    frames = random_frames(job, bench.rng, amplitude=1200)
    boost = {(0, 1, 60): 9000, (1, 0, 100): 5000, (2, 1, 30): 6000}
    for frame in frames:
        for (plane, bin_index, point), level in boost.items():
            if frame.plane == plane and frame.bin_index == bin_index:
                index = (point + job.offset(bin_index, frame.pass_index)) % job.points
                frame.cells[index] = (level, -level // 2)
    grid, search, words = await run_full_job(bench, job, frames, fft_sat=7)
    planes = [(word >> 56) & 31 for word in words[8:11]]
    assert planes == [0, 2, 1], f"planes of the top three peaks: {planes}"
    assert words[0] >> 48 & 1, "no detection"
    # 900 final cells, less the zone: bins 0 and 1, nine points each
    assert words[2] >> 32 == 900 - 18, f"noise cells {words[2] >> 32}"


@cocotb.test()
@watchdog(20_000)
async def pcdd_quarter_bin_detected(dut):
    bench = await DetBench.started(dut, seed=32)
    job = Job(log2n=8, detector=MODE_PCDD, nrot=1, nsub=2, planes=1, passes=8, ref_exp=8,
              excl_points=2, excl_bins=0, thresh=0x0400)
    frames = random_frames(job, bench.rng, amplitude=1500, signal=(0, 1, 140, 2500, 1))
    grid, search, words = await run_full_job(bench, job, frames, gaps=(0, 1, 4))
    top = words[8]
    assert (top >> 48) & 127 == 1 and (top >> 32) & 0x1FFF == 140, f"top peak {top:#018x}"
    assert words[0] >> 48 & 1, "quarter-bin signal not detected"


@cocotb.test()
@watchdog(20_000)
async def pcdd_real_detected(dut):
    """The real-part statistic through the peak search: PSNR from the offset values."""
    bench = await DetBench.started(dut, seed=34)
    job = Job(log2n=8, detector=MODE_PCDD, nrot=1, nsub=2, planes=1, passes=8, ref_exp=8,
              excl_points=2, excl_bins=0, thresh=0x0400, pcdd_real=True)
    frames = random_frames(job, bench.rng, amplitude=1500, signal=(0, 0, 33, 2500, 0))
    grid, search, words = await run_full_job(bench, job, frames, gaps=(0, 3))
    top = words[8]
    assert (top >> 48) & 127 == 0 and (top >> 32) & 0x1FFF == 33, f"top peak {top:#018x}"
    assert top & 0xFFFFFFFF > 1 << 31
    assert words[0] >> 48 & 1, "in-phase signal not detected"


@cocotb.test()
@watchdog(20_000)
async def coherent_window_outer_bins(dut):
    bench = await DetBench.started(dut, seed=33)
    job = Job(log2n=9, detector=MODE_COH, nrot=3, nsub=1, planes=1, passes=2, ref_exp=-2,
              stat_shift=12, win_start=400, win_len=300, rot_first=-40, rot_step=40,
              code_slip=-0x0123_4567, excl_points=6, excl_bins=1, rate=1, start_tick=5,
              spp=(4092 << 24) + 77, prefilter=2, carr_freq=-1000, sub_freq=3, rot_freq=-0x10_0000)
    frames = random_frames(job, bench.rng, amplitude=3000, exp_choices=(-1, 0, 1))
    await run_full_job(bench, job, frames, gaps=(0, 3))


@cocotb.test()
@watchdog(60_000)
async def high_planes_and_peak_candidate(dut):
    """A plain job of 40 planes keeps every plane bit, and a GPCDD job after it taps the cell
    of the plane-37 peak that it takes as candidate 0 (CAND_SRC = 1)."""
    bench = await DetBench.started(dut, seed=35)
    geometry = dict(log2n=8, nrot=1, nsub=1, planes=40, passes=2, ref_exp=8, win_start=20, win_len=16)
    job = Job(detector=MODE_PCND, excl_points=2, excl_bins=0, thresh=0x0400, **geometry)
    frames = random_frames(job, bench.rng, amplitude=1200, signal=(37, 0, 30, 6000, 0))
    _, _, words = await run_full_job(bench, job, frames)
    top = words[8]
    assert top >> 63 and (top >> 56) & 127 == 37, f"top peak {top:#018x}"

    tapped = []

    async def tap_monitor():
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if dut.tap_valid.value:
                tapped.append((int(dut.tap_cand.value), int(dut.tap_pass.value), int(dut.tap_re.value),
                               int(dut.tap_im.value)))

    monitor = cocotb.start_soon(tap_monitor())
    confirm = Job(detector=3, thresh=0x0400 | 1 << 16 | 1 << 23, **geometry)
    frames = random_frames(confirm, bench.rng, amplitude=1200, signal=(37, 0, 30, 6000, 0))
    dut.use_pk.value = 1
    done = bench.pk_done
    await bench.job_start(confirm)
    entry = int(dut.tap_cands.value) & ((1 << 27) - 1)
    assert entry == 37 << 20 | 30, f"candidate 0 latched as {entry:#x}"
    await bench.send_frames(confirm, frames)
    assert await bench.wait_for("pk_done", done + 1, 100000), "no pk_done"
    dut.use_pk.value = 0
    monitor.cancel()
    expected = []
    for frame in frames:
        if frame.plane == 37 and frame.bin_index == 0:
            re, im = frame.cells[(30 + confirm.offset(0, frame.pass_index)) % confirm.points]
            expected.append((0, frame.pass_index, re & 0xFFFF, im & 0xFFFF))
    assert tapped == expected, f"tap outputs {tapped}, expected {expected}"

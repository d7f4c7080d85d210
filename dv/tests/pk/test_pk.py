"""Peak search and decision against the reference written from doc/pk.rst."""
import math

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mgn_watchdog import watchdog
from det_ref import MODE_PCND, Job
from pk_env import PkBench, run_pk_job
from pk_ref import psnr_fixed, psnr_float

REG_STATUS = 0x000
REG_PSNR = 0x004
REG_PEAKS = 0x008
REG_RPT_IDX = 0x00C
REG_RPT_LO = 0x010
REG_RPT_HI = 0x014

# 0.02 dB of table error, half a Q8.8 step of rounding, and the constant
PSNR_TOLERANCE_DB = 0.02 + 0.5 / 256 + 0.001


def grid_cells(job, rng, value_of, passes=None):
    """Write-backs in stream order for every pass, plane, bin and window point."""
    cells = []
    passes = job.passes if passes is None else passes
    for pass_index in range(passes):
        for plane in range(job.planes):
            for bin_index in range(job.bins):
                points = [(job.win_start + index) % job.points for index in range(job.window)]
                rng.shuffle(points)
                for point in points:
                    cells.append((value_of(pass_index, plane, bin_index, point), point, bin_index,
                                  plane, pass_index == passes - 1))
    return cells


def base_job(**changes):
    settings = dict(log2n=8, detector=MODE_PCND, nrot=2, nsub=2, planes=2, passes=2, win_start=40,
                    win_len=60, excl_points=3, excl_bins=1, rate=0, start_tick=123456789,
                    spp=2046 << 24 | 0x3456, prefilter=3, rot_first=-3, rot_step=2,
                    code_slip=0x0012_3456, sub_slip=-0x0008_0000, carr_freq=-0x1234_5678,
                    sub_freq=0x0010_0000, rot_freq=0x0340_0000, thresh=0x0A00)
    settings.update(changes)
    return Job(**settings)


@cocotb.test()
@watchdog(20_000)
async def random_jobs(dut):
    bench = PkBench(dut, seed=21)
    await bench.start()
    for number, (rate, passes, planes, excl_points) in enumerate(
            ((0, 2, 2, 3), (1, 3, 1, 0), (2, 5, 3, 12), (0, 1999, 1, 5))):
        job = base_job(rate=rate, passes=passes, planes=planes, excl_points=excl_points,
                       start_tick=bench.rng.getrandbits(48), spp=bench.rng.getrandbits(40))
        rng = bench.rng

        def value_of(pass_index, plane, bin_index, point):
            return rng.getrandbits(20) + (rng.getrandbits(28) if rng.random() < 0.01 else 0)

        cells = grid_cells(job, rng, value_of, passes=min(passes, 2))
        if passes > 2:
            # only the last pass counts, so earlier ones are left out to save time
            cells = [cell for cell in cells if cell[4]]
        model, _, _ = await run_pk_job(bench, job, cells, fft_sat=number, grid_sat=3 * number,
                                       gap_prob=0.2)
        assert len(model.entries) == 8


@cocotb.test()
@watchdog(20_000)
async def exclusion_and_ties(dut):
    bench = PkBench(dut, seed=22)
    await bench.start()
    job = base_job(planes=2, excl_points=3, excl_bins=1)
    final = True
    cells = [
        (100, 10, 0, 0, final),   # A
        (100, 12, 0, 0, final),   # tie with A and near it: dropped
        (150, 11, 1, 0, final),   # near A, larger: replaces A
        (120, 255, 0, 0, final),  # 11 points from A around the wrap: separate
        (120, 7, 3, 0, final),    # bin gap 3: separate, after the earlier 120
        (90, 200, 1, 1, final),   # other plane
        (95, 203, 2, 1, final),   # near the 90 (gap 3 points, 1 bin): replaces it
        (80, 100, 0, 0, final),
        (80, 110, 0, 0, final),
        (80, 120, 0, 0, final),
        (80, 130, 0, 0, final),   # list full of eight now
        (80, 140, 0, 0, final),   # equal to the smallest, near none: never enters
        (500, 13, 0, 0, final),   # near the 150 (bin 1, point 11): replaces it
        (499, 5, 0, 1, final),    # plane 1 only
        (300, 253, 0, 0, final),  # near the 120 at 255 and the 500? no: 16 points from 13
        (60, 254, 0, 0, False),   # not final: ignored
    ]
    model, words, _ = await run_pk_job(bench, job, cells)
    values = [word & 0xFFFFFFFF for word in words[8:16]]
    assert values == [500, 499, 300, 120, 95, 80, 80, 80], f"peak values {values}"
    assert words[2] >> 32 == model.cells


@cocotb.test()
@watchdog(20_000)
async def strongest_in_plane_zero(dut):
    """Three planes, strongest peak in plane 0; every plane reaches the list."""
    bench = PkBench(dut, seed=23)
    await bench.start()
    job = base_job(planes=3, nrot=2, nsub=1, passes=3, excl_points=2, excl_bins=0)
    rng = bench.rng
    spikes = {(0, 1, 50): 9000000, (1, 0, 70): 5000000, (2, 1, 90): 6000000}

    def value_of(pass_index, plane, bin_index, point):
        return spikes.get((plane, bin_index, point), 1000 + rng.randrange(2000))

    cells = grid_cells(job, rng, value_of)
    model, words, _ = await run_pk_job(bench, job, cells)
    planes = [(word >> 56) & 31 for word in words[8:11]]
    assert planes == [0, 2, 1], f"planes of the top peaks {planes}"
    assert bench.zone_requests[-1][1:] == (0, 1, 50)
    # the noise keeps every final cell but the zone of the top peak (5 points, 1 bin)
    assert model.cells == 3 * 2 * 60 - 5


@cocotb.test()
@watchdog(20_000)
async def psnr_range(dut):
    """PSNR from below 0 dB to 60 dB against floating point, plus the special values."""
    bench = PkBench(dut, seed=24)
    await bench.start()
    job = base_job(planes=1, nrot=1, nsub=1, passes=1, win_start=0, win_len=64, excl_points=0,
                   excl_bins=0)
    rng = bench.rng
    checked = []
    cases = []
    for ratio in (4.0, 10.0, 31.6, 100.0, 1000.0, 1e4, 1e5, 1e6):
        sigma = 40.0 if ratio < 1e4 else 4.0
        noise = [int(1000000 + rng.gauss(0, sigma)) for _ in range(63)]
        mean = sum(noise) / len(noise)
        std = math.sqrt(sum((value - mean) ** 2 for value in noise) / len(noise))
        cases.append(noise + [int(mean + ratio * std)])
    # The peak is the largest cell, so low ratios need noise that mostly sits at the
    # peak value: with a share q of it there, the ratio is sqrt((1 - q) / q).
    for share in (0.5, 0.8, 0.9, 0.95):
        high = round(63 * share)
        cases.append([3000] + [3000] * high + [1000] * (63 - high))
    for values in cases:
        order = list(range(64))
        rng.shuffle(order)
        cells = [(values[index], order[index], 0, 0, True) for index in range(64)]
        model, words, _ = await run_pk_job(bench, job, cells)
        num, den = model.num_den()
        got = words[2] & 0xFFFF
        got = got - 65536 if got & 0x8000 else got
        assert got == psnr_fixed(1, num, den)
        reference = psnr_float(num, den)
        assert abs(got / 256 - reference) <= PSNR_TOLERANCE_DB, (
            f"{got / 256:.4f} dB against {reference:.4f} dB")
        checked.append(reference)
    assert min(checked) < 0 and max(checked) > 55

    # The peak is the largest cell, so num <= 0 needs a flat grid or a zone that covers
    # every cell; then constant noise under a higher peak, and no final cell at all.
    wide = base_job(planes=1, nrot=1, nsub=1, passes=1, win_start=0, win_len=64,
                    excl_points=255, excl_bins=0)
    cases = [
        (job, [42] * 16, -32768),
        (wide, [900, 5, 7, 3], -32768),
        (job, [700] * 20 + [701], 32767),
        (job, [], -32768),
    ]
    for case_job, values, expected in cases:
        cells = [(value, index, 0, 0, True) for index, value in enumerate(values)]
        if not values:
            cells = [(7, 3, 0, 0, False)]
        _, words, _ = await run_pk_job(bench, case_job, cells)
        assert words[2] & 0xFFFF == expected & 0xFFFF, f"{values[:3]}: PSNR {words[2] & 0xFFFF:#06x}"
        assert words[0] >> 48 & 1 == int(bool(values) and expected >= case_job.thresh)


@cocotb.test()
@watchdog(20_000)
async def threshold_boundary(dut):
    bench = PkBench(dut, seed=25)
    await bench.start()
    rng = bench.rng
    values = [int(50000 + rng.gauss(0, 300)) for _ in range(63)] + [58000]
    cells = [(value, index, 0, 0, True) for index, value in enumerate(values)]
    job = base_job(planes=1, nrot=1, nsub=1, passes=1, win_start=0, win_len=64, excl_points=0,
                   excl_bins=0)
    model, words, _ = await run_pk_job(bench, job, cells)
    psnr = words[2] & 0xFFFF
    assert 0 < psnr < 0x7FFF
    for thresh, decision in ((psnr, 1), (psnr + 1, 0), (psnr - 1, 1), (0, 1), (0xFFFF, 0)):
        job.thresh = thresh
        _, words, _ = await run_pk_job(bench, job, cells)
        assert words[0] >> 48 & 1 == decision, f"THRESH {thresh:#06x} against PSNR {psnr:#06x}"
        status, _ = await bench.reg_access(REG_STATUS)
        assert status >> 2 & 1 == decision and status & 3 == 3


@cocotb.test()
@watchdog(20_000)
async def registers_and_abort(dut):
    bench = PkBench(dut, seed=26)
    await bench.start()
    _, error = await bench.reg_access(0x100)
    assert error
    _, error = await bench.reg_access(REG_PSNR, write=True, data=5)
    assert error
    job = base_job(planes=1, passes=2)
    rng = bench.rng
    cells = grid_cells(job, rng, lambda *_: rng.getrandbits(24))
    model, words, latency = await run_pk_job(bench, job, cells)
    assert latency < 100, f"pk_done {latency} cycles after det_done"
    psnr, _ = await bench.reg_access(REG_PSNR)
    assert psnr == words[2] & 0xFFFF
    peaks, _ = await bench.reg_access(REG_PEAKS)
    assert peaks == 8
    for index in (1, 8, 17):
        _, error = await bench.reg_access(REG_RPT_IDX, write=True, data=index)
        assert not error
        low, _ = await bench.reg_access(REG_RPT_LO)
        high, _ = await bench.reg_access(REG_RPT_HI)
        assert (high << 32) | low == words[index], f"word {index} through the registers"

    # abort in the middle of the stream
    await bench.job_start(job)
    await bench.send(cells[:100])
    done = bench.done
    dut.ctl_job_abort.value = 1
    await RisingEdge(dut.clk_core)
    dut.ctl_job_abort.value = 0
    await ReadOnly()
    assert dut.pk_idle.value, "not idle one cycle after the abort"
    for _ in range(100):
        await RisingEdge(dut.clk_core)
    assert bench.done == done, "pk_done after an abort"
    status, _ = await bench.reg_access(REG_STATUS)
    assert status & 3 == 1, f"status {status:#x} after the abort"
    # and the next job is clean
    await run_pk_job(bench, job, cells)


@cocotb.test()
@watchdog(40_000)
async def peak_list_high_planes(dut):
    """75 planes: peaks from plane 32 and above reach the candidate list valid, with all seven plane bits."""
    bench = PkBench(dut, seed=25)
    await bench.start()
    job = base_job(planes=75, nrot=1, nsub=1, passes=1, win_len=8, excl_points=2, excl_bins=0)
    rng = bench.rng
    spikes = {(70, 0, 42): 9000000, (33, 0, 45): 7000000, (5, 0, 41): 5000000}

    def value_of(pass_index, plane, bin_index, point):
        return spikes.get((plane, bin_index, point), 1000 + rng.randrange(2000))

    cells = grid_cells(job, rng, value_of)
    _, words, _ = await run_pk_job(bench, job, cells)
    assert [(word >> 56) & 127 for word in words[8:11]] == [70, 33, 5]
    peak_list = int(dut.pk_peak_list.value)
    for index, ((plane, bin_index, point), value) in enumerate(spikes.items()):
        entry = peak_list >> (60 * index) & ((1 << 60) - 1)
        want = 1 << 59 | plane << 52 | bin_index << 45 | point << 32 | value
        assert entry == want, f"candidate list entry {index}: {entry:#x}, expected {want:#x}"

"""GPCDD and MCDD confirmation jobs through the top, bit-exact against the model."""
import os
import random

import cocotb

import top_confirm
from mgn_model import firmware as model_fw
from mgn_model import gpc as model_gpc
from test_top_jobs import satellite, seed
from test_top_perf import wait_job_running
from top_fw import ST_ABORTED

BIN_HZ = 1.023e6 / 127
PERIOD_SAMPLES = 2540
LONG = os.environ.get("MGN_LONG") == "1"


def neighbour_cells(cell, bins):
    plane, b, point = cell
    return [(plane, b + step, point) for step in (-1, 1) if 0 <= b + step < bins]


def random_cells(rng, count, bins, n, planes=1):
    return [(rng.randrange(planes), rng.randrange(bins), rng.randrange(n)) for _ in range(count)]


@cocotb.test()
async def gpcdd_table_jobs(tb):
    """GPCDD from the candidate table: M = 2 on 1 candidate, M = 10 on 17, M = 16 on 64."""
    rng = random.Random(seed() * 7919)
    bench = top_confirm.ConfirmBench(tb)
    # 0.6 of a bin above bin 2, so the fine frequency wraps and the upper neighbour is stronger
    await bench.capture([satellite(code=127, cn0=50.0, doppler=0.6 * BIN_HZ, code_phase=40.5)], samples=60000,
                        rng_seed=seed() + 30)

    job = top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=4)
    desc = bench.place(job, 100)
    signal = top_confirm.signal_cells(desc, bench.codes_i[100:], bench.codes_q[100:])
    await bench.run_confirmation(job, 100, branches=2, cells=signal[:1])

    # two planes and a window: one candidate outside the window, a repeated cell, plane 1 cells
    job = top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=14, planes=2, hoff=1, win_start=20,
                                       win_len=200)
    desc = bench.place(job, 300)
    signal = top_confirm.signal_cells(desc, bench.codes_i[300:], bench.codes_q[300:])
    cells = list(signal) + neighbour_cells(signal[0], 4) + [signal[0], (0, 1, 250), (1, 2, signal[0][2])]
    cells += [(rng.randrange(2), rng.randrange(4), 20 + rng.randrange(200)) for _ in range(17 - len(cells))]
    await bench.run_confirmation(job, 300, branches=10, cells=cells[:17], lag_shift=2)

    job = top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=20)
    desc = bench.place(job, 0)
    signal = top_confirm.signal_cells(desc, bench.codes_i, bench.codes_q)
    cells = list(signal) + neighbour_cells(signal[0], 4)
    cells += [(0, signal[0][1], (signal[0][2] + step) % 256) for step in (-2, -1, 1, 2)]
    cells += random_cells(rng, 64 - len(cells), 4, 256)
    await bench.run_confirmation(job, 0, branches=16, cells=cells, lag_shift=3)


@cocotb.test()
async def gpcdd_previous_peaks_and_abort(tb):
    """Candidates from the previous job's peaks, an abort mid-job, then a clean GPCDD job."""
    bench = top_confirm.ConfirmBench(tb)
    await bench.capture([satellite(code=127, cn0=48.0, doppler=-0.3 * BIN_HZ, code_phase=77.0)], samples=60000,
                        rng_seed=seed() + 31)
    env, fw = bench.env, bench.fw

    await bench.run_plain(top_confirm.confirmation_job(detector=model_fw.DET_PCND, nrot=4, rot_first=-2,
                                                       passes=3), 50)
    await bench.run_confirmation(top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=8), 50, branches=4,
                                 cand_n=8, cand_src=1)
    await bench.run_confirmation(top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=6), 900, branches=5,
                                 cand_n=3, cand_src=1, lag_shift=1)

    # abort while the tap is feeding the lag sums
    job = top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=20, tag=0x5A)
    desc = model_gpc.with_fields(bench.place(job, 0), gpc_m=16, cand_n=64, cand_src=0)
    result = await fw.push(desc)
    assert result.accepted
    await wait_job_running(env, result.seq, timeout_cycles=20000)
    waited = 0
    while await env.read("det", "FRAMES") < 24:
        assert waited < 400000, "the GPCDD job made no progress"
        await env.cycles(200)
        waited += 200
    await fw.write("ABORT", result.seq)
    (report,) = await fw.wait_reports(1, timeout_cycles=200000)
    await fw.consume(1)
    assert report.status == ST_ABORTED and report.seq == result.seq
    assert report.words[28:32] == [0, 0, 0, 0], "an aborted job reports no confirmation result"
    status = await env.read("gpc", "STATUS")
    assert status & 1, "the confirmation unit is not idle after the abort"
    assert not status >> 1 & 1, "results of an aborted job are shown as valid"

    job = top_confirm.confirmation_job(nrot=4, rot_first=-2, passes=10)
    desc = bench.place(job, 400)
    signal = top_confirm.signal_cells(desc, bench.codes_i[400:], bench.codes_q[400:])
    await bench.run_confirmation(job, 400, branches=6, cells=signal[:2] + neighbour_cells(signal[0], 4))


async def nh_run(tb, length, residual, phases, straddle=False, seed_offset=0):
    """MCDD jobs that start on successive code periods of one capture, one per overlay phase."""
    bits = top_confirm.nh_codes(length)
    passes = 30
    first_boundary = 2335
    offsets = [first_boundary + PERIOD_SAMPLES * j + (PERIOD_SAMPLES // 2 if straddle else 0) for j in phases]
    bench = top_confirm.ConfirmBench(tb)
    samples = max(offsets) + (passes + 2) * PERIOD_SAMPLES
    await bench.capture([top_confirm.nh_satellite(bits, 0, residual, code_phase=10.25)], samples=samples,
                        rng_seed=seed() + 40 + seed_offset)
    decided = []
    for j, offset in zip(phases, offsets):
        job = top_confirm.mcdd_job(bits, passes, nrot=3, rot_first=-1)
        desc = bench.place(job, offset)
        signal = top_confirm.signal_cells(desc, bench.codes_i[offset:], bench.codes_q[offset:], count=2)
        cells = signal + [(0, 0, signal[0][2]), (0, 1, (signal[0][2] + 128) % 256)]
        _, expected = await bench.run_confirmation(job, offset, cells=cells, lag_shift=4)
        unit = expected.confirmation
        best = unit.results[unit.best()]
        decided.append((j, best.phase, best.margin))
        tb._log.info("NH%d, %.0f Hz, start period %d%s: phase %d, margin %d", length, residual, j,
                     " plus half" if straddle else "", best.phase, best.margin)
        if not straddle:
            # pass 0 is code period j + 1 of the signal, whose overlay bit is j + 1
            assert best.phase == (j + 1) % length, f"model decided phase {best.phase}, signal at {(j + 1) % length}"
    return decided


@cocotb.test()
async def mcdd_nh10_phases(tb):
    """MCDD on NH10: one phase offset at 250 Hz (every phase at 0, 50 and 250 Hz with MGN_LONG=1)."""
    for residual in ((0.0, 50.0, 250.0) if LONG else (250.0,)):
        await nh_run(tb, 10, residual, range(10) if LONG else (8,), seed_offset=int(residual) + 1)

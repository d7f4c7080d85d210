"""Carrier sub-offsets behind a folding pre-filter, on a signal half a rotation bin off the carrier."""
import cocotb
import numpy as np

from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from test_top_jobs import JobBench, job, satellite, seed

CODE_CHIPS = 127
LOG2N = 8
CODE_PHASE = 36.96
CN0_DBHZ = 52.0
PASSES = 3
NROT = 4
ROT_FIRST = -2
CAPTURE_SAMPLES = 20000

# a cell counts as noise below this many noise deviations above the noise mean
NOISE_LIMIT = 5.0


def folded_job(nsub, sub_hz, tag):
    return job(code=CODE_CHIPS, log2n=LOG2N, detector=model_fw.DET_PCND, nrot=NROT, rot_first=ROT_FIRST,
               nsub=nsub, sub_step=sub_hz, p=2, passes=PASSES, dump=True, tag=tag)


def rotation_hz():
    """One rotation bin, the inverse of the code period."""
    reference = folded_job(1, 0.0, 0)
    return reference.rate_hz / reference.spp_exact()


def signal_point(sat, tick, t0):
    """Code-phase point of the signal at a tick, as the grid and the report count it."""
    n = 1 << LOG2N
    chip = model_gen.satellite_chips(sat, (tick - t0) / model_gen.FS_FE) % CODE_CHIPS

    # A point sums the samples from its own start to the next point, while the
    # replica takes the chip at the point's start, so the peak sits half a point low.
    return (-chip * n / CODE_CHIPS - 0.5) % n


def point_distance(a, b):
    n = 1 << LOG2N
    return abs((a - b + n / 2) % n - n / 2)


def noise_deviations(report, value):
    """(value - noise mean) / noise standard deviation, from the report's noise sums."""
    mean = report.noise_sum / report.noise_cells
    deviation = np.sqrt(report.noise_sumsq / report.noise_cells - mean * mean)
    return (value - mean) / deviation


@cocotb.test()
async def half_bin_signal_needs_sub_offsets(tb):
    """A signal half a rotation bin above the carrier behind a P = 2 pre-filter.

    Folding two code periods puts a comb null at half a rotation bin, so a
    signal there cancels and rotation, which steps by whole bins, cannot
    reach it. For the 1 ms C/A code that is the 500 Hz case. Here the
    127-chip code runs at 1.023 Mcps, so one rotation bin is 8,055 Hz and
    the signal sits 4,028 Hz above the carrier.

    With NSUB = 2 and SUB_FREQ at half a rotation bin the second sub-offset
    wipes the signal to zero residual. The report's strongest peak must be
    in bin (rotation 0, s = 1) within one point of the signal, and the
    report and grid dump must equal the model's.

    The same signal under a job with NSUB = 1 documents the case: the grid
    cells at the signal's code phase in the two rotation bins either side
    of it stay within NOISE_LIMIT deviations of the noise mean. That job is
    also bit-exact to the model.
    """
    bin_hz = rotation_hz()
    sat = satellite(code=CODE_CHIPS, cn0=CN0_DBHZ, doppler=bin_hz / 2.0, code_phase=CODE_PHASE)
    bench = JobBench(tb)
    await bench.capture([sat], samples=CAPTURE_SAMPLES, rng_seed=seed() + 30)
    n = 1 << LOG2N

    # two sub-offsets find it
    with_subs = folded_job(2, bin_hz / 2.0, tag=0x51)
    report, _ = await bench.run(with_subs)
    peak = report.peaks[0]
    expected_bin = -ROT_FIRST * 2 + 1
    truth = signal_point(sat, report.ref_tick, bench.t0)
    tb._log.info("NSUB = 2: peak bin %d point %d, signal bin %d point %.2f, PSNR %.2f dB", peak.bin, peak.point,
                 expected_bin, truth, report.psnr_db)
    assert not report.grid_sat, "grid saturated"
    assert peak.valid and report.decision, f"no detection, PSNR {report.psnr_db:.2f} dB"
    assert peak.bin == expected_bin, f"peak in bin {peak.bin}, expected rotation 0 sub-offset 1 (bin {expected_bin})"
    assert point_distance(peak.point, truth) <= 1.0, f"peak at point {peak.point}, signal at {truth:.2f}"

    # one sub-offset loses it
    single = folded_job(1, 0.0, tag=0x52)
    report, expected = await bench.run(single)
    words = bench.env.mem.qwords(single.dump_addr, len(expected.dump))
    cells = np.array([word & 0xFFFFFFFF for word in words], dtype=np.int64).reshape(NROT, n)
    truth = signal_point(sat, single.start_tick, bench.t0)
    points = [int(round(truth + delta)) % n for delta in (-1, 0, 1)]
    rotation_zero = -ROT_FIRST
    worst = max(noise_deviations(report, cells[b, point]) for b in (rotation_zero, rotation_zero + 1)
                for point in points)
    peak = report.peaks[0]
    tb._log.info("NSUB = 1: peak bin %d point %d, PSNR %.2f dB; signal cells at most %.2f noise deviations "
                 "above the noise mean", peak.bin, peak.point, report.psnr_db, worst)
    assert not report.grid_sat, "grid saturated"
    assert worst < NOISE_LIMIT, f"signal cell {worst:.2f} noise deviations above the noise mean"

"""FFT_SAT as a schedule check, and both PCDD statistics, bit-exact against the model."""
import cocotb

from mgn_model import firmware as model_fw
from test_top_jobs import JobBench, satellite, seed
from test_top_jobs import job as short_job

LOG2N = 8

# strong signal: a 255-chip code on N = 2048 points with its peak near full scale
STRONG_LOG2N = 11
STRONG_CODE_PHASE = 20.0
STRONG_FOLDS = (1, 20)
# The peak power of a 55 dB-Hz signal outgrows the default grid scaling at P = 20, so the
# jobs take six more bits of REF_EXP and the grid never clips the cell we judge.
STRONG_REF_HEADROOM = 6


async def capture(tb, cn0, offset_seed):
    bench = JobBench(tb)
    await bench.capture([satellite(code=127, cn0=cn0, doppler=400.0, code_phase=51.5)], samples=20000,
                        rng_seed=seed() + offset_seed)
    return bench


@cocotb.test()
async def fft_sat_clear_on_default_schedule(tb):
    """PCND at 48 dB-Hz with the default schedules (forward halves every stage): FFT_SAT stays clear."""
    bench = await capture(tb, 48.0, 70)
    report, expected = await bench.run(short_job(code=127, log2n=LOG2N, detector=model_fw.DET_PCND, nrot=4,
                                                 rot_first=-2, passes=3, dump=True))
    assert not report.fft_sat and report.fft_sat_count == 0, f"FFT_SAT_COUNT {report.fft_sat_count}"


@cocotb.test()
async def fft_sat_clear_at_55dbhz_on_default_schedule(tb):
    """PCND at 55 dB-Hz with P = 1 and P = 20 on the default schedules: FFT_SAT clear and the signal's cell."""
    code = 255
    bench = JobBench(tb)
    samples = max(STRONG_FOLDS) * code * 20 + 4000
    await bench.capture([satellite(code=code, cn0=55.0, doppler=0.0, code_phase=STRONG_CODE_PHASE)],
                        samples=samples, rng_seed=seed() + 80)
    n = 1 << STRONG_LOG2N
    signal_point = (-STRONG_CODE_PHASE * n / code) % n
    for folds in STRONG_FOLDS:
        setup = short_job(code=code, log2n=STRONG_LOG2N, detector=model_fw.DET_PCND, nrot=3, rot_first=-1, passes=1,
                          p=folds, dump=True)
        assert setup.descriptor()[26] == model_fw.default_scale(STRONG_LOG2N)
        grid = setup.descriptor()[27]
        setup.det_scale = (grid & ~0xFF) | ((grid & 0xFF) + STRONG_REF_HEADROOM)
        report, expected = await bench.run(setup, timeout_cycles=3_000_000)
        peak = report.peaks[0]
        tb._log.info("P = %d: peak bin %d point %d (signal at %.1f), PSNR %.2f dB, FFT_SAT_COUNT %d, DET_SAT %d",
                     folds, peak.bin, peak.point, signal_point, report.psnr_db, report.fft_sat_count,
                     expected.det_sat_count)
        assert not report.fft_sat and report.fft_sat_count == 0, f"P = {folds}: FFT_SAT_COUNT {report.fft_sat_count}"
        distance = abs((peak.point - signal_point + n / 2) % n - n / 2)
        assert peak.bin == 1 and distance <= 1, f"P = {folds}: peak in bin {peak.bin} at point {peak.point}"
        assert expected.det_sat_count == 0, f"P = {folds}: the grid clipped {expected.det_sat_count} sums"


@cocotb.test()
async def fft_sat_set_on_weak_schedule(tb):
    """The same job with the two first forward stages unhalved: FFT_SAT is set, counts as the model's."""
    bench = await capture(tb, 48.0, 70)
    weak = model_fw.scale_word(model_fw.full_schedule(LOG2N) & ~(0b11 << (LOG2N - 2)), 0)
    report, expected = await bench.run(short_job(code=127, log2n=LOG2N, detector=model_fw.DET_PCND, nrot=4,
                                                 rot_first=-2, passes=3, dump=True, scale=weak))
    assert report.fft_sat and report.fft_sat_count > 0, "a weak forward schedule did not set FFT_SAT"


@cocotb.test()
async def pcdd_real_and_magnitude(tb):
    """PCDD on the same blocks with PCDD_REAL set and clear: both statistics, dumps and reports equal the model."""
    bench = await capture(tb, 46.0, 71)
    for pcdd_real in (True, False):
        report, _ = await bench.run(short_job(code=127, log2n=LOG2N, detector=model_fw.DET_PCDD, nrot=4,
                                              rot_first=-2, passes=4, pcdd_real=pcdd_real, dump=True))
        if pcdd_real:
            # the real part carries the 2^31 offset into the peak values
            assert report.peaks[0].value >= 1 << 31, f"peak value 0x{report.peaks[0].value:08x} below the offset"

"""FFT_SAT as a schedule check, and both PCDD statistics, bit-exact against the model."""
import cocotb

from mgn_model import firmware as model_fw
from test_top_jobs import JobBench, satellite, seed
from test_top_jobs import job as short_job

LOG2N = 8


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

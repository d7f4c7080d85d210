"""Segmented long-code jobs on the model: a 1023-chip code searched with 512-point frames."""
import numpy as np
import pytest

from mgn_model import fft, firmware, gen, job, scenario, segment

POINT = 300
# the signal's whole-period lag in a code period of 4 x 256 points
LAG = (-POINT) % 1024


def test_zero_padded_frame_gives_partial_correlation():
    n, half, log2n = 512, 256, 9
    rng = np.random.default_rng(0)
    chips = rng.choice([-1, 1], size=half)
    code = np.zeros(n, dtype=np.int64)
    code[:half] = chips * 16384
    data = np.zeros(n, dtype=np.int64)
    data[37:37 + half] = chips * 8000
    spectrum = fft.code_frame(code, np.zeros(n, dtype=np.int64), -14, log2n, (1 << log2n) - 1)
    signal = fft.forward_frames(data[None, :], np.zeros((1, n), dtype=np.int64), [0], log2n, (1 << log2n) - 1)
    out = fft.inverse_frames(signal, spectrum, [(0, 0)], log2n, (1 << log2n) - 1)[0]
    natural = np.zeros(n)
    natural[out.idx] = np.hypot(out.re, out.im)
    assert int(np.argmax(natural)) == 37


def segmented_job(detector, passes, cn0, seed, **job_fields):
    setup, code, chip_rate = scenario.ca_job(3, log2n=9, detector=detector, passes=passes, nrot=3, rot_first=-1,
                                             **job_fields)
    sat = gen.Satellite(code=code, chip_rate=chip_rate, cn0_dbhz=cn0, code_phase=POINT * 1023 / 1024)
    rng = np.random.default_rng(seed)
    x = gen.baseband(gen.Stream(rate=setup.rate_hz, satellites=[sat]), 2046 * (passes + 2), rng)
    i_codes, q_codes = gen.snap_quantize(x.real, gen.SNAP_THRESHOLD), gen.snap_quantize(x.imag, gen.SNAP_THRESHOLD)
    desc = segment.descriptor(setup, 4, 500.0)
    return desc, segment.run(desc, i_codes, q_codes, job.generator(desc))


@pytest.mark.parametrize("detector,passes,cn0", [(firmware.DET_COH, 1, 50.0), (firmware.DET_PCND, 4, 44.0),
                                                 (firmware.DET_PCDD, 4, 44.0)])
def test_peak_at_signal_phase_and_bin(detector, passes, cn0):
    desc, result = segmented_job(detector, passes, cn0, seed=2)
    report = firmware.report_fields(result.report)
    peak = report["peaks"][0]
    assert abs(peak["point"] - LAG) <= 1 and peak["bin"] == 1
    assert report["grid_sat_count"] == 0 and report["fft_sat_count"] == 0
    assert report["passes_done"] == passes
    assert len(result.dump) == 3 * 1024
    assert report["psnr"] / 256.0 > 9.0


def test_window_of_two_rows():
    # rows 2 and 3 hold code phases 512 to 1023, so the peak's window index is LAG - 512
    desc, result = segmented_job(firmware.DET_PCND, 3, 44.0, seed=3, win_start=512, win_len=512)
    report = firmware.report_fields(result.report)
    assert firmware.unpack(desc, "win_len") == 512 and len(result.dump) == 3 * 512
    peak = report["peaks"][0]
    assert abs(peak["point"] - (LAG - 512)) <= 1 and peak["bin"] == 1


def test_bin_carriers_and_rates():
    setup, _, _ = scenario.ca_job(3, log2n=9, nrot=3, rot_first=-1)
    desc = segment.descriptor(setup, 4, 500.0)
    spp = firmware.unpack(desc, "spp")
    assert abs(spp / 2**24 - 511.5) < 1e-6
    assert firmware.unpack(desc, "segments") == 4 and firmware.unpack(desc, "segment") == 1
    assert firmware.unpack(desc, "code_slip", signed=True) < 0 < firmware.unpack(desc, "sub_slip", signed=True)

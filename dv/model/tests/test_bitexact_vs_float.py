"""Bit-accurate job against the floating-point layer on easy cases."""
import numpy as np
import pytest

from mgn_model import firmware, job, scenario

# forward frames halve at every stage, inverse frames at every other one
SCALE_2048 = firmware.scale_word(0x7FF, 0x0AA)


def compare(detector, float_name, seed, cn0=45.0, passes=1, det_scale=None, doppler=0.0, rotation=None):
    fields = dict(detector=detector, nrot=3, rot_first=-1, passes=passes, scale=SCALE_2048, dump=True,
                  det_scale=det_scale)
    setup, code, chip_rate = scenario.aligned_test255(**fields)
    if rotation is not None:
        setup.carrier = 0.0
    rng = np.random.default_rng(seed)
    stream, point = scenario.signal(setup, code, chip_rate, rng, cn0, doppler=doppler)
    result, (i_codes, q_codes, _) = scenario.float_psnr(setup, stream, rng, (float_name,))
    ratio, cell = result[float_name]
    run = job.run(setup.descriptor(), i_codes, q_codes)
    report = firmware.report_fields(run.report)
    return report, ratio, cell, point, run


@pytest.mark.parametrize("seed", (1, 2, 3))
def test_coherent_single_pass(seed):
    report, ratio, cell, point, run = compare(firmware.DET_COH, "coherent", seed)
    peak = report["peaks"][0]
    assert (peak["plane"], peak["bin"], peak["point"]) == tuple(int(v) for v in cell)
    assert peak["point"] == point and peak["bin"] == 1
    assert abs(report["psnr"] / 256.0 - scenario.db(ratio)) < 0.5
    assert len(run.dump) == 3 * 2048
    assert run.det_sat_count == 0


def test_coherent_rotation_bin():
    setup, _, _ = scenario.aligned_test255(nrot=3, rot_first=-1)
    bin_hz = scenario.FS_2M / setup.n
    report, ratio, cell, point, _ = compare(firmware.DET_COH, "coherent", 4, doppler=bin_hz, rotation=True)
    assert report["peaks"][0]["bin"] == 2 and report["peaks"][0]["point"] == point
    assert abs(report["psnr"] / 256.0 - scenario.db(ratio)) < 0.5


@pytest.mark.parametrize("detector,name", ((firmware.DET_PCND, "pcnd"), (firmware.DET_PCDD, "pcdd")))
def test_noncoherent_four_passes(detector, name):
    """Both noncoherent detectors with the DET_SCALE firmware picks by default."""
    report, ratio, cell, point, run = compare(detector, name, 5, cn0=42.0, passes=4)
    assert report["peaks"][0]["point"] == point
    assert abs(report["psnr"] / 256.0 - scenario.db(ratio)) < 0.5
    assert run.det_sat_count == 0

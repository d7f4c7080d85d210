"""Floating-point layer against theory on 2-bit samples.

PSNR is (peak - noise mean) / noise std over the grid, averaged as a ratio over
seeded trials. The theory includes the 2-bit quantization loss (about 0.55 dB).
"""
import numpy as np
import pytest

from mgn_model import firmware, scenario

TOLERANCE_DB = 0.5


def mean_ratio(job, code, chip_rate, cn0, trials, detectors, doppler=0.0, seed=0, at_signal=False):
    totals = {name: [] for name in detectors}
    for trial in range(trials):
        rng = np.random.default_rng(seed + trial)
        stream, point = scenario.signal(job, code, chip_rate, rng, cn0, doppler=doppler)
        cell = (0, 0, point) if at_signal else None
        result, _ = scenario.float_psnr(job, stream, rng, detectors, cell)
        for name in detectors:
            totals[name].append(result[name][0])
    return {name: float(np.mean(values)) for name, values in totals.items()}


@pytest.mark.parametrize("periods", (1, 2))
def test_coherent_psnr_against_cn0_and_time(periods):
    job, code, chip_rate = scenario.aligned_test255(p=periods)
    block_time = job.n / scenario.FS_2M * periods
    for cn0 in (42.0, 46.0):
        measured = mean_ratio(job, code, chip_rate, cn0, 40, ("coherent",), seed=int(cn0))["coherent"]
        expected = scenario.coherent_snr(cn0, block_time)
        assert abs(scenario.db(measured) - scenario.db(expected)) < TOLERANCE_DB, (cn0, periods)


@pytest.mark.parametrize("offset_hz", (0.0, 200.0, 400.0, 600.0))
def test_sinc_squared_loss(offset_hz):
    job, code, chip_rate = scenario.aligned_test255()
    block_time = job.n / scenario.FS_2M
    measured = mean_ratio(job, code, chip_rate, 47.0, 40, ("coherent",), doppler=offset_hz, seed=100, at_signal=True)
    measured = measured["coherent"]
    expected = scenario.coherent_snr(47.0, block_time) * np.sinc(offset_hz * block_time) ** 2
    assert abs(scenario.db(measured) - scenario.db(expected)) < TOLERANCE_DB


def test_first_null_at_one_over_t():
    job, code, chip_rate = scenario.aligned_test255()
    block_time = job.n / scenario.FS_2M
    at_null = mean_ratio(job, code, chip_rate, 47.0, 20, ("coherent",), doppler=1.0 / block_time, seed=200, at_signal=True)
    centre = scenario.coherent_snr(47.0, block_time)
    assert at_null["coherent"] < centre / 10.0


def noncoherent_runs(passes, trials, cn0):
    job, code, chip_rate = scenario.aligned_test255(passes=passes, detector=firmware.DET_PCND)
    ratios = mean_ratio(job, code, chip_rate, cn0, trials, ("pcnd", "pcdd", "pcdd_real"), seed=300)
    single = scenario.coherent_snr(cn0, job.n / scenario.FS_2M)
    return ratios, single


def test_pcnd_and_real_pcdd_loss_factors():
    passes = 50
    ratios, single = noncoherent_runs(passes, 16, 32.0)

    # exact moments for complex Gaussian noise: the reference document's Section 3.6
    # carries the same square-root laws
    assert abs(scenario.db(ratios["pcnd"]) - scenario.db(np.sqrt(passes) * single)) < TOLERANCE_DB
    assert abs(scenario.db(ratios["pcdd_real"]) - scenario.db(np.sqrt(2 * (passes - 1)) * single)) < TOLERANCE_DB

    # PCND to PCDD gain, reference document Section 3.6.4 (sqrt(2Nr) against sqrt(Nr))
    gain = scenario.db(ratios["pcdd_real"]) - scenario.db(ratios["pcnd"])
    assert abs(gain - scenario.db(np.sqrt(2.0 * (passes - 1) / passes))) < TOLERANCE_DB


def test_pcdd_magnitude_against_rayleigh_floor():
    """PCDD as the grid computes it, |sum|, against the moments of its own noise floor.

    Noise alone gives a Rayleigh |sum| (mean s sqrt(pi/2), std s sqrt(2 - pi/2), with s the
    std of one component), so the magnitude reads higher than the real part and its gain
    over PCND is not the reference document's. The magnitude figure is reported beside
    the document's statistic by the statistical runs.
    """
    passes = 50
    ratios, single = noncoherent_runs(passes, 16, 32.0)
    real = np.sqrt(2.0 * (passes - 1)) * single
    expected = (real - np.sqrt(np.pi / 2.0)) / np.sqrt(2.0 - np.pi / 2.0)
    assert abs(scenario.db(ratios["pcdd"]) - scenario.db(expected)) < TOLERANCE_DB

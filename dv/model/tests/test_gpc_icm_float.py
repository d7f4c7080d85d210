"""Floating-point confirmation and interference layers against the reference document."""
import numpy as np
import pytest

from mgn_model import codes, firmware, floatmodel, gen, gpc, icm, scenario


def aligned_outputs(passes, cn0, residual, seed, cells_away=(100,)):
    job, code, chip_rate = scenario.aligned_test255(passes=passes, detector=firmware.DET_PCND)
    rng = np.random.default_rng(seed)
    stream, point = scenario.signal(job, code, chip_rate, rng, cn0, doppler=residual)
    desc = job.descriptor()
    _, _, samples = floatmodel.snapshot_samples(stream, desc, rng)
    cells = [(0, 0, point)] + [(0, 0, (point + away) % job.n) for away in cells_away]
    return gpc.cell_outputs(desc, samples, cells), job.n / scenario.FS_2M


@pytest.mark.parametrize("residual", (0.0, 140.0, -310.0, 470.0))
def test_fine_frequency_within_resolution(residual):
    y, block = aligned_outputs(40, 42.0, residual, seed=int(abs(residual)))
    stat, k = gpc.gpcdd(y, 16)
    resolution = 1.0 / (16 * block)
    assert stat[0] > 20 * stat[1]
    error = (gpc.fine_frequency(k[0], block) - residual + 0.5 / block) % (1.0 / block) - 0.5 / block
    assert abs(error) <= resolution / 2 + 1.0


def test_frequency_wraps_past_half_the_block_rate():
    y, block = aligned_outputs(40, 44.0, 700.0, seed=7)
    _, k = gpc.gpcdd(y, 16)
    assert abs(gpc.fine_frequency(k[0], block) - (700.0 - 1.0 / block)) <= 1.0 / (32 * block) + 1.0


def test_branch_fft_bin_zero_is_the_plain_sum():
    rng = np.random.default_rng(1)
    y = rng.standard_normal((30, 3)) + 1j * rng.standard_normal((30, 3))
    sums = gpc.lag_sums(y, 10)
    assert np.allclose(gpc.branch_spectrum(sums)[0], sums.sum(axis=0))
    assert np.allclose(sums[0], np.sum(y[1:] * np.conj(y[:-1]), axis=0))


def test_gpcdd_gain_over_pcnd_follows_the_loss_factors():
    """Document statistic, real part of F(0) at the signal, against PCND, linear averages."""
    passes, branches, trials = 100, 10, 60
    pcnd, gpcdd_real = [], []
    for trial in range(trials):
        y, _ = aligned_outputs(passes, 30.0, 0.0, seed=500 + trial, cells_away=range(40, 1800, 7))
        power = np.sum(np.abs(y) ** 2, axis=0)
        real = gpc.lag_sums(y, branches).sum(axis=0).real
        pcnd.append((power[0] - power[1:].mean()) / power[1:].std())
        gpcdd_real.append((real[0] - real[1:].mean()) / real[1:].std())
    measured = scenario.db(np.mean(gpcdd_real)) - scenario.db(np.mean(pcnd))
    expected = scenario.db(np.sqrt(2 * passes) / gpc.loss_factor(branches, passes))
    assert abs(measured - expected) < 0.5, (measured, expected)


@pytest.mark.parametrize("length,bits", ((10, codes.NH10), (20, codes.NH20)))
@pytest.mark.parametrize("residual", (0.0, 50.0, 250.0))
def test_nh_phase_at_every_offset(length, bits, residual):
    rng = np.random.default_rng(length + int(residual))
    r = np.arange(3 * gpc.NH_HISTORY)
    for phase in range(length):
        y = gpc.overlay_signs(bits)[(r + phase) % length] * np.exp(2j * np.pi * residual * r * 1e-3)
        y = y + 0.3 * (rng.standard_normal(len(r)) + 1j * rng.standard_normal(len(r)))
        best, margin = gpc.nh_decide(gpc.nh_scores(gpc.nh_lag_sums(y, length), bits))
        assert best[0] == phase and margin[0] > 0


def test_plain_lag_sums_lose_the_nh_phase():
    """Summed over residues the lag products no longer depend on the phase."""
    r = np.arange(60)
    first = gpc.lag_sums(gpc.overlay_signs(codes.NH20)[r % 20], 19)
    second = gpc.lag_sums(gpc.overlay_signs(codes.NH20)[(r + 7) % 20], 19)
    assert np.allclose(np.abs(first[:, None]).sum(), np.abs(second[:, None]).sum(), rtol=0.2)


def test_tones_found_at_their_frequencies():
    rate = gen.RATE_HZ[firmware.RATE_2M]
    rng = np.random.default_rng(3)
    sat = gen.Satellite(code=codes.ca(3), cn0_dbhz=45.0, doppler=1000.0)
    tones = [gen.Tone(150e3, 5.0), gen.Tone(-420e3, 0.0), gen.Tone(3e3, -5.0)]
    stream = gen.Stream(rate=rate, satellites=[sat], tones=tones)
    i_codes, q_codes, _ = gen.snapshot(stream, 20460, rng)
    spectrum = icm.tone_spectrum(icm.lag_products(gen.snap_complex(i_codes, q_codes)))
    found = icm.find_tones(spectrum, 10 * np.median(np.abs(spectrum)))
    assert len(found) == 3
    resolution = rate / icm.SPECTRUM_POINTS
    for (k, _), tone in zip(found, tones):
        assert abs(icm.bin_frequency(k, rate) - tone.freq) <= resolution / 2 + 1.0


def test_no_tone_in_noise_and_signal():
    rate = gen.RATE_HZ[firmware.RATE_2M]
    rng = np.random.default_rng(4)
    stream = gen.Stream(rate=rate, satellites=[gen.Satellite(code=codes.ca(5), cn0_dbhz=50.0)])
    i_codes, q_codes, _ = gen.snapshot(stream, 20460, rng)
    spectrum = icm.tone_spectrum(icm.lag_products(gen.snap_complex(i_codes, q_codes)))
    assert icm.find_tones(spectrum, 10 * np.median(np.abs(spectrum))) == []

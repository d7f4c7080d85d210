"""Bit-accurate interference monitor: lag sums, normalization, spectrum, peaks, tone table, excision."""
import numpy as np
import pytest

from mgn_model import firmware, gen, icm, scenario


def tone_samples(count, tones, noise=20.0, seed=0):
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    x = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    for freq, amplitude in tones:
        x = x + amplitude * np.exp(2j * np.pi * freq * n)
    return np.clip(np.round(x.real), -128, 127).astype(np.int64), np.clip(np.round(x.imag), -128, 127).astype(np.int64)


def test_twiddle_table_rounds_half_away():
    assert icm.TWIDDLE_C[0] == 32767 and icm.TWIDDLE_S[0] == 0
    assert icm.TWIDDLE_C[256] == 0 and icm.TWIDDLE_S[256] == 32767
    assert icm.TWIDDLE_C[128] == round(32767 * np.sqrt(0.5))


def test_sweep_length():
    assert icm.sweep_length(13) == 526336
    assert icm.sweep_length(9) == icm.sweep_length(10) == 1024 + 64 * 1040
    assert icm.sweep_length(15) == icm.sweep_length(13)


def test_lag_sums_exact_per_group():
    x_re, x_im = tone_samples(icm.sweep_length(10), [(0.1, 40.0)], seed=1)
    omega_re, omega_im = icm.lag_sums(x_re, x_im, 10)
    x = x_re + 1j * x_im
    for m in (1, 17, 500, 1022):
        g = m // 16
        first = 1024 + g * 1040 + 16
        n = np.arange(first, first + 1024)
        value = np.sum(x[n] * np.conj(x[n - m]))
        assert omega_re[m] == int(round(value.real)) and omega_im[m] == int(round(value.imag))


def test_normalization_fits_16_bits():
    omega_re = np.zeros(1024, dtype=np.int64)
    omega_im = np.zeros(1024, dtype=np.int64)
    omega_re[5], omega_im[700], omega_re[0] = 70000, -70001, 1 << 30
    z_re, z_im, shift = icm.normalize(omega_re, omega_im)
    assert shift == 2
    assert z_re[5] == 70000 >> 2 and z_im[700] == -70001 >> 2 and z_re[0] == 0


def test_spectrum_against_numpy():
    rng = np.random.default_rng(3)
    z_re = np.zeros(1024, dtype=np.int64)
    z_im = np.zeros(1024, dtype=np.int64)
    z_re[1:1023] = rng.integers(-30000, 30000, 1022)
    z_im[1:1023] = rng.integers(-30000, 30000, 1022)
    y_re, y_im = icm.spectrum(z_re, z_im)
    reference = np.fft.fft(z_re + 1j * z_im) / 1024
    assert np.max(np.abs(y_re - reference.real)) < 12 and np.max(np.abs(y_im - reference.imag)) < 12


@pytest.mark.parametrize("freq", (0.0732, -0.2051, 0.4))
def test_tone_peak_at_its_bin(freq):
    x_re, x_im = tone_samples(icm.sweep_length(10), [(freq, 40.0)], seed=2)
    result = icm.sweep(x_re, x_im, 10)
    assert result.peaks and result.peaks[0][0] == round(1024 * freq) % 1024


def test_four_strongest_peaks_sorted():
    tones = [(0.05, 30.0), (0.15, 45.0), (-0.1, 20.0), (0.3, 35.0), (-0.3, 10.0)]
    x_re, x_im = tone_samples(icm.sweep_length(10), tones, noise=5.0, seed=4)
    result = icm.sweep(x_re, x_im, 10, threshold=1 << 20)
    bins = [b for b, _ in result.peaks]
    assert bins == [round(1024 * f) % 1024 for f in (0.15, 0.3, 0.05, -0.1)]
    powers = [p for _, p in result.peaks]
    assert powers == sorted(powers, reverse=True)


def test_noise_alone_stays_below_default_threshold():
    x_re, x_im = tone_samples(icm.sweep_length(10), [], noise=30.0, seed=5)
    assert icm.sweep(x_re, x_im, 10).peaks == []


def test_table_match_fill_age_and_replace():
    table = icm.ToneTable(match=1, age_max=2)
    new, lost, seeded = table.update([(75, 1000)])
    assert new and not lost and seeded == [0]
    new, lost, seeded = table.update([(76, 900), (300, 500)])
    assert table.entries[0].bin == 76 and table.entries[0].age == 0 and seeded == [1]
    for sweep_index in range(2):
        new, lost, _ = table.update([(300, 500)])
        assert table.entries[0].valid and not lost
    new, lost, _ = table.update([(300, 500)])
    assert not table.entries[0].valid and lost
    table.update([(10, 10), (20, 20), (30, 30)])
    assert all(entry.valid for entry in table.entries)
    new, lost, seeded = table.update([(600, 15)])
    assert new and lost and seeded == [0] and table.entries[0].bin == 600
    new, lost, seeded = table.update([(900, 5)])
    assert not new and seeded == []


def test_frequency_word_of_a_bin():
    assert icm.bin_freq(75) == 75 << 22
    assert icm.bin_freq(1000) == (1000 << 22) & 0xFFFFFFFF


def test_excision_example():
    """Bin 75 at 2.046 Msps, job carrier -3.2 kHz, 2046-sample periods, HALF 1.5 bins: bins 152 to 154."""
    job = firmware.Job(code_length=1023, rate=firmware.RATE_2M, log2n=11, carrier=-3200.0, passes=4)
    words = job.descriptor()
    words[0] |= 1 << 9
    ranges, report = icm.excision_ranges(words, [(True, icm.bin_freq(75)), (False, 0), (False, 0), (False, 0)])
    assert ranges[0] == (152, 3)
    assert report[0] & 0x1FFF == 152 and report[0] >> 16 & 0x1FFF == 154 and report[0] >> 31 & 1
    assert report[0] >> 32 == 75 << 22
    assert ranges[1:] == [None, None, None] and report[1] == 0


def test_excision_off_reports_zero():
    job = firmware.Job(code_length=1023, rate=firmware.RATE_2M, log2n=11)
    ranges, report = icm.excision_ranges(job.descriptor(), [(True, icm.bin_freq(75))] * 4)
    assert report == [0, 0, 0, 0] and ranges == [None] * 4


def test_excision_widened_by_rate_and_sub_offsets():
    job = firmware.Job(code_length=1023, rate=firmware.RATE_2M, log2n=11, carrier_rate=-2000.0, passes=400,
                       nsub=2, sub_step=500.0)
    words = job.descriptor()
    words[0] |= 1 << 9
    ranges, _ = icm.excision_ranges(words, [(True, icm.bin_freq(75))], widest=64)
    narrow, _ = icm.excision_ranges(words[:11] + [0] + words[12:13] + [0] + words[14:], [(True, icm.bin_freq(75))])
    assert ranges[0][1] > narrow[0][1]


def test_excision_restores_the_peak_on_a_spectral_line():
    """Strong tone on a C/A line: excision brings the peak back to the signal's cell."""
    setup, code, chip_rate = scenario.ca_job(3, passes=4, detector=firmware.DET_PCND, nrot=3, rot_first=-1)
    rng = np.random.default_rng(6)
    stream, point = scenario.signal(setup, code, chip_rate, rng, 44.0)
    stream.tones = [gen.Tone(150e3, 10.0)]
    desc = setup.descriptor()
    desc[0] |= 1 << 9
    from mgn_model import floatmodel, job

    i_codes, q_codes, _ = floatmodel.snapshot_samples(stream, desc, rng)
    freq = firmware.freq_word(150e3, setup.rate_hz)
    result = icm.excised_job(desc, i_codes, q_codes, [(True, freq)] + [(False, 0)] * 3)
    plain = job.run(desc, i_codes, q_codes)
    top = firmware.report_fields(result.report)["peaks"][0]
    assert result.excision[0] is not None
    assert top["bin"] == 1 and min((top["point"] - point) % setup.n, (point - top["point"]) % setup.n) <= 2
    assert firmware.report_fields(plain.report)["peaks"][0]["bin"] != 1
    assert firmware.report_fields(result.report)["psnr"] > firmware.report_fields(plain.report)["psnr"]

"""Bit-accurate confirmation: lag sums, DFT combining, ambiguity flags, NH phase, report words."""
import numpy as np
import pytest

from mgn_model import codes, det, firmware, floatmodel, gpc, pk, scenario


def unit_for(detector, cands, branches=16, overlay=(), lag_shift=0, nsub=1, bins=3):
    bits = sum(int(b) << i for i, b in enumerate(overlay))
    cfg = gpc.GpcConfig(detector=detector, branches=branches, cand_n=len(cands), cand_src=0, lag_shift=lag_shift,
                        prev_exp=0, nsub=nsub, bins=bins, n=256, win_start=0, window=256,
                        overlay_len=len(overlay), overlay=bits)
    return gpc.Confirmation(cfg, list(cands))


def feed(unit, outputs):
    """outputs: (passes, cands) complex, rounded to integers."""
    for p, row in enumerate(outputs):
        cands = np.arange(len(row))
        unit.outputs(cands, np.round(row.real).astype(np.int64), np.round(row.imag).astype(np.int64), p)


def test_twiddle_table():
    assert list(gpc.TWIDDLE_C[:9]) == [16384, 16069, 15137, 13623, 11585, 9102, 6270, 3196, 0]
    assert list(gpc.TWIDDLE_S[:9]) == [0, 3196, 6270, 9102, 11585, 13623, 15137, 16069, 16384]
    n = np.arange(1, 16)
    assert np.array_equal(gpc.TWIDDLE_C[16 - n], -gpc.TWIDDLE_C[n])
    assert np.array_equal(gpc.TWIDDLE_S[32 - n], -gpc.TWIDDLE_S[n])


@pytest.mark.parametrize("k", range(16))
def test_tone_across_passes_lands_in_its_bin(k):
    """y(p) turning by k/16 of a cycle per pass peaks at K = k, kf > 0 for a signal above the carrier."""
    p = np.arange(40)
    y = 3000.0 * np.exp(2j * np.pi * k * p / 16.0)
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 5)])
    feed(unit, y[:, None])
    (result,) = unit.finish()
    assert result.data and result.k == k
    assert gpc.signed_bin(result.k) * 62.5 == pytest.approx(gpc.fine_frequency(k, 1e-3))


def test_lag_sums_exact_with_rounding_and_start():
    rng = np.random.default_rng(2)
    y = np.round(rng.normal(0, 4000, (12, 2)) + 1j * rng.normal(0, 4000, (12, 2)))
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 5), (0, 1, 9)], branches=5, lag_shift=3)
    feed(unit, y)
    for m in range(1, 6):
        z = y[m:] * np.conj(y[:-m])
        expected_re = np.sum(np.floor((z.real + 4) / 8), axis=0)
        expected_im = np.sum(np.floor((z.imag + 4) / 8), axis=0)
        assert np.array_equal(unit.sum_re[:, m - 1], expected_re)
        assert np.array_equal(unit.sum_im[:, m - 1], expected_im)


def test_lag_sum_saturates_and_flags():
    y = np.full((40, 1), 32767 + 32767j)
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 5)], branches=2)
    feed(unit, y)
    assert unit.lag_sat
    assert unit.sum_re[0, 0] == (1 << 31) - 1


def test_stat_against_float_dft():
    rng = np.random.default_rng(4)
    y = np.round(rng.normal(0, 2000, (30, 3)) + 1j * rng.normal(0, 2000, (30, 3)))
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 1), (0, 1, 2), (0, 1, 3)], branches=10)
    feed(unit, y)
    results = unit.finish()
    spectrum = gpc.branch_spectrum(gpc.lag_sums(y, 10)) * 16384 / 2**18
    for i, result in enumerate(results):
        power = np.abs(spectrum[:, i]) ** 2
        assert result.k == int(np.argmax(power))
        assert result.stat == pytest.approx(power.max(), rel=1e-3)


def test_ambiguity_flags_and_repeated_cells():
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 7), (0, 1, 7), (0, 0, 7), (0, 2, 9)], nsub=1, bins=3)
    unit.outputs(np.array([0, 2, 3]), np.array([5, 5, 5]), np.array([0, 0, 0]), 0)
    unit.writebacks(np.array([100, 50]), np.array([7, 8]), 1, 0)
    unit.writebacks(np.array([120]), np.array([7]), 0, 0)
    unit.writebacks(np.array([90]), np.array([7]), 2, 0)
    results = unit.finish()
    assert results[0].centre == 100 and results[0].lower == 120 and results[0].upper == 90
    assert results[0].amb_lo and not results[0].amb_hi
    assert not results[1].data
    # candidate 2 sits in bin 0, so its lower neighbour is outside the grid
    assert results[2].upper == 100 and not results[2].lower_seen and not results[2].amb_lo
    assert 1 not in unit.tap_index.values()


@pytest.mark.parametrize("length,bits", ((10, codes.NH10), (20, codes.NH20)))
@pytest.mark.parametrize("residual", (0.0, 50.0, 250.0))
def test_nh_phase_every_offset(length, bits, residual):
    rng = np.random.default_rng(length * 7 + int(residual))
    p = np.arange(3 * length)
    signs = 1 - 2 * np.array(bits)
    for phase in range(length):
        y = 3000.0 * signs[(p + phase) % length] * np.exp(2j * np.pi * residual * p * 1e-3)
        y = y + rng.normal(0, 600, len(p)) + 1j * rng.normal(0, 600, len(p))
        unit = unit_for(firmware.DET_MCDD, [(0, 0, 3)], overlay=bits, lag_shift=4)
        feed(unit, y[:, None])
        (result,) = unit.finish()
        assert result.phase == phase and result.margin > 0


def test_report_words_best_candidate():
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 7), (1, 2, 9)])
    p = np.arange(20)
    y = np.stack([1000.0 * np.exp(2j * np.pi * 3 * p / 16), 3000.0 * np.exp(-2j * np.pi * 2 * p / 16)], axis=1)
    feed(unit, y)
    unit.writebacks(np.array([77]), np.array([9]), 2, 1)
    unit.finish()
    w28, w29, w30, w31 = unit.report_words()
    assert w28 == unit.results[1].stat
    assert w29 & 0x1FFF == 9 and w29 >> 16 & 0x7F == 2 and w29 >> 24 & 0x7F == 1
    assert w29 >> 32 & 0x3F == 1 and w29 >> 40 & 0x1F == 14 and w29 >> 56 & 1
    assert w29 >> 61 == firmware.DET_GPCDD
    assert w31 == 77 | 2 << 32


def test_candidates_keep_seven_bit_planes():
    """Table words and previous peaks of any code plane latch whole; a plane the job lacks gets no data."""
    peaks = [pk.Peak(900, 40, 1, 37), pk.Peak(800, 12, 0, 5), pk.Peak(700, 3, 1, 74)]
    table = [gpc.cand_word(74, 5, 8000), gpc.cand_word(33, 127, 1)]
    assert table[0] >> 24 == 74 and table[1] >> 24 == 33
    for source, expected in ((0, [(74, 5, 8000), (33, 127, 1)]), (1, [(37, 1, 40), (5, 0, 12)])):
        cfg = unit_for(firmware.DET_GPCDD, [None, None]).cfg
        cfg.cand_src = source
        assert gpc.latch_candidates(cfg, table, peaks) == expected

    unit = unit_for(firmware.DET_GPCDD, [(37, 1, 40), (5, 0, 12)])
    unit.frame(np.full(256, 500), np.zeros(256), np.arange(256), 0, 0, 5, 0, 0)
    unit.finish()
    assert not unit.results[0].data and unit.results[1].data and unit.tapped == 1


def test_no_data_gives_zero_words():
    unit = unit_for(firmware.DET_GPCDD, [(0, 1, 7)])
    unit.finish()
    assert unit.report_words() == [0, 0, 0, 0]


def test_job_fine_frequency_matches_float_layer():
    job, code, chip_rate = scenario.aligned_test255(passes=24, detector=firmware.DET_GPCDD, nrot=3, rot_first=-1)
    rng = np.random.default_rng(5)
    stream, point = scenario.signal(job, code, chip_rate, rng, 40.0, doppler=-330.0)
    cells = [(0, 1, point), (0, 1, (point + 50) % job.n)]
    desc = gpc.descriptor(job, branches=16, cand_n=len(cells))
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    result = gpc.run(desc, i_codes, q_codes, lag_shift=4, table=[gpc.cand_word(*c) for c in cells])
    _, k = gpc.gpcdd(gpc.cell_outputs(desc, samples, cells), 16)
    unit = result.confirmation
    assert unit.results[0].k == k[0] == 11
    assert unit.best() == 0
    assert result.report[29] >> 61 == firmware.DET_GPCDD
    assert det.DetConfig.from_descriptor(desc).mode == det.MODE_PCND


def test_push_checks_of_confirmation_jobs():
    job = scenario.aligned_test255(passes=4, detector=firmware.DET_GPCDD)[0]
    good = gpc.descriptor(job, branches=16, cand_n=64)
    assert firmware.refusal(good) == 0
    assert firmware.refusal(gpc.with_fields(good, gpc_m=1)) == firmware.REFUSE_BRANCHES
    assert firmware.refusal(gpc.with_fields(good, gpc_m=17)) == firmware.REFUSE_BRANCHES
    assert firmware.refusal(gpc.with_fields(good, cand_n=0)) == firmware.REFUSE_CANDS
    nh = scenario.aligned_test255(passes=40, detector=firmware.DET_MCDD)[0]
    nh.generator = dict(nh.generator, ovl_len=20, overlay=0x5A5A5)
    words = gpc.descriptor(nh, cand_n=4)
    assert firmware.refusal(words) == 0
    assert firmware.refusal(gpc.with_fields(words, cand_n=5)) == firmware.REFUSE_CANDS
    nh.generator = dict(nh.generator, ovl_len=16)
    assert firmware.refusal(gpc.descriptor(nh, cand_n=4)) == firmware.REFUSE_OVERLAY

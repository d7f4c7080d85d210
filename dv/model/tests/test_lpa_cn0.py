"""Loop-assist C/N0 in dB-Hz: tables, formula against floating point, edge cases and the CLOCK thresholds."""
import decimal
import math

import numpy as np
import pytest

from mgn_model import lpa, trkloop

# six mantissa bits with a mid-interval table give at most log2(1 + 1/128) per logarithm, two logarithms
# per estimate, plus half an LSB each for R and the dump-length offset
LOG2_ERROR = math.log2(1 + 1 / 128) + 0.5 / 4096
DB_ERROR = 2 * LOG2_ERROR * 10 * math.log10(2) + 1 / 256


def round_half_away(value):
    return int((abs(value) + decimal.Decimal("0.5")).to_integral_value(decimal.ROUND_FLOOR)) * (1 if value >= 0 else -1)


def exact(value):
    return decimal.Context(prec=40).create_decimal(value)


def float_cn0(num, den, ms):
    """The same estimate in floating point, in dB-Hz."""
    return 10 * math.log10(num / den) + 10 * math.log10(1000 / ms)


def window_dump(p_i, p_q, ms=1):
    return trkloop.BusDump(ch=0, gen=1, ms=ms, flags=0, e_i=2000, e_q=0, p_i=p_i, p_q=p_q, l_i=2000, l_q=0,
                           carr_freq=0, code_freq=0, epoch=1)


def test_log2_table_from_its_definition():
    with decimal.localcontext(decimal.Context(prec=40)):
        expected = [round_half_away(4096 * (exact(128 * m + 8192 + 64) / 8192).ln() / exact(2).ln()) for m in range(64)]
    assert list(lpa.LOG2_FRAC) == expected


def test_dump_length_table_from_its_definition():
    with decimal.localcontext(decimal.Context(prec=40)):
        expected = [round_half_away(2560 * (exact(1000) / t).log10()) for t in range(1, 21)]
    assert list(lpa.CN_T) == expected
    assert lpa.dump_offset(1) == 7680 and lpa.dump_offset(20) == 4349


def test_log2_of_integers():
    assert lpa.log2_q12(1) == lpa.LOG2_FRAC[0]
    assert lpa.log2_q12(64) == 6 * 4096 + lpa.LOG2_FRAC[0]
    assert lpa.log2_q12(127) == 6 * 4096 + lpa.LOG2_FRAC[63]
    # below 64 the bits after the leading one are padded with zeros
    assert lpa.log2_q12(3) == 4096 + lpa.LOG2_FRAC[32]
    assert lpa.log2_q12(0b1011_0111_1111) == 11 * 4096 + lpa.LOG2_FRAC[0b011011]
    rng = np.random.default_rng(5)
    for x in [int(v) for v in rng.integers(1, 2**62, 2000)] + list(range(1, 300)):
        assert abs(lpa.log2_q12(x) / 4096 - math.log2(x)) <= LOG2_ERROR


@pytest.mark.parametrize("ms", [1, 2, 5, 10, 20])
def test_formula_against_floating_point(ms):
    rng = np.random.default_rng(ms)
    worst = 0.0
    for _ in range(3000):
        den = int(rng.integers(1, 2**40))
        # ratios from -10 to +30 dB, where windows fall from 25 to 55 dB-Hz
        num = max(1, int(den * 10 ** rng.uniform(-1.0, 3.0)))
        got = lpa.cn0_dbhz(num, den, ms)
        assert 0 <= got < 65535
        worst = max(worst, abs(got / 256 - float_cn0(num, den, ms)))
    assert worst <= DB_ERROR, f"{worst:.4f} dB at {ms} ms"


def test_exact_powers_of_two():
    assert lpa.cn0_dbhz(1000, 1000, 1) == 7680
    # 3.0103 dB is 771 LSB: (4096 × 12330 + 32768) >> 16
    assert lpa.cn0_dbhz(2000, 1000, 1) == 7680 + 771
    assert lpa.cn0_dbhz(1000, 2000, 20) == 4349 - 771
    assert lpa.cn0_dbhz(1 << 20, 1, 1) == 7680 + ((20 * 4096 * 12330 + 32768) >> 16)


def test_worked_example():
    # an SNR of 100 per dump closed by a 1 ms dump
    assert (lpa.log2_q12(1_000_000), lpa.log2_q12(10_000)) == (81_660, 54_455)
    assert lpa.cn0_dbhz(1_000_000, 10_000, 1) == 12_798


def test_negative_difference_rounds_down():
    d = lpa.log2_q12(1) - lpa.log2_q12(3)
    assert d < 0
    assert lpa.cn0_dbhz(1, 3, 1) == 7680 + ((d * 12330 + 32768) >> 16)
    assert lpa.cn0_dbhz(1, 3, 1) == 7680 + math.floor((d * 12330 + 32768) / 65536)


def test_den_not_positive_saturates():
    assert lpa.cn0_dbhz(12345, 0, 1) == 65535
    assert lpa.cn0_dbhz(12345, -7, 20) == 65535
    assert lpa.cn0_dbhz(0, 0, 1) == 65535


def test_zero_num_reads_zero():
    assert lpa.cn0_dbhz(0, 1, 1) == 0
    assert lpa.cn0_dbhz(0, 2**44, 20) == 0


def test_clamps():
    assert lpa.cn0_dbhz(1, 2**40, 1) == 0
    assert lpa.cn0_dbhz(1, 2**20, 20) == 0
    assert lpa.cn0_dbhz(2**90, 1, 1) == 65535
    # the largest window, S1 = 256 × 16,384, stays far from the top
    assert lpa.cn0_dbhz(2**44, 1, 1) < 65535


@pytest.mark.parametrize("ms", [0, 21, 25, 31])
def test_length_out_of_range_counts_as_20(ms):
    for num, den in ((5000, 3), (3, 5000), (10**9, 10**7)):
        assert lpa.cn0_dbhz(num, den, ms) == lpa.cn0_dbhz(num, den, 20)


def run_window(assist, pairs, ms=1):
    out = None
    for p_i, p_q in pairs:
        out = assist.handle(window_dump(p_i, p_q, ms), 1)
    return out


def test_window_uses_the_closing_dump_length():
    pairs = [(1000, 10), (-1100, -20), (900, 30), (1000, 0)]
    s1 = sum(abs(i) for i, _ in pairs)
    s2 = sum(i * i + q * q for i, q in pairs)
    s3 = sum(q if i >= 0 else -q for i, q in pairs)
    num, den = s1 * s1, s2 * 4 - s1 * s1 - s3 * s3
    for closing_ms in (1, 20, 0):
        assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2))
        for p_i, p_q in pairs[:3]:
            assist.handle(window_dump(p_i, p_q, 1), 1)
        assist.handle(window_dump(*pairs[3], closing_ms), 1)
        got = assist.state[0].cn0
        assert got == lpa.cn0_dbhz(num, den, closing_ms)
        assert abs(got / 256 - float_cn0(num, den, closing_ms or 20)) <= DB_ERROR


def test_clean_window_saturates_and_zero_window_reads_zero():
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2))
    run_window(assist, [(1000, 0)] * 4)
    assert assist.state[0].cn0 == 65535
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2))
    run_window(assist, [(0, 300), (0, -200), (0, 100), (0, 50)])
    assert assist.state[0].cn0 == 0


def noisy_window(spread_i, spread_q):
    return [(1000, 0), (1000 - spread_i, spread_q), (1000 + spread_i, -spread_q), (1000, spread_q)]


def test_clock_thresholds_in_db_hz():
    """Windows at about 45.7, 31.9, 30.0 and 27.1 dB-Hz against the reset thresholds of 33 and 30 dB-Hz."""
    settings = lpa.Settings(cn_log2w=2)
    assert (settings.cn_on, settings.cn_off) == (0x2100, 0x1E00)
    assist = lpa.LoopAssist(settings)
    strong, middle, edge, weak = (noisy_window(200, 100), noisy_window(1500, 800), noisy_window(1200, 1000),
                                  noisy_window(900, 1500))
    steps = ((strong, True, []), (middle, True, []), (edge, True, []), (weak, False, ["cn_loss"]),
             (middle, False, []), (edge, False, []), (strong, True, []))
    readings = []
    for pairs, clock, events in steps:
        out = run_window(assist, pairs)
        readings.append(assist.state[0].cn0)
        assert assist.state[0].clock is clock and [e for e in out.events if e == "cn_loss"] == events
    assert readings[0] >= 0x2100 and 0x1E00 < readings[1] < 0x2100 and readings[2] == 0x1E00
    assert readings[3] < 0x1E00


def test_clock_set_at_exactly_cn_on():
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2, cn_on=0x1E00, cn_off=0x1D00))
    run_window(assist, noisy_window(1200, 1000))
    assert assist.state[0].cn0 == 0x1E00 and assist.state[0].clock

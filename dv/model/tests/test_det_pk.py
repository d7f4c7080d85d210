"""Grid accumulation and peak search against the worked examples and rules of their documents."""
import math
import random

import numpy as np

from mgn_model import det, pk


def config(**changes):
    values = dict(log2n=8, nrot=2, nsub=1, planes=1, win_start=0, win_len=0, detector=1, ref_exp=0,
                  prev_exp=0, stat_shift=0, rot_first=0, rot_step=1, code_slip=0, sub_slip=0, passes=4)
    values.update(changes)
    return det.DetConfig(**values)


def test_offset_example():
    cfg = config(code_slip=0x8000, rot_first=-3, rot_step=0, nrot=1)
    assert det.offset(cfg, 0, 171) == cfg.n - 1


def test_rs_rounds_half_up():
    assert det.rs(5, -1) == 3 and det.rs(-5, -1) == -2 and det.rs(3, 2) == 12


def test_pcnd_accumulates_and_saturates():
    cfg = config(ref_exp=0)
    grid = det.Grid(cfg)
    idx = np.arange(256)
    wb = grid.frame(np.full(256, 3), np.full(256, 4), idx, 0, 0, 0, 0, 0)
    assert wb.value[0] == 25 and len(wb) == 256
    wb = grid.frame(np.full(256, 3), np.full(256, 4), idx, 0, 1, 0, 0, 1)
    assert wb.value[0] == 50 and wb.final == 1
    grid.frame(np.full(256, 32767), np.full(256, 32767), idx, 10, 2, 0, 0, 1)
    assert grid.statistic((0, 0, 0)) == 2**32 - 1
    assert grid.sat_count == 256


def test_pcdd_first_passes():
    cfg = config(detector=2, nrot=1)
    grid = det.Grid(cfg)
    idx = np.arange(256)
    zero = np.zeros(256, dtype=np.int64)
    hundred = np.full(256, 100)
    assert grid.frame(hundred, zero, idx, 0, 0, 0, 0, 0).value[0] == 0
    assert grid.frame(hundred, zero, idx, 0, 1, 0, 0, 0).value[0] == 10000
    assert grid.frame(zero, hundred, idx, 0, 2, 0, 0, 0).value[0] == math.isqrt(10000**2 + 10000**2)


def test_coherent_statistic_shift():
    cfg = config(detector=0, stat_shift=4, nrot=1)
    grid = det.Grid(cfg)
    wb = grid.frame(np.full(256, 8), np.full(256, -8), np.arange(256), 0, 0, 0, 0, 0)
    assert wb.value[0] == (64 + 64) >> 4


def test_window_and_dump_order():
    cfg = config(win_start=250, win_len=10, nrot=2, planes=1)
    grid = det.Grid(cfg)
    idx = np.arange(256)
    for b in range(2):
        wb = grid.frame(idx, np.zeros(256), idx, 0, 0, 0, b, 1)
        assert list(wb.point) == [0, 1, 2, 3, 250, 251, 252, 253, 254, 255]
    words = grid.dump()
    assert len(words) == 20 and words[0] == 250 * 250 and words[6] == 0 and words[9] == 9


def test_log2_table_examples():
    assert (pk.LOG2_TABLE[0], pk.LOG2_TABLE[128], pk.LOG2_TABLE[255]) == (0, 2396, 4084)


def test_psnr_example():
    n, s1, s2, v0 = 1000, 100_000, 10_400_000, 160
    assert pk.psnr_q88(n * v0 - s1, n * s2 - s1 * s1) == 0x04C4


def test_psnr_close_to_exact():
    rng = random.Random(7)
    for _ in range(2000):
        num = rng.randrange(1, 2**46)
        den = rng.randrange(1, 2 ** rng.choice((20, 40, 60, 90)))
        exact = 10.0 * math.log10(num / math.sqrt(den))
        if -120.0 < exact < 120.0:
            got = det.signed(pk.psnr_q88(num, den), 16) / 256.0
            assert abs(got - exact) < 0.02 + 1 / 512


def test_psnr_special_values():
    assert pk.psnr_q88(0, 5) == 0x8000 and pk.psnr_q88(-3, 5) == 0x8000 and pk.psnr_q88(4, 0) == 0x7FFF


def test_peak_list_rules():
    search = pk.PeakSearch(n_points=256, excl_points=2, excl_bins=1)
    search.cell(10, 100, 0, 0)
    search.cell(10, 101, 0, 0)
    assert [(p.value, p.point) for p in search.peaks] == [(10, 100)]
    search.cell(12, 102, 1, 0)
    assert [(p.value, p.point) for p in search.peaks] == [(12, 102)]
    search.cell(11, 0, 0, 1)
    search.cell(11, 50, 0, 0)
    assert [(p.value, p.point, p.plane) for p in search.peaks] == [(12, 102, 0), (11, 0, 1), (11, 50, 0)]
    for point in range(10, 200, 20):
        search.cell(5, point, 5, 0)
    assert len(search.peaks) == 8 and search.peaks[-1].value == 5
    search.cell(5, 240, 9, 0)
    assert all(p.point != 240 for p in search.peaks)
    search.cell(1, 255, 0, 0)
    assert search.count == 17


def test_circular_distance_in_zone():
    search = pk.PeakSearch(n_points=256, excl_points=2, excl_bins=0)
    search.cell(9, 255, 0, 0)
    search.cell(7, 1, 0, 0)
    assert len(search.peaks) == 1


def test_ref_tick_example():
    spp = 0xFE800000
    assert pk.ref_tick(1234, 0, 4, 2, spp) == 1239 + 10 * math.ceil(2 * 2 * 254.5)

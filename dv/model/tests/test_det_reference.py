"""The grid model against a cell-by-cell transcription of the detector table, on exact integers."""
import math

import numpy as np
import pytest

from mgn_model import det


def reference_update(cfg, cell, yr, yi, e, p):
    """One cell update as the table reads; cell is a dict of sr, si, vr, vi. Returns saturated."""
    flags = []

    def sat(x, low, high):
        y = min(max(x, low), high)
        flags.append(y != x)
        return y

    s32 = (-(2**31), 2**31 - 1)
    if cfg.mode == det.MODE_COH:
        tr, ti = sat(det.rs(yr, e - cfg.ref_exp), *s32), sat(det.rs(yi, e - cfg.ref_exp), *s32)
        if p == 0:
            cell["sr"], cell["si"] = tr, ti
        else:
            cell["sr"], cell["si"] = sat(cell["sr"] + tr, *s32), sat(cell["si"] + ti, *s32)
    elif cfg.mode == det.MODE_PCND:
        t = sat(det.rs(yr * yr + yi * yi, 2 * e - cfg.ref_exp), 0, 2**32 - 1)
        cell["sr"] = t if p == 0 else sat(cell["sr"] + t, 0, 2**32 - 1)
    else:
        zr = yr * cell["vr"] + yi * cell["vi"]
        zi = yi * cell["vr"] - yr * cell["vi"]
        tr = sat(det.rs(zr, e + cfg.prev_exp - cfg.ref_exp), *s32)
        ti = sat(det.rs(zi, e + cfg.prev_exp - cfg.ref_exp), *s32)
        if p == 0:
            cell["sr"], cell["si"] = 0, 0
        elif p == 1:
            cell["sr"], cell["si"] = tr, ti
        else:
            cell["sr"], cell["si"] = sat(cell["sr"] + tr, *s32), sat(cell["si"] + ti, *s32)
        cell["vr"] = sat(det.rs(yr, e - cfg.prev_exp), -32768, 32767)
        cell["vi"] = sat(det.rs(yi, e - cfg.prev_exp), -32768, 32767)
    return any(flags)


def reference_statistic(cfg, cell):
    if cfg.mode == det.MODE_COH:
        return min((cell["sr"] ** 2 + cell["si"] ** 2) >> cfg.stat_shift, 2**32 - 1)
    if cfg.mode == det.MODE_PCND:
        return cell["sr"]
    return math.isqrt(cell["sr"] ** 2 + cell["si"] ** 2)


@pytest.mark.parametrize("detector", (0, 1, 2, 3))
@pytest.mark.parametrize("seed", (1, 2, 3))
def test_grid_matches_reference(detector, seed):
    rng = np.random.default_rng(seed)
    cfg = det.DetConfig(log2n=8, nrot=2, nsub=2, planes=2, win_start=int(rng.integers(0, 256)),
                        win_len=int(rng.integers(0, 256)), detector=detector,
                        ref_exp=int(rng.integers(-32, 32)), prev_exp=int(rng.integers(-32, 32)),
                        stat_shift=int(rng.integers(0, 40)), rot_first=int(rng.integers(-5, 5)),
                        rot_step=int(rng.integers(-3, 4)), code_slip=int(rng.integers(-2**26, 2**26)),
                        sub_slip=int(rng.integers(-2**26, 2**26)), passes=6)
    grid = det.Grid(cfg)
    cells = {}
    saturated = 0
    idx = np.arange(256)
    for p in range(6):
        for h in range(2):
            for b in range(4):
                amplitude = int(rng.choice([30, 3000, 32767]))
                re = rng.integers(-amplitude, amplitude, 256, endpoint=True)
                im = rng.integers(-amplitude, amplitude, 256, endpoint=True)
                e = int(rng.integers(-32, 32))
                order = rng.permutation(idx)
                got = grid.frame(re[order], im[order], order, e, p, h, b, int(p == 5))
                off = det.offset(cfg, b, p)
                expected_values, expected_points = [], []
                for k in order.tolist():
                    a = (k - off) % 256
                    if (a - cfg.win_start) % 256 >= cfg.window:
                        continue
                    cell = cells.setdefault((h, b, a), {"sr": 0, "si": 0, "vr": 0, "vi": 0})
                    saturated += reference_update(cfg, cell, int(re[k]), int(im[k]), e, p)
                    expected_values.append(reference_statistic(cfg, cell))
                    expected_points.append(a)
                assert list(got.point) == expected_points
                assert list(got.value) == expected_values
    assert grid.sat_count == saturated

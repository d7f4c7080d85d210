"""Grid scaling range and the PCDD statistic choice."""
import numpy as np
import pytest

from mgn_model import det, firmware

CA_SAMPLES_PER_MS = {firmware.RATE_2M: 2046, firmware.RATE_4M: 4092, firmware.RATE_20M: 20460}

# rate, N, P, PCND REF_EXP, PCDD REF_EXP for 2,000 passes (grid document, scaling range table)
SCALING_TABLE = [
    (firmware.RATE_2M, 256, 1, 31, 29),
    (firmware.RATE_2M, 8192, 20, 45, 43),
    (firmware.RATE_4M, 8192, 20, 46, 44),
    (firmware.RATE_20M, 2048, 1, 40, 38),
    (firmware.RATE_20M, 8192, 1, 44, 42),
    (firmware.RATE_20M, 8192, 20, 48, 46),
]


def config(detector, pcdd_real=0, ref_exp=0, prev_exp=0, passes=3):
    words = firmware.pack(dict(log2n=8, nrot=1, nsub=1, planes=1, detector=detector, pcdd_real=pcdd_real,
                               passes=passes, det_scale=firmware.det_scale(ref_exp, prev_exp)))
    return det.DetConfig.from_descriptor(words)


@pytest.mark.parametrize("rate,n,p,pcnd,pcdd", SCALING_TABLE)
def test_recommended_ref_exp(rate, n, p, pcnd, pcdd):
    block = p * CA_SAMPLES_PER_MS[rate]
    for detector, expected in ((firmware.DET_PCND, pcnd), (firmware.DET_PCDD, pcdd)):
        scale = firmware.default_det_scale(detector, n, block, 2000)
        assert det.signed(scale & 0xFF, 8) == expected


def test_ref_exp_is_eight_bits_signed():
    assert config(firmware.DET_PCND, ref_exp=48).ref_exp == 48
    assert config(firmware.DET_PCND, ref_exp=127).ref_exp == 127
    assert config(firmware.DET_PCND, ref_exp=-128).ref_exp == -128
    assert config(firmware.DET_PCDD, ref_exp=-1, prev_exp=-32).prev_exp == -32


def test_pcdd_real_statistic_and_dump():
    for pcdd_real in (0, 1):
        cfg = config(firmware.DET_PCDD, pcdd_real=pcdd_real, ref_exp=0, prev_exp=0)
        grid = det.Grid(cfg)
        idx = np.arange(cfg.n)
        y = np.zeros(cfg.n, dtype=np.int64)
        y[3] = 100
        first = grid.frame(y, np.zeros_like(y), idx, 0, 0, 0, 0, 0)
        assert set(first.value.tolist()) == {(1 << 31) if pcdd_real else 0}

        # previous (100, 0), now (-60, 80): real part -6000, imaginary 8000
        y2 = np.zeros(cfg.n, dtype=np.int64)
        y2[3], yi = -60, np.zeros(cfg.n, dtype=np.int64)
        yi[3] = 80
        second = grid.frame(y2, yi, idx, 0, 1, 0, 0, 1)
        cell = int(second.value[list(second.point).index(3)])
        assert cell == ((1 << 31) - 6000 if pcdd_real else 10000)
        word = grid.dump()[3]
        assert det.signed(word & 0xFFFFFFFF, 32) == -6000 and det.signed(word >> 32, 32) == 8000

"""Carrier wipe against the worked example of its document."""
import numpy as np

from mgn_model import cgen, firmware, wipe

EXAMPLE = {
    "rate": 0, "start_tick": 1234, "log2n": 8, "p": 2, "hoff": 1, "spp": 0xFE800000,
    "point_rate": 0x10182436, "carr_freq": 0x01000000, "sub_freq": 0x00080000,
    "carr_rate": 0xFFFF0000, "carr_phase": 0x40000000, "passes": 2, "planes": 2, "nsub": 2,
}


def test_worked_example():
    desc = firmware.pack(EXAMPLE)
    assert wipe.first_tick(1234, 0) == 1239
    freq = 0x01080000
    rate48 = (0xFFFF0000 - 2**32) & wipe.MASK48
    assert (freq * 2**16 + 764 * rate48) & wipe.MASK48 == 0x0107FD040000
    phase = wipe.nco_phase_exact(764, 0x40000000, freq, rate48)
    assert phase == 0x53DB8D760000
    m = phase >> 40
    assert (m, wipe.COS_TABLE[m], wipe.SIN_TABLE[m]) == (83, -57, 113)

    i_codes = np.zeros(2000, dtype=np.int64)
    q_codes = np.zeros(2000, dtype=np.int64)
    i_codes[764], q_codes[764] = 0b01, 0b10
    re, im = wipe.wipe_samples(i_codes[764:765], q_codes[764:765], np.array([phase], dtype=np.uint64))
    assert (int(re[0]), int(im[0])) == (-284, -282)

    block = wipe.data_block(desc, i_codes, q_codes, 1, 1, 1)
    assert (block.first_sample, block.length, block.request_tick) == (764, 509, 8879)


def test_nco_matches_running_sum():
    freq, rate48, start = 0x7FFF1234, (-12345) & wipe.MASK48, 0x12345678
    n = np.arange(0, 3000, dtype=np.int64)
    closed = wipe.nco_phase(n, start, freq, rate48)
    phase = start << 16
    step = (freq << 16) & wipe.MASK48
    for k in range(3000):
        assert int(closed[k]) == phase
        phase = (phase + step) & wipe.MASK48
        step = (step + rate48) & wipe.MASK48


def test_code_block():
    fields = dict(cgen.test127_fields(), log2n=8, chip_rate=int(127 * 2**28 / 256), code_phase=5)
    desc = firmware.pack(fields)
    block = wipe.code_block(desc, cgen.Generator(cgen.test127_fields()))
    chips = cgen.Generator(cgen.test127_fields()).chips(0, 127)
    expected = np.where(chips[(5 + (np.arange(256) * fields["chip_rate"] >> 28)) % 127] == 0, 16384, -16384)
    assert np.array_equal(block.re, expected) and block.exp == -14 and not block.im.any()


def test_normalization_uses_largest_written_value():
    fields = dict(EXAMPLE, p=2, passes=1, planes=1, nsub=1, carr_freq=0, sub_freq=0, carr_rate=0, carr_phase=0)
    desc = firmware.pack(fields)
    codes = np.full(2000, 0b01, dtype=np.int64)
    block = wipe.data_block(desc, codes, np.zeros(2000, dtype=np.int64), 0, 0, 0)
    largest = max(np.abs(block.re).max(), np.abs(block.im).max())
    assert block.exp <= 0 and 8192 <= largest < 16384


def test_block_reaching_bit_14_is_halved():
    # about four samples a point, folded 20 times, reaches the store's clamp
    spp = 1000 << 24
    fields = dict(EXAMPLE, p=20, passes=1, planes=1, nsub=1, carr_freq=0, sub_freq=0, carr_rate=0, carr_phase=0,
                  spp=spp, point_rate=firmware.nearest(256 << 52, spp))
    desc = firmware.pack(fields)
    codes = np.full(40000, 0b01, dtype=np.int64)
    block = wipe.data_block(desc, codes, codes, 0, 0, 0)
    assert block.exp == 1
    assert max(np.abs(block.re).max(), np.abs(block.im).max()) <= 16384

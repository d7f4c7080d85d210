"""Bit-accurate carrier wipe: code block, sample windows, 48-bit NCO, resampler, folding, normalization."""
import math
from dataclasses import dataclass

import numpy as np

from . import boc
from .firmware import unpack

MASK48 = (1 << 48) - 1
CODE_LEVEL = 16384
# the replica stands for +-1, so its block exponent is -14
CODE_BLOCK_EXP = -14
STORE_MAX = 32767
TICKS_PER_SAMPLE = {0: 10, 1: 5, 2: 1, 3: 1}

COS_TABLE = np.array([math.floor(127.0 * math.cos(2.0 * math.pi * m / 256.0) + 0.5) for m in range(256)], dtype=np.int64)
SIN_TABLE = COS_TABLE[(np.arange(256) - 64) % 256]


@dataclass
class Block:
    kind: int
    re: np.ndarray
    im: np.ndarray
    exp: int
    pass_index: int = 0
    plane: int = 0
    sub: int = 0
    last_pass: int = 0
    last: int = 0
    first_sample: int = 0
    length: int = 0
    request_tick: int = 0
    sat_count: int = 0


def first_tick(start_tick, rate):
    r = TICKS_PER_SAMPLE[rate]
    return (start_tick + ((r - 1 - start_tick) % r)) & MASK48


def code_block(desc, generator):
    """Point k holds the chip CHIP_RATE * k / 2^28 steps after the seek to CODE_PHASE."""
    log2n = unpack(desc, "log2n")
    n = 1 << log2n
    chip_rate = unpack(desc, "chip_rate")
    start = generator.seek(unpack(desc, "code_phase"))
    k = np.arange(n, dtype=np.int64)
    steps = (k * chip_rate) >> 28
    chips = generator.chips(0, generator.chips_per_period)
    position = (start + steps) % generator.chips_per_period
    re = np.where(chips[position] == 0, CODE_LEVEL, -CODE_LEVEL).astype(np.int64)
    re = np.where(generator.kept(position), re, 0)
    re = re * boc_signs(generator, k, chip_rate)
    return Block(kind=0, re=re, im=np.zeros(n, dtype=np.int64), exp=CODE_BLOCK_EXP)


def boc_signs(generator, g, chip_rate):
    """Subcarrier sign of code block points g (all +1 without a subcarrier)."""
    return generator.subcarrier(boc.code_block_phase(g, chip_rate))


def nco_phase(n, carr_phase, freq, rate48):
    """phase48(n) for integer sample numbers n (numpy uint64, wraps modulo 2^48)."""
    n = np.asarray(n, dtype=np.uint64)
    half = n * (n - np.uint64(1)) // np.uint64(2) if n.size else n
    with np.errstate(over="ignore"):
        phase = np.uint64(carr_phase << 16) + n * np.uint64((freq << 16) & MASK48) + half * np.uint64(rate48)
    return phase & np.uint64(MASK48)


def nco_phase_exact(n, carr_phase, freq, rate48):
    return (carr_phase * (1 << 16) + n * freq * (1 << 16) + rate48 * (n * (n - 1) // 2)) & MASK48


def wipe_samples(i_codes, q_codes, phase):
    """Snapshot codes times (C - jS) of the top phase byte."""
    i = np.where(i_codes & 1, 3, 1) * np.where(i_codes & 2, -1, 1)
    q = np.where(q_codes & 1, 3, 1) * np.where(q_codes & 2, -1, 1)
    m = (phase >> np.uint64(40)).astype(np.int64)
    cos, sin = COS_TABLE[m], SIN_TABLE[m]
    return i * cos + q * sin, q * cos - i * sin


def data_block(desc, i_codes, q_codes, p, h, s):
    """Data block (p, h, s) from the job's samples, indexed from job sample 0."""
    periods = unpack(desc, "p")
    spp = unpack(desc, "spp")
    j0 = p * periods + unpack(desc, "hoff") * h
    freq = (unpack(desc, "carr_freq") + s * unpack(desc, "sub_freq")) & 0xFFFFFFFF
    block = fill_block(desc, i_codes, q_codes, j0 * spp, (j0 + periods) * spp, freq, unpack(desc, "point_rate"),
                       periods, f"({p}, {h}, {s})")
    block.pass_index, block.plane, block.sub = p, h, s
    return block


def fill_block(desc, i_codes, q_codes, x0, x1, freq, point_rate, periods, label):
    """Wipe, resample, fold and normalize the samples from x0 to x1 (2^-24 samples)."""
    log2n = unpack(desc, "log2n")
    n_points = 1 << log2n
    rate = unpack(desc, "rate")
    start = first_tick(unpack(desc, "start_tick"), rate)

    n0 = -((-x0) >> 24)
    length = -((-x1) >> 24) - n0
    request_tick = (start + n0 * TICKS_PER_SAMPLE[rate]) & MASK48

    rate48 = unpack(desc, "carr_rate", signed=True) & MASK48
    carr_phase = unpack(desc, "carr_phase")

    sample = np.arange(n0, n0 + length, dtype=np.int64)
    if length and sample[-1] >= len(i_codes):
        raise ValueError(f"block {label} needs sample {sample[-1]}, only {len(i_codes)} given")
    phase = nco_phase(sample, carr_phase, freq, rate48)
    re, im = wipe_samples(i_codes[sample], q_codes[sample], phase)

    phi0 = ((n0 << 24) - x0) * point_rate >> 24
    phi = phi0 + np.arange(length, dtype=np.int64) * point_rate
    k = phi >> 28
    keep = k < periods * n_points
    k, re, im = k[keep], re[keep], im[keep]
    period, point = k // n_points, k % n_points

    value_re = np.zeros(n_points, dtype=np.int64)
    value_im = np.zeros(n_points, dtype=np.int64)
    largest = 0
    sat_count = 0
    for q in range(periods):
        mine = period == q
        sum_re = np.zeros(n_points, dtype=np.int64)
        sum_im = np.zeros(n_points, dtype=np.int64)
        np.add.at(sum_re, point[mine], re[mine])
        np.add.at(sum_im, point[mine], im[mine])
        reached = np.zeros(n_points, dtype=bool)
        reached[point[mine]] = True
        if q == 0:
            new_re, new_im = sum_re, sum_im
            written = np.ones(n_points, dtype=bool)
        else:
            new_re, new_im = value_re + sum_re, value_im + sum_im
            written = reached
        clip_re = np.clip(new_re, -STORE_MAX, STORE_MAX)
        clip_im = np.clip(new_im, -STORE_MAX, STORE_MAX)
        sat_count += int(np.count_nonzero((clip_re != new_re) & written) + np.count_nonzero((clip_im != new_im) & written))
        value_re = np.where(written, clip_re, value_re)
        value_im = np.where(written, clip_im, value_im)
        if written.any():
            largest = max(largest, int(np.max(np.abs(value_re[written]))), int(np.max(np.abs(value_im[written]))))

    # leading one in bit 13; a block that reaches bit 14 is halved, rounding half up
    if largest >= 1 << 14:
        shift = -1
        out_re, out_im = (value_re + 1) >> 1, (value_im + 1) >> 1
    else:
        shift = 13 - (largest.bit_length() - 1) if largest >= 1 else 0
        out_re, out_im = value_re << shift, value_im << shift
    return Block(
        kind=1,
        re=out_re,
        im=out_im,
        exp=-shift,
        first_sample=n0,
        length=length,
        request_tick=request_tick,
        sat_count=sat_count,
    )


def job_blocks(desc, i_codes, q_codes, generator):
    """The code block and every data block of a job, in the order wipe sends them."""
    passes = unpack(desc, "passes")
    planes = unpack(desc, "planes")
    nsub = unpack(desc, "nsub")
    blocks = [code_block(desc, generator)]
    for p in range(passes):
        for h in range(planes):
            for s in range(nsub):
                block = data_block(desc, i_codes, q_codes, p, h, s)
                block.last_pass = int(p == passes - 1)
                block.last = int(p == passes - 1 and h == planes - 1 and s == nsub - 1)
                blocks.append(block)
    return blocks


def samples_needed(desc):
    """Job samples a job reads: up to the end of its last window."""
    passes = unpack(desc, "passes")
    planes = unpack(desc, "planes")
    periods = unpack(desc, "p")
    hoff = unpack(desc, "hoff")
    spp = unpack(desc, "spp")
    last_period = (passes - 1) * periods + (planes - 1) * hoff + periods
    return -((-(last_period * spp)) >> 24)

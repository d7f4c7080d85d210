"""Floating-point layer: the acquisition chain in float64 from the same 2+2-bit snapshot samples.

NumPy's FFT is the correlator. The block layout (sample windows, point mapping,
folding, rotation bins and per-bin offsets) follows the job fields like the
hardware, but every value is exact: no tables, schedules, saturation or exponents.
"""
from dataclasses import dataclass

import numpy as np

from . import boc, cgen, gen, wipe
from .firmware import unpack

DETECTORS = ("coherent", "pcnd", "pcdd", "pcdd_real")


@dataclass
class FloatJob:
    log2n: int
    nrot: int
    nsub: int
    planes: int
    hoff: int
    passes: int
    periods: int
    rot_first: int
    rot_step: int
    win_start: int
    win_len: int
    spp: float
    point_rate: float
    chip_rate: float
    code_phase: int
    carr_freq: float
    carr_rate: float
    carr_phase: float
    sub_freq: float
    code_slip: float
    sub_slip: float
    excl_points: int
    excl_bins: int

    @property
    def n(self):
        return 1 << self.log2n

    @classmethod
    def from_descriptor(cls, desc):
        def s32(name):
            return unpack(desc, name, signed=True)

        return cls(
            log2n=unpack(desc, "log2n"),
            nrot=unpack(desc, "nrot"),
            nsub=unpack(desc, "nsub"),
            planes=unpack(desc, "planes"),
            hoff=unpack(desc, "hoff"),
            passes=unpack(desc, "passes"),
            periods=unpack(desc, "p"),
            rot_first=unpack(desc, "rot_first", signed=True),
            rot_step=unpack(desc, "rot_step", signed=True),
            win_start=unpack(desc, "win_start"),
            win_len=unpack(desc, "win_len"),
            spp=unpack(desc, "spp") / 2.0**24,
            point_rate=unpack(desc, "point_rate") / 2.0**28,
            chip_rate=unpack(desc, "chip_rate") / 2.0**28,
            code_phase=unpack(desc, "code_phase"),
            carr_freq=s32("carr_freq") / 2.0**32,
            carr_rate=s32("carr_rate") / 2.0**48,
            carr_phase=unpack(desc, "carr_phase") / 2.0**32,
            sub_freq=s32("sub_freq") / 2.0**32,
            code_slip=s32("code_slip") / 2.0**24,
            sub_slip=s32("sub_slip") / 2.0**24,
            excl_points=unpack(desc, "excl_points"),
            excl_bins=unpack(desc, "excl_bins"),
        )


def replica(job, generator):
    k = np.arange(job.n)
    start = generator.seek(job.code_phase)
    steps = np.floor(k * job.chip_rate).astype(np.int64)
    chips = generator.chips(0, generator.chips_per_period)
    value = 1.0 - 2.0 * chips[(start + steps) % generator.chips_per_period]
    if generator.boc_k:
        value = value * boc.subcarrier(np.mod(k * job.chip_rate, 1.0), generator.boc_k, generator.boc_cos)
    return value


def block(job, samples, p, h, s):
    """Folded block (p, h, s): wiped samples summed onto N points over P periods."""
    j0 = p * job.periods + h * job.hoff
    x0 = j0 * job.spp
    n0 = int(np.ceil(x0))
    n1 = int(np.ceil((j0 + job.periods) * job.spp))
    n = np.arange(n0, n1)
    freq = job.carr_freq + s * job.sub_freq
    cycles = job.carr_phase + n * freq + job.carr_rate * n * (n - 1) / 2.0
    x = samples[n] * np.exp(-2j * np.pi * np.mod(cycles, 1.0))
    k = np.floor((n - x0) * job.point_rate).astype(np.int64)
    keep = k < job.periods * job.n
    out = np.zeros(job.n, dtype=np.complex128)
    np.add.at(out, k[keep] % job.n, x[keep])
    return out


def rotation(job, r):
    return job.rot_first + r * job.rot_step


def offset(job, b, p):
    r, s = divmod(b, job.nsub)
    slip = rotation(job, r) * job.code_slip + s * job.sub_slip
    return int(np.floor(p * slip + 0.5)) % job.n


def correlate(job, data, code_spectrum, rot):
    """Circular correlation with the replica after shifting the spectrum by rot bins."""
    spectrum = np.fft.fft(data)
    return np.fft.ifft(np.roll(spectrum, -rot) * code_spectrum)


def run(desc, samples, l2c_sel=cgen.L2C_BOTH, detectors=DETECTORS, memory=None):
    """Grids of every detector, shape (planes, bins, points), over the kept window."""
    job = FloatJob.from_descriptor(desc)
    generator = cgen.Generator(
        {name: unpack(desc, name) for name in (
            "gen_mode", "g1_len", "g2_len", "g1_taps", "g1_init", "g2_taps", "g2_init",
            "gen_len", "g1_reset", "ovl_len", "ovl_en", "overlay", "ovl_mem", "boc_k", "boc_cos")},
        l2c_sel, memory,
    )
    code_spectrum = np.conj(np.fft.fft(replica(job, generator)))
    bins = job.nrot * job.nsub
    shape = (job.planes, bins, job.n)
    coherent = np.zeros(shape, dtype=np.complex128)
    power = np.zeros(shape)
    differential = np.zeros(shape, dtype=np.complex128)
    previous = np.zeros(shape, dtype=np.complex128)
    for p in range(job.passes):
        for h in range(job.planes):
            for s in range(job.nsub):
                data = block(job, samples, p, h, s)
                for r in range(job.nrot):
                    b = r * job.nsub + s
                    y = correlate(job, data, code_spectrum, rotation(job, r) % job.n)
                    y = np.roll(y, -offset(job, b, p))
                    coherent[h, b] += y
                    power[h, b] += np.abs(y) ** 2
                    if p > 0:
                        differential[h, b] += y * np.conj(previous[h, b])
                    previous[h, b] = y

    window = job.n if job.win_len == 0 else job.win_len
    points = (job.win_start + np.arange(window)) % job.n
    grids = {
        "coherent": np.abs(coherent) ** 2,
        "pcnd": power,
        "pcdd": np.abs(differential),
        "pcdd_real": differential.real,
    }
    return {name: grids[name][:, :, points] for name in detectors}, points, job


def mboc_loss_db(kind, chips=3300, samples_per_chip=96, seed=1):
    """Power lost when an MBOC pilot is correlated with a BOC(1,1) replica at zero lag, in dB.

    The signal and the replica are both scaled to unit power, so a matched replica gives 0 dB.
    """
    code = 1.0 - 2.0 * boc.random_chips(chips, seed)
    t = np.arange(chips * samples_per_chip) / samples_per_chip
    whole = np.floor(t).astype(np.int64)
    fraction = t - whole
    signal = code[whole] * boc.spreading(whole, fraction, mboc=kind)
    replica = code[whole] * boc.subcarrier(fraction, 2)
    signal = signal / np.sqrt(np.mean(np.abs(signal) ** 2))
    gain = np.abs(np.mean(signal * replica)) ** 2 / np.mean(replica ** 2)
    return -10.0 * np.log10(gain)


def psnr(grid, points, n, excl_points, excl_bins, cell=None):
    """(peak - noise mean) / noise std in dB, noise outside the peak's zone.

    The peak is the largest cell, or the given (plane, bin, point) cell.
    """
    if cell is None:
        plane, b, column = np.unravel_index(np.argmax(grid), grid.shape)
    else:
        plane, b, column = cell[0], cell[1], int(np.nonzero(points == cell[2])[0][0])
    peak = grid[plane, b, column]
    a0 = points[column]
    distance = np.minimum((points - a0) % n, (a0 - points) % n)
    near = np.zeros(grid.shape, dtype=bool)
    low, high = max(0, b - excl_bins), min(grid.shape[1] - 1, b + excl_bins)
    near[plane, low : high + 1, :] = distance <= excl_points
    noise = grid[~near]
    ratio = (peak - noise.mean()) / noise.std()
    return 10.0 * np.log10(ratio) if ratio > 0 else -np.inf, (plane, b, a0), ratio


def quantization_efficiency(threshold):
    """Correlator SNR factor of the 2-bit (+-1, +-3) quantizer at this threshold (in sigma)."""
    from scipy.stats import norm

    gain = 2.0 * norm.pdf(0.0) + 4.0 * norm.pdf(threshold)
    high = 2.0 * norm.sf(threshold)
    power = (1.0 - high) + 9.0 * high
    return gain * gain / power


def snapshot_samples(stream, desc, rng, margin=16):
    """Complex levels (+-1, +-3) of a stream long enough for the job, plus the codes."""
    count = wipe.samples_needed(desc) + margin
    i_codes, q_codes, threshold = gen.snapshot(stream, count, rng)
    return i_codes, q_codes, gen.snap_complex(i_codes, q_codes)

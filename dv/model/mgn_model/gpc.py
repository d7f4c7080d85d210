"""Confirmation: GPCDD lag sums with an FFT across branches, and MCDD NH phase scoring."""
import numpy as np

from . import cgen, floatmodel
from .firmware import unpack

FFT_POINTS = 16
NH_HISTORY = 20
NH_LAGS = 19


# floating-point layer

def cell_outputs(desc, samples, cells, l2c_sel=cgen.L2C_BOTH):
    """Coherent outputs y(r) of the given (plane, bin, point) cells, shape (passes, cells).

    The cells are grid cells, so the per-bin offset of each pass is applied as in the grid.
    """
    job = floatmodel.FloatJob.from_descriptor(desc)
    generator = floatmodel_generator(desc, l2c_sel)
    code_spectrum = np.conj(np.fft.fft(floatmodel.replica(job, generator)))
    cells = [tuple(int(v) for v in cell) for cell in cells]
    wanted = {}
    for index, (plane, b, point) in enumerate(cells):
        wanted.setdefault((plane, b), []).append((index, point))
    out = np.zeros((job.passes, len(cells)), dtype=np.complex128)
    for p in range(job.passes):
        for plane in range(job.planes):
            for s in range(job.nsub):
                keys = [(plane, r * job.nsub + s) for r in range(job.nrot) if (plane, r * job.nsub + s) in wanted]
                if not keys:
                    continue
                data = floatmodel.block(job, samples, p, plane, s)
                for key in keys:
                    b = key[1]
                    r = b // job.nsub
                    y = floatmodel.correlate(job, data, code_spectrum, floatmodel.rotation(job, r) % job.n)
                    shift = floatmodel.offset(job, b, p)
                    for index, point in wanted[key]:
                        out[p, index] = y[(point + shift) % job.n]
    return out


def all_cell_outputs(desc, samples, l2c_sel=cgen.L2C_BOTH):
    """Coherent outputs of every grid cell, shape (passes, planes, bins, N)."""
    job = floatmodel.FloatJob.from_descriptor(desc)
    generator = floatmodel_generator(desc, l2c_sel)
    code_spectrum = np.conj(np.fft.fft(floatmodel.replica(job, generator)))
    bins = job.nrot * job.nsub
    out = np.zeros((job.passes, job.planes, bins, job.n), dtype=np.complex128)
    for p in range(job.passes):
        for plane in range(job.planes):
            for s in range(job.nsub):
                data = floatmodel.block(job, samples, p, plane, s)
                for r in range(job.nrot):
                    b = r * job.nsub + s
                    y = floatmodel.correlate(job, data, code_spectrum, floatmodel.rotation(job, r) % job.n)
                    out[p, plane, b] = np.roll(y, -floatmodel.offset(job, b, p))
    return out


def floatmodel_generator(desc, l2c_sel):
    names = ("gen_mode", "g1_len", "g2_len", "g1_taps", "g1_init", "g2_taps", "g2_init",
             "gen_len", "g1_reset", "ovl_len", "ovl_en", "overlay")
    return cgen.Generator({name: unpack(desc, name) for name in names}, l2c_sel)


def lag_sums(y, branches):
    """D(m) = sum over r >= m of y(r) conj(y(r - m)), m = 1 .. branches, along axis 0."""
    y = np.asarray(y)
    sums = np.zeros((branches,) + y.shape[1:], dtype=np.complex128)
    for m in range(1, branches + 1):
        if m < len(y):
            sums[m - 1] = np.sum(y[m:] * np.conj(y[:-m]), axis=0)
    return sums


def branch_spectrum(sums, points=FFT_POINTS):
    """F(k) = sum over m of D(m) exp(-j 2 pi k m / points), the FFT across branches."""
    branches = sums.shape[0]
    m = np.arange(1, branches + 1)
    k = np.arange(points)
    kernel = np.exp(-2j * np.pi * np.outer(k, m) / points)
    return np.tensordot(kernel, sums, axes=(1, 0))


def gpcdd(y, branches, points=FFT_POINTS):
    """Combined statistic max_k |F(k)| and its bin k, per cell."""
    spectrum = np.abs(branch_spectrum(lag_sums(y, branches), points))
    k = np.argmax(spectrum, axis=0)
    return np.max(spectrum, axis=0), k


def signed_bin(k, points=FFT_POINTS):
    k = np.asarray(k)
    return np.where(k >= points // 2, k - points, k)


def fine_frequency(k, block_seconds, points=FFT_POINTS):
    """Residual frequency of FFT bin k: a lag product turns by 2 pi f T per branch."""
    return signed_bin(k, points) / (points * block_seconds)


def data_loss(branches, block_seconds, bit_seconds=0.02):
    """Power loss factor from data bit transitions, 1 - (M + 1) T / (2 Tb)."""
    return 1.0 - (branches + 1) * block_seconds / (2.0 * bit_seconds)


def loss_factor(branches, passes):
    """The reference document's GPCDD loss factor against a coherent sum of all passes.

    PSNR of GPCDD is sqrt(M (Nr - (M + 1) / 2)) times the single-block SNR, against Nr
    for the coherent matched filter, so the loss is Nr / sqrt(M (Nr - (M + 1) / 2)).
    """
    return passes / np.sqrt(branches * (passes - (branches + 1) / 2.0))


def overlay_signs(bits):
    return 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)


def nh_lag_sums(y, length, lags=NH_LAGS):
    """D_q(m) for residues q = r mod length and lags 1 .. lags, shape (length, lags, cells)."""
    y = np.asarray(y)
    if y.ndim == 1:
        y = y[:, None]
    sums = np.zeros((length, lags) + y.shape[1:], dtype=np.complex128)
    for r in range(len(y)):
        for m in range(1, min(lags, r) + 1):
            sums[r % length, m - 1] += y[r] * np.conj(y[r - m])
    return sums


def nh_weighted(sums, bits, phase):
    """S(m) = sum over q of D_q(m) nh(q + phase) nh(q + phase - m)."""
    length, lags = sums.shape[:2]
    signs = overlay_signs(bits)
    q = np.arange(length)
    out = np.zeros(sums.shape[1:], dtype=np.complex128)
    for m in range(1, lags + 1):
        weight = signs[(q + phase) % length] * signs[(q + phase - m) % length]
        out[m - 1] = np.tensordot(weight, sums[:, m - 1], axes=(0, 0))
    return out


def nh_scores(sums, bits, points=32):
    """Score of every overlay phase: largest bin magnitude of the zero-padded FFT across lags."""
    length = sums.shape[0]
    scores = []
    for phase in range(length):
        weighted = nh_weighted(sums, bits, phase)
        scores.append(np.max(np.abs(branch_spectrum(weighted, points)), axis=0))
    return np.array(scores)


def nh_decide(scores):
    """Best phase and its margin over the next best, per cell."""
    order = np.argsort(scores, axis=0)
    best = order[-1]
    top = np.take_along_axis(scores, order[-1:], axis=0)[0]
    second = np.take_along_axis(scores, order[-2:-1], axis=0)[0]
    return best, top - second

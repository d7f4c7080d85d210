"""Confirmation: GPCDD lag sums with an FFT across branches, and MCDD NH phase scoring."""
from dataclasses import dataclass, field

import numpy as np

from . import cgen, det, floatmodel
from . import firmware
from .firmware import DET_MCDD, unpack

FFT_POINTS = 16
NH_HISTORY = 20
NH_LAGS = 19
GPCDD_HISTORY = 16
CANDS_MAX = 64
NH_CANDS_MAX = 4
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# descriptor fields of confirmation jobs
FIELDS = {
    "gpc_m": (3, 24, 5),
    "cand_n": (28, 16, 7),
    "cand_src": (28, 23, 1),
}

# twiddles W(n) = C(n) - i S(n) of the 16- and 32-point DFTs
TWIDDLE_C = np.round(16384.0 * np.cos(2.0 * np.pi * np.arange(32) / 32.0)).astype(np.int64)
TWIDDLE_S = np.round(16384.0 * np.sin(2.0 * np.pi * np.arange(32) / 32.0)).astype(np.int64)


def with_fields(words, **values):
    """Descriptor words with confirmation fields set."""
    words = list(words)
    for name, value in values.items():
        word, lsb, width = FIELDS[name]
        words[word] = (words[word] & ~(((1 << width) - 1) << lsb)) | ((int(value) & ((1 << width) - 1)) << lsb)
    return words


def desc_field(words, name):
    word, lsb, width = FIELDS[name]
    return (words[word] >> lsb) & ((1 << width) - 1)


def cand_word(plane, b, point):
    """CANDn register value: [12:0] point, [22:16] bin, [30:24] plane."""
    return (point & 0x1FFF) | (b & 0x7F) << 16 | (plane & 0x7F) << 24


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


# bit-accurate layer

def sat_array(x, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    y = np.clip(x, low, high)
    return y, bool(np.any(y != x))


def shift_down(x, shift):
    """rs(x, -shift) on int64 arrays: right shift rounded half up."""
    return det.rs_array(np.asarray(x, dtype=np.int64), -shift)


@dataclass
class GpcConfig:
    detector: int
    branches: int
    cand_n: int
    cand_src: int
    lag_shift: int
    prev_exp: int
    nsub: int
    bins: int
    n: int
    win_start: int
    window: int
    overlay_len: int
    overlay: int

    @classmethod
    def from_descriptor(cls, words, lag_shift):
        cfg = det.DetConfig.from_descriptor(words)
        return cls(
            detector=cfg.detector,
            branches=desc_field(words, "gpc_m"),
            cand_n=desc_field(words, "cand_n"),
            cand_src=desc_field(words, "cand_src"),
            lag_shift=lag_shift & 0xF,
            prev_exp=cfg.prev_exp,
            nsub=cfg.nsub,
            bins=cfg.bins,
            n=cfg.n,
            win_start=cfg.win_start,
            window=cfg.window,
            overlay_len=unpack(words, "ovl_len"),
            overlay=unpack(words, "overlay"),
        )

    @property
    def mcdd(self):
        return self.detector == DET_MCDD


def latch_candidates(cfg, table=(), peaks=()):
    """Candidates at job start as (plane, bin, point), None for an inactive one.

    table holds CANDn words, peaks the previous job's peak list (objects with plane,
    bin and point, strongest first). Every valid peak is a candidate, whatever its plane.
    """
    out = []
    for i in range(cfg.cand_n):
        if cfg.cand_src == 0:
            word = table[i] if i < len(table) else 0
            out.append(((word >> 24) & 0x7F, (word >> 16) & 0x7F, word & 0x1FFF))
        elif i < min(cfg.cand_n, 8) and i < len(peaks):
            peak = peaks[i]
            out.append((peak.plane, peak.bin, peak.point))
        else:
            out.append(None)
    return out


@dataclass
class CandidateResult:
    data: bool = False
    stat: int = 0
    next: int = 0
    k: int = 0
    phase: int = 0
    centre: int = 0
    lower: int = 0
    upper: int = 0
    centre_seen: bool = False
    lower_seen: bool = False
    upper_seen: bool = False
    amb_lo: bool = False
    amb_hi: bool = False

    @property
    def margin(self):
        return self.stat - self.next


@dataclass
class Confirmation:
    """Candidate tap and confirmation unit of one GPCDD or MCDD job."""

    cfg: GpcConfig
    candidates: list
    lag_sat: bool = False
    dft_sat: bool = False
    tapped: int = 0
    results: list = field(default_factory=list)

    def __post_init__(self):
        count = len(self.candidates)
        # only the lowest index of a repeated cell is tapped
        self.tap_index = {}
        for i, cell in enumerate(self.candidates):
            if cell is not None and cell not in self.tap_index:
                self.tap_index[cell] = i
        self.has_data = np.zeros(count, dtype=bool)
        depth = NH_HISTORY if self.cfg.mcdd else GPCDD_HISTORY
        self.hist_re = np.zeros((count, depth), dtype=np.int64)
        self.hist_im = np.zeros((count, depth), dtype=np.int64)
        self.seen = np.zeros((count, depth), dtype=bool)
        self.last_pass = np.full(count, -1, dtype=np.int64)
        if self.cfg.mcdd:
            shape = (count, max(self.cfg.overlay_len, 1), NH_LAGS)
        else:
            shape = (count, self.cfg.branches)
        self.sum_re = np.zeros(shape, dtype=np.int64)
        self.sum_im = np.zeros(shape, dtype=np.int64)
        self.roles = {name: np.zeros(count, dtype=np.int64) for name in ("centre", "lower", "upper")}
        self.role_seen = {name: np.zeros(count, dtype=bool) for name in ("centre", "lower", "upper")}
        self.role_index = {"centre": {}, "lower": {}, "upper": {}}
        grouped = {}
        for cell, i in self.tap_index.items():
            plane, b, point = cell
            self.role_index["centre"].setdefault(cell, i)
            grouped.setdefault((plane, b), []).append((i, point))
        self.by_frame = {key: (np.array([i for i, _ in items], dtype=np.int64),
                               np.array([a for _, a in items], dtype=np.int64)) for key, items in grouped.items()}
        for i, cell in enumerate(self.candidates):
            if cell is None:
                continue
            plane, b, point = cell
            if b - self.cfg.nsub >= 0:
                self.role_index["lower"].setdefault((plane, b - self.cfg.nsub, point), i)
            if b + self.cfg.nsub < self.cfg.bins:
                self.role_index["upper"].setdefault((plane, b + self.cfg.nsub, point), i)

    # tap
    def frame(self, re, im, idx, exp, p, plane, b, offset):
        """Centre outputs of one engine frame (cells in stream order, natural index idx)."""
        cfg = self.cfg
        wanted = self.by_frame.get((plane, b))
        if wanted is None:
            return
        cands, points = wanted
        keep = (points - cfg.win_start) % cfg.n < cfg.window
        if not np.any(keep):
            return
        cands, points = cands[keep], points[keep]
        position = np.empty(cfg.n, dtype=np.int64)
        position[np.asarray(idx, dtype=np.int64)] = np.arange(len(idx))
        where = position[(points + offset) % cfg.n]
        order = np.argsort(where, kind="stable")
        cands, where = cands[order], where[order]
        shift = exp - cfg.prev_exp
        vr = np.clip(det.rs_array(np.asarray(re, dtype=np.int64)[where], shift), -32768, 32767)
        vi = np.clip(det.rs_array(np.asarray(im, dtype=np.int64)[where], shift), -32768, 32767)
        self.outputs(cands, vr, vi, p)

    def outputs(self, cands, vr, vi, p):
        """Lag products of centre outputs y(p) of the given candidates."""
        cfg = self.cfg
        cands = np.asarray(cands, dtype=np.int64)
        self.tapped += len(cands)
        self.has_data[cands] = True
        depth = self.hist_re.shape[1]
        lags = NH_LAGS if cfg.mcdd else cfg.branches
        for m in range(1, lags + 1):
            if p - m < 0:
                continue
            slot = (p - m) % depth
            pr, pi = self.hist_re[cands, slot], self.hist_im[cands, slot]
            zr = vr * pr + vi * pi
            zi = vi * pr - vr * pi
            if cfg.mcdd:
                q = p % cfg.overlay_len
                target = (cands, q, m - 1)
            else:
                target = (cands, m - 1)
            sr, sat_r = sat_array(self.sum_re[target] + shift_down(zr, cfg.lag_shift), 32)
            si, sat_i = sat_array(self.sum_im[target] + shift_down(zi, cfg.lag_shift), 32)
            self.sum_re[target] = sr
            self.sum_im[target] = si
            self.lag_sat |= sat_r or sat_i
        slot = p % depth
        self.hist_re[cands, slot] = vr
        self.hist_im[cands, slot] = vi

    def writebacks(self, value, point, b, plane):
        """Final-pass write-back stream of one frame: statistics of the three roles."""
        for role in ("centre", "lower", "upper"):
            index = self.role_index[role]
            for v, a in zip(np.asarray(value).tolist(), np.asarray(point).tolist()):
                i = index.get((plane, b, a))
                if i is not None:
                    self.roles[role][i] = v
                    self.role_seen[role][i] = True

    # combination
    def dft(self, x_re, x_im, points):
        """Exact DFT with the twiddle table, then the 32-bit clip of Ur and Ui."""
        count = len(x_re)
        k = np.arange(points)
        j = np.arange(count)
        n = (np.outer(j, k) * (32 // points)) % 32
        c, s = TWIDDLE_C[n], TWIDDLE_S[n]
        xr = [int(v) for v in x_re]
        xi = [int(v) for v in x_im]
        powers = []
        for kk in range(points):
            re = sum(xr[jj] * int(c[jj, kk]) + xi[jj] * int(s[jj, kk]) for jj in range(count))
            im = sum(xi[jj] * int(c[jj, kk]) - xr[jj] * int(s[jj, kk]) for jj in range(count))
            ur = det.sat_s(det.rs(re, -18), 32)
            ui = det.sat_s(det.rs(im, -18), 32)
            self.dft_sat |= ur != det.rs(re, -18) or ui != det.rs(im, -18)
            powers.append(ur * ur + ui * ui)
        return powers

    def combine(self, i):
        cfg = self.cfg
        if not cfg.mcdd:
            powers = self.dft(self.sum_re[i], self.sum_im[i], FFT_POINTS)
            stat = max(powers)
            return stat, 0, powers.index(stat), 0
        length = cfg.overlay_len
        signs = [1 - 2 * ((cfg.overlay >> (q % length)) & 1) for q in range(length)]
        scores = []
        for phase in range(length):
            x_re, x_im = [], []
            for m in range(1, NH_LAGS + 1):
                total_re = total_im = 0
                for q in range(length):
                    weight = signs[(q + phase) % length] * signs[(q + phase - m) % length]
                    total_re += weight * int(self.sum_re[i, q, m - 1])
                    total_im += weight * int(self.sum_im[i, q, m - 1])
                for total, out in ((total_re, x_re), (total_im, x_im)):
                    value = det.rs(total, -4)
                    clipped = det.sat_s(value, 32)
                    self.dft_sat |= clipped != value
                    out.append(clipped)
            powers = self.dft(x_re, x_im, 32)
            score = max(powers)
            scores.append((score, powers.index(score)))
        best = max(range(length), key=lambda phase: (scores[phase][0], -phase))
        others = [scores[phase][0] for phase in range(length) if phase != best]
        return scores[best][0], max(others) if others else 0, scores[best][1], best

    def finish(self):
        self.results = []
        for i, cell in enumerate(self.candidates):
            result = CandidateResult()
            if cell is not None and self.has_data[i]:
                result.data = True
                result.stat, result.next, result.k, result.phase = self.combine(i)
                result.centre, result.lower, result.upper = (int(self.roles[r][i]) for r in ("centre", "lower", "upper"))
                result.centre_seen, result.lower_seen, result.upper_seen = (
                    bool(self.role_seen[r][i]) for r in ("centre", "lower", "upper"))
                if not self.cfg.mcdd:
                    result.amb_lo = result.lower_seen and result.centre_seen and result.lower > result.centre
                    result.amb_hi = result.upper_seen and result.centre_seen and result.upper > result.centre
            self.results.append(result)
        return self.results

    def best(self):
        best = None
        for i, result in enumerate(self.results):
            if result.data and (best is None or result.stat > self.results[best].stat):
                best = i
        return best

    def report_words(self):
        """Report words 28 to 31."""
        i = self.best()
        if i is None:
            return [0, 0, 0, 0]
        result = self.results[i]
        plane, b, point = self.candidates[i]
        w29 = (point | b << 16 | plane << 24 | i << 32 | result.k << 40 | result.phase << 48 | 1 << 56
               | int(result.amb_lo) << 57 | int(result.amb_hi) << 58 | int(self.lag_sat) << 59
               | int(self.dft_sat) << 60 | self.cfg.detector << 61)
        if self.cfg.mcdd:
            return [result.stat & MASK64, w29, result.next & MASK64, result.margin & MASK64]
        with_data = sum(1 for r in self.results if r.data)
        return [result.stat & MASK64, w29, result.lower | result.upper << 32, result.centre | with_data << 32]


def confirm(desc, engine_run, job_result, lag_shift, table=(), peaks=()):
    """Confirmation of a GPCDD or MCDD job whose engine frames and write-backs are given."""
    cfg = GpcConfig.from_descriptor(desc, lag_shift)
    unit = Confirmation(cfg, latch_candidates(cfg, table, peaks))
    det_cfg = det.DetConfig.from_descriptor(desc)
    for block, b, out in engine_run.frames:
        unit.frame(out.re, out.im, out.idx, out.exp, block.pass_index, block.plane, b,
                   det.offset(det_cfg, b, block.pass_index))
    for wb in job_result.writebacks:
        if wb.final:
            unit.writebacks(wb.value, wb.point, wb.bin, wb.plane)
    unit.finish()
    return unit


def run(desc, i_codes, q_codes, lag_shift, table=(), peaks=(), l2c_sel=cgen.L2C_BOTH):
    """Bit-accurate GPCDD or MCDD job: the PCND job result with report words 28 to 31."""
    from . import job

    engine_run = job.engine(desc, i_codes, q_codes, l2c_sel)
    result = job.accumulate(desc, engine_run, keep_writebacks=True)
    unit = confirm(desc, engine_run, result, lag_shift, table, peaks)
    result.report[28:32] = unit.report_words()
    result.confirmation = unit
    return result


def det_scale(job):
    """DET_SCALE of a confirmation job: PCND grid scaling with the tap outputs near 2^11 rms."""
    samples = job.p * job.spp_exact()
    grid = firmware.default_det_scale(firmware.DET_PCND, job.n, samples, job.passes)
    level = firmware.noise_bits(job.n, samples)
    prev_exp = min(31, max(-32, int(np.ceil(level)) - firmware.PREV_NOISE_BITS))
    return (grid & ~0x3F00) | (prev_exp & 0x3F) << 8


def descriptor(job, branches=2, cand_n=1, cand_src=0):
    """Descriptor words of a model Job with the confirmation fields."""
    if job.det_scale is None:
        job.det_scale = det_scale(job)
    return with_fields(job.descriptor(), gpc_m=branches, cand_n=cand_n, cand_src=cand_src)

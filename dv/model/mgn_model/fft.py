"""Bit-accurate correlation engine: radix-2^2 frames, spectrum stores, rotation and product."""
import math
from dataclasses import dataclass, field

import numpy as np

DATA_MAX = 32767
DATA_MIN = -32768
EXP_MIN = -32
EXP_MAX = 31
TABLE_SIZE = 8192
QUARTER = 2048


def twiddle_table():
    # entries 0 to 7 round to 32768, which Q1.15 cannot hold
    return [min(DATA_MAX, int(round(32768.0 * math.cos(2.0 * math.pi * i / TABLE_SIZE)))) for i in range(QUARTER + 1)]


QC = twiddle_table()


def twiddle(j, inverse):
    """Q1.15 twiddle of table index j (8192ths of a turn)."""
    quadrant = j >> 11
    i = j % QUARTER
    if quadrant == 0:
        cos, sin = QC[i], QC[QUARTER - i]
    elif quadrant == 1:
        cos, sin = -QC[QUARTER - i], QC[i]
    elif quadrant == 2:
        cos, sin = -QC[i], -QC[QUARTER - i]
    else:
        raise ValueError(f"twiddle index {j} in quadrant 3")
    return cos, (sin if inverse else -sin)


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def round_shift(values, k):
    """Round half up by k bits on exact integers."""
    if k == 0:
        return values
    return (values + (1 << (k - 1))) >> k


def saturate(re, im):
    """Clamp both parts; returns the parts and the number of clamped complex values."""
    re_sat = np.clip(re, DATA_MIN, DATA_MAX)
    im_sat = np.clip(im, DATA_MIN, DATA_MAX)
    clamped = int(np.count_nonzero((re_sat != re) | (im_sat != im)))
    return re_sat, im_sat, clamped


def complex_round(a, b, c, d):
    """(a + jb)(c + jd), rounded by 15 bits and saturated."""
    re = round_shift(a * c - b * d, 15)
    im = round_shift(a * d + b * c, 15)
    return saturate(re, im)


def entry_stage(log2n):
    return log2n - 1


def twiddle_exponents(log2n, stage):
    """Twiddle exponent m and size M after a stage, or None where no multiplier sits."""
    n = 1 << log2n
    p = np.arange(n, dtype=np.int64)
    entry = entry_stage(log2n)
    if stage == 0:
        return None
    if stage == entry and log2n % 2 == 1:
        m = np.where((p >> stage) & 1, p % (n // 2), 0)
        return m, n
    if stage % 2 == 0 and stage != entry:
        q = (p >> stage) % 4
        i = p % (1 << stage)
        m = i * np.array([0, 2, 1, 3], dtype=np.int64)[q]
        return m, 4 << stage
    return None


@dataclass
class FrameResult:
    re: np.ndarray
    im: np.ndarray
    saturations: int


@dataclass
class _Twiddles:
    cache: dict = field(default_factory=dict)

    def get(self, log2n, stage, inverse):
        key = (log2n, stage, inverse)
        if key not in self.cache:
            found = twiddle_exponents(log2n, stage)
            if found is None:
                self.cache[key] = None
            else:
                m, size = found
                j = m * (TABLE_SIZE // size)
                cos_sin = np.array([twiddle(int(x), inverse) for x in range(6144)], dtype=np.int64)
                self.cache[key] = (m != 0, cos_sin[j, 0], cos_sin[j, 1])
        return self.cache[key]


_TWIDDLES = _Twiddles()


def frames(re, im, log2n, schedule, inverse):
    """Pipeline frames on natural-order input, one frame per row.

    Returns the outputs in position order (position t holds bin rev(t)) and, per
    frame, the saturation count of the stages and twiddle multipliers.
    """
    n = 1 << log2n
    y_re = np.array(re, dtype=np.int64).reshape(-1, n)
    y_im = np.array(im, dtype=np.int64).reshape(-1, n)
    rows = y_re.shape[0]
    entry = entry_stage(log2n)
    saturations = np.zeros(rows, dtype=np.int64)

    for stage in range(entry, -1, -1):
        span = 1 << stage

        # trivial rotation inside a group: positions with bits s+1 and s set
        if stage % 2 == 0 and stage != entry:
            view_re = y_re.reshape(rows, -1, 4, span)
            view_im = y_im.reshape(rows, -1, 4, span)
            a = view_re[:, :, 3, :].copy()
            b = view_im[:, :, 3, :].copy()
            if inverse:
                view_re[:, :, 3, :], view_im[:, :, 3, :] = -b, a
            else:
                view_re[:, :, 3, :], view_im[:, :, 3, :] = b, -a

        # butterfly, scaling and saturation
        pair_re = y_re.reshape(rows, -1, 2, span)
        pair_im = y_im.reshape(rows, -1, 2, span)
        new_re = np.stack([pair_re[:, :, 0] + pair_re[:, :, 1], pair_re[:, :, 0] - pair_re[:, :, 1]], axis=2)
        new_im = np.stack([pair_im[:, :, 0] + pair_im[:, :, 1], pair_im[:, :, 0] - pair_im[:, :, 1]], axis=2)
        if (schedule >> stage) & 1:
            new_re = (new_re + 1) >> 1
            new_im = (new_im + 1) >> 1
        new_re = new_re.reshape(rows, n)
        new_im = new_im.reshape(rows, n)
        y_re = np.clip(new_re, DATA_MIN, DATA_MAX)
        y_im = np.clip(new_im, DATA_MIN, DATA_MAX)
        saturations += np.count_nonzero((y_re != new_re) | (y_im != new_im), axis=1)

        # twiddle
        found = _TWIDDLES.get(log2n, stage, inverse)
        if found is not None:
            active, cos, sin = found
            t_re = round_shift(y_re * cos - y_im * sin, 15)
            t_im = round_shift(y_re * sin + y_im * cos, 15)
            s_re = np.clip(t_re, DATA_MIN, DATA_MAX)
            s_im = np.clip(t_im, DATA_MIN, DATA_MAX)
            saturations += np.count_nonzero(((s_re != t_re) | (s_im != t_im)) & active, axis=1)
            y_re = np.where(active, s_re, y_re)
            y_im = np.where(active, s_im, y_im)

    return y_re, y_im, saturations


def frame(re, im, log2n, schedule, inverse):
    """One pipeline frame; see frames()."""
    y_re, y_im, saturations = frames(re, im, log2n, schedule, inverse)
    return FrameResult(y_re[0], y_im[0], int(saturations[0]))


def schedule_halvings(schedule, log2n):
    return bin(schedule & ((1 << log2n) - 1)).count("1")


def natural(result, log2n):
    """Output of a frame in natural bin order."""
    index = bit_reverse(np.arange(1 << log2n), log2n)
    return result.re[index], result.im[index]


def frame_maximum(re, im):
    """15-bit OR of v XOR (v >> 15) over both parts, and the normalization shift."""
    word = 0
    for part in (np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)):
        folded = part ^ (part >> 15)
        word |= int(np.bitwise_or.reduce(folded)) if len(folded) else 0
    return word, 15 - word.bit_length()


def clamp_exponent(value):
    clamped = min(max(value, EXP_MIN), EXP_MAX)
    return clamped, int(clamped != value)


@dataclass
class CodeSpectrum:
    re: np.ndarray
    im: np.ndarray
    exp: int
    saturations: int


@dataclass
class SignalSpectrum:
    re: np.ndarray
    im: np.ndarray
    shift: int
    exp: int
    saturations: int


@dataclass
class InverseFrame:
    """One output frame: cells in output position order with their natural index."""

    re: np.ndarray
    im: np.ndarray
    idx: np.ndarray
    exp: int
    exp_raw: int
    saturations: int
    rot: int


def code_frame(re, im, block_exp, log2n, scale):
    """Code block to the stored conjugate spectrum (natural order) and its exponent."""
    schedule = scale & 0xFFFF
    result = frame(re, im, log2n, schedule, inverse=False)
    c_re, c_im = natural(result, log2n)
    c_re2, c_im2, count = saturate(c_re, -c_im)
    exp = block_exp + schedule_halvings(schedule, log2n)
    return CodeSpectrum(c_re2, c_im2, exp, result.saturations + count)


def forward_frame(re, im, block_exp, log2n, scale):
    """Data block to the signal spectrum store (natural order), its shift and exponent."""
    schedule = scale & 0xFFFF
    result = frame(re, im, log2n, schedule, inverse=False)
    x_re, x_im = natural(result, log2n)
    _, shift = frame_maximum(x_re, x_im)
    exp = block_exp + schedule_halvings(schedule, log2n)
    return SignalSpectrum(x_re, x_im, shift, exp, result.saturations)


def rotation(rot_first, rot_step, r, log2n):
    """Rotation of inverse frame r, both fields 16-bit signed, modulo N."""
    first = rot_first - 0x10000 if rot_first & 0x8000 else rot_first
    step = rot_step - 0x10000 if rot_step & 0x8000 else rot_step
    return (first + r * step) & ((1 << log2n) - 1)


def inverse_frame(signal, code, rot, log2n, scale):
    """Rotated signal spectrum times the code spectrum, through the inverse transform."""
    n = 1 << log2n
    schedule = (scale >> 16) & 0xFFFF
    k = np.arange(n, dtype=np.int64)
    source = (k + rot) % n
    x_re = signal.re[source] << signal.shift
    x_im = signal.im[source] << signal.shift
    y_re, y_im, count = complex_round(x_re, x_im, code.re, code.im)
    result = frame(y_re, y_im, log2n, schedule, inverse=True)
    e_y = (signal.exp - signal.shift) + code.exp + 15
    e_out = e_y + schedule_halvings(schedule, log2n)
    exp, clamp = clamp_exponent(e_out)
    idx = bit_reverse(np.arange(n), log2n)
    return InverseFrame(result.re, result.im, idx, exp, e_out, result.saturations + count + clamp, rot)


def forward_frames(blocks_re, blocks_im, block_exps, log2n, scale, excised=None):
    """forward_frame() for several blocks at once (one block per row).

    Natural indices set in ``excised`` are stored as zero and count as zero in the maximum.
    """
    schedule = scale & 0xFFFF
    out_re, out_im, saturations = frames(blocks_re, blocks_im, log2n, schedule, inverse=False)
    index = bit_reverse(np.arange(1 << log2n), log2n)
    x_re, x_im = out_re[:, index], out_im[:, index]
    if excised is not None:
        x_re = np.where(excised, 0, x_re)
        x_im = np.where(excised, 0, x_im)
    folded = np.bitwise_or.reduce((x_re ^ (x_re >> 15)) | (x_im ^ (x_im >> 15)), axis=1)
    halvings = schedule_halvings(schedule, log2n)
    spectra = []
    for row, exp in enumerate(block_exps):
        shift = 15 - int(folded[row]).bit_length()
        spectra.append(SignalSpectrum(x_re[row], x_im[row], shift, exp + halvings, int(saturations[row])))
    return spectra


def inverse_frames(signals, code, rows, log2n, scale):
    """inverse_frame() for several (signal, rotation) rows at once."""
    n = 1 << log2n
    k = np.arange(n, dtype=np.int64)
    rotations = np.array([rot for _, rot in rows], dtype=np.int64)
    source = (k[None, :] + rotations[:, None]) % n
    x_re = np.stack([signals[i].re << signals[i].shift for i, _ in rows])
    x_im = np.stack([signals[i].im << signals[i].shift for i, _ in rows])
    x_re = np.take_along_axis(x_re, source, axis=1)
    x_im = np.take_along_axis(x_im, source, axis=1)
    return inverse_rows(x_re, x_im, code.re, code.im, [(signals[i], code, rot) for i, rot in rows], log2n, scale)


def code_frames(blocks_re, blocks_im, block_exp, log2n, scale):
    """code_frame() for several code blocks at once (one block per row)."""
    schedule = scale & 0xFFFF
    out_re, out_im, saturations = frames(blocks_re, blocks_im, log2n, schedule, inverse=False)
    index = bit_reverse(np.arange(1 << log2n), log2n)
    c_re, c_im = out_re[:, index], -out_im[:, index]
    c_re2 = np.clip(c_re, DATA_MIN, DATA_MAX)
    c_im2 = np.clip(c_im, DATA_MIN, DATA_MAX)
    clamped = np.count_nonzero((c_re2 != c_re) | (c_im2 != c_im), axis=1)
    exp = block_exp + schedule_halvings(schedule, log2n)
    return [CodeSpectrum(c_re2[row], c_im2[row], exp, int(saturations[row] + clamped[row]))
            for row in range(len(c_re))]


def inverse_frames_paired(signals, codes, log2n, scale):
    """Unrotated inverse frames of signal i with code spectrum i, for equal-length lists."""
    x_re = np.stack([signal.re << signal.shift for signal in signals])
    x_im = np.stack([signal.im << signal.shift for signal in signals])
    c_re = np.stack([code.re for code in codes])
    c_im = np.stack([code.im for code in codes])
    return inverse_rows(x_re, x_im, c_re, c_im, [(signal, code, 0) for signal, code in zip(signals, codes)],
                        log2n, scale)


def inverse_rows(x_re, x_im, c_re, c_im, terms, log2n, scale):
    """Stacked shifted signal spectra times code spectra, through the inverse transform; terms holds the
    (signal, code, rotation) of each row."""
    n = 1 << log2n
    schedule = (scale >> 16) & 0xFFFF
    y_re = round_shift(x_re * c_re - x_im * c_im, 15)
    y_im = round_shift(x_re * c_im + x_im * c_re, 15)
    s_re = np.clip(y_re, DATA_MIN, DATA_MAX)
    s_im = np.clip(y_im, DATA_MIN, DATA_MAX)
    product_sat = np.count_nonzero((s_re != y_re) | (s_im != y_im), axis=1)
    out_re, out_im, stage_sat = frames(s_re, s_im, log2n, schedule, inverse=True)
    halvings = schedule_halvings(schedule, log2n)
    idx = bit_reverse(np.arange(n), log2n)
    result = []
    for row, (signal, code, rot) in enumerate(terms):
        e_out = (signal.exp - signal.shift) + code.exp + 15 + halvings
        exp, clamp = clamp_exponent(e_out)
        saturations = int(stage_sat[row] + product_sat[row] + clamp)
        result.append(InverseFrame(out_re[row], out_im[row], idx, exp, e_out, saturations, int(rot)))
    return result

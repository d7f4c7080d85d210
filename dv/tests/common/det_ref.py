"""Grid accumulation reference, written from doc/det.rst."""
import math
from dataclasses import dataclass, field

MODE_COH = 0
MODE_PCND = 1
MODE_PCDD = 2

DW_CTRL = 0
DW_GRID = 1
DW_ROT = 2
DW_PASS = 3
DW_WINDOW = 4
DW_TICK_LO = 5
DW_TICK_HI = 6
DW_SPP_LO = 7
DW_SPP_HI = 8
DW_CARR_FREQ = 10
DW_SUB_FREQ = 13
DW_ROT_FREQ = 14
DW_CODE_SLIP = 15
DW_DET_SCALE = 27
DW_THRESH = 28
DW_EXCL = 30
DW_SUB_SLIP = 31


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def round_shift(value, shift):
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> (-shift)


def clip_signed(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high), not low <= value <= high


def clip_unsigned(value, width):
    high = (1 << width) - 1
    return min(max(value, 0), high), not 0 <= value <= high


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


@dataclass
class Job:
    log2n: int = 8
    detector: int = MODE_PCND
    dump: bool = False
    nrot: int = 1
    nsub: int = 1
    planes: int = 1
    passes: int = 1
    prefilter: int = 1
    rot_first: int = 0
    rot_step: int = 0
    win_start: int = 0
    win_len: int = 0
    code_slip: int = 0
    sub_slip: int = 0
    ref_exp: int = 0
    prev_exp: int = 0
    stat_shift: int = 0
    excl_points: int = 0
    excl_bins: int = 0
    rate: int = 2
    start_tick: int = 0
    spp: int = 0
    carr_freq: int = 0
    sub_freq: int = 0
    rot_freq: int = 0
    thresh: int = 0
    tag: int = 0
    pcdd_real: bool = False

    @property
    def points(self):
        return 1 << self.log2n

    @property
    def bins(self):
        return self.nrot * self.nsub

    @property
    def window(self):
        return self.win_len if self.win_len else self.points

    @property
    def mode(self):
        if self.detector == 0:
            return MODE_COH
        if self.detector == 2:
            return MODE_PCDD
        return MODE_PCND

    def descriptor_words(self):
        words = [0] * 32
        words[DW_CTRL] = ((self.rate << 3) | (self.detector << 5) | (int(self.dump) << 8)
                          | (int(self.pcdd_real) << 11) | (self.log2n << 12) | (self.tag << 24))
        words[DW_GRID] = self.nrot | (self.nsub << 8) | (self.planes << 16)
        words[DW_ROT] = (self.rot_first & 0xFFFF) | ((self.rot_step & 0xFFFF) << 16)
        words[DW_PASS] = self.passes | (self.prefilter << 16)
        words[DW_WINDOW] = self.win_start | (self.win_len << 16)
        words[DW_TICK_LO] = self.start_tick & 0xFFFFFFFF
        words[DW_TICK_HI] = self.start_tick >> 32
        words[DW_SPP_LO] = self.spp & 0xFFFFFFFF
        words[DW_SPP_HI] = self.spp >> 32
        words[DW_CARR_FREQ] = self.carr_freq & 0xFFFFFFFF
        words[DW_SUB_FREQ] = self.sub_freq & 0xFFFFFFFF
        words[DW_ROT_FREQ] = self.rot_freq & 0xFFFFFFFF
        words[DW_CODE_SLIP] = self.code_slip & 0xFFFFFFFF
        words[DW_SUB_SLIP] = self.sub_slip & 0xFFFFFFFF
        words[DW_DET_SCALE] = ((self.ref_exp & 0xFF) | ((self.prev_exp & 63) << 8)
                               | (self.stat_shift << 16))
        words[DW_THRESH] = self.thresh
        words[DW_EXCL] = self.excl_points | (self.excl_bins << 16)
        return words

    def descriptor(self):
        value = 0
        for index, word in enumerate(self.descriptor_words()):
            value |= word << (32 * index)
        return value

    # geometry
    def rotation(self, row):
        return self.rot_first + row * self.rot_step

    def slip(self, bin_index):
        row, sub = divmod(bin_index, self.nsub)
        return self.rotation(row) * self.code_slip + sub * self.sub_slip

    def offset(self, bin_index, pass_index):
        return math.floor((pass_index * self.slip(bin_index) + (1 << 23)) / (1 << 24)) % self.points

    def window_index(self, point):
        return (point - self.win_start) % self.points

    def slot(self, plane, bin_index, index):
        half = self.points // 2
        base = (plane * self.bins + bin_index) * self.window
        if self.window <= half:
            return base + index
        pairs = self.window - half
        odd = base & 1
        if index < pairs:
            return base + odd + 2 * index
        if index >= half:
            return base + odd + 2 * (index - half) + 1
        single = index - pairs
        if odd and single == 0:
            return base
        return base + 2 * pairs + single


@dataclass
class Frame:
    pass_index: int
    plane: int
    bin_index: int
    exp: int
    cells: list  # (re, im) in natural order
    last_pass: bool = False
    last: bool = False

    def stream(self, log2n):
        """(index, re, im) in bit-reversed output order."""
        return [(bit_reverse(q, log2n), *self.cells[bit_reverse(q, log2n)]) for q in range(1 << log2n)]


@dataclass
class Cell:
    sum_re: int = 0
    sum_im: int = 0
    prev_re: int = 0
    prev_im: int = 0


@dataclass
class GridResult:
    writebacks: list = field(default_factory=list)  # (value, point, bin, plane, final)
    sat_count: int = 0
    frames: int = 0
    passes_done: int = 0


def near(job, plane_a, bin_a, point_a, plane_b, bin_b, point_b):
    """Two cells in one exclusion zone: one plane, bins and points (circularly) within the job's limits."""
    if plane_a != plane_b or abs(bin_a - bin_b) > job.excl_bins:
        return False
    ahead = (point_a - point_b) % job.points
    behind = (point_b - point_a) % job.points
    return min(ahead, behind) <= job.excl_points


class Grid:
    def __init__(self, job):
        self.job = job
        self.cells = {}
        self.result = GridResult()

    def statistic(self, cell):
        mode = self.job.mode
        if mode == MODE_COH:
            value = (cell.sum_re ** 2 + cell.sum_im ** 2) >> self.job.stat_shift
            return min(value, 0xFFFFFFFF)
        if mode == MODE_PCND:
            return cell.sum_re
        if self.job.pcdd_real:
            return cell.sum_re + (1 << 31)
        return math.isqrt(cell.sum_re ** 2 + cell.sum_im ** 2)

    def update(self, cell, re, im, exp, pass_index):
        job = self.job
        mode = job.mode
        clipped = False
        if mode == MODE_COH:
            term_re, clip_re = clip_signed(round_shift(re, exp - job.ref_exp), 32)
            term_im, clip_im = clip_signed(round_shift(im, exp - job.ref_exp), 32)
            clipped = clip_re or clip_im
            if pass_index == 0:
                cell.sum_re, cell.sum_im = term_re, term_im
            else:
                cell.sum_re, clip_re = clip_signed(cell.sum_re + term_re, 32)
                cell.sum_im, clip_im = clip_signed(cell.sum_im + term_im, 32)
                clipped |= clip_re or clip_im
        elif mode == MODE_PCND:
            term, clipped = clip_unsigned(round_shift(re * re + im * im, 2 * exp - job.ref_exp), 32)
            if pass_index == 0:
                cell.sum_re = term
            else:
                cell.sum_re, clip = clip_unsigned(cell.sum_re + term, 32)
                clipped |= clip
            cell.sum_im = 0 if pass_index == 0 else cell.sum_im
        else:
            if pass_index == 0:
                cell.sum_re, cell.sum_im = 0, 0
            else:
                vr, vi = cell.prev_re, cell.prev_im
                shift = exp + job.prev_exp - job.ref_exp
                term_re, clip_re = clip_signed(round_shift(re * vr + im * vi, shift), 32)
                term_im, clip_im = clip_signed(round_shift(im * vr - re * vi, shift), 32)
                clipped = clip_re or clip_im
                if pass_index == 1:
                    cell.sum_re, cell.sum_im = term_re, term_im
                else:
                    cell.sum_re, clip_re = clip_signed(cell.sum_re + term_re, 32)
                    cell.sum_im, clip_im = clip_signed(cell.sum_im + term_im, 32)
                    clipped |= clip_re or clip_im
            cell.prev_re, clip_re = clip_signed(round_shift(re, exp - job.prev_exp), 16)
            cell.prev_im, clip_im = clip_signed(round_shift(im, exp - job.prev_exp), 16)
            clipped |= clip_re or clip_im
        return clipped

    def frame(self, frame):
        job = self.job
        offset = job.offset(frame.bin_index, frame.pass_index)
        for index, re, im in frame.stream(job.log2n):
            point = (index - offset) % job.points
            window_index = job.window_index(point)
            if window_index >= job.window:
                continue
            key = (frame.plane, frame.bin_index, window_index)
            cell = self.cells.setdefault(key, Cell())
            if self.update(cell, re, im, frame.exp, frame.pass_index):
                self.result.sat_count = min(self.result.sat_count + 1, 0xFFFFFFFF)
            self.result.writebacks.append(
                (self.statistic(cell), point, frame.bin_index, frame.plane, frame.last_pass))
        self.result.frames += 1
        if frame.plane == job.planes - 1 and frame.bin_index == job.bins - 1:
            self.result.passes_done += 1

    def dump(self):
        job = self.job
        words = []
        for plane in range(job.planes):
            for bin_index in range(job.bins):
                for index in range(job.window):
                    cell = self.cells.get((plane, bin_index, index))
                    if cell is None:
                        words.append(None)
                    elif job.mode == MODE_PCND:
                        words.append(cell.sum_re & 0xFFFFFFFF)
                    else:
                        words.append(((cell.sum_im & 0xFFFFFFFF) << 32) | (cell.sum_re & 0xFFFFFFFF))
        return words

    def near(self, plane_a, bin_a, point_a, plane_b, bin_b, point_b):
        return near(self.job, plane_a, bin_a, point_a, plane_b, bin_b, point_b)

    def zone_values(self, plane, bin_index, point):
        job = self.job
        values = []
        for other_bin in range(max(0, bin_index - job.excl_bins), min(job.bins - 1, bin_index + job.excl_bins) + 1):
            for index in range(job.window):
                other_point = (job.win_start + index) % job.points
                if self.near(plane, bin_index, point, plane, other_bin, other_point):
                    values.append(self.statistic(self.cells[(plane, other_bin, index)]))
        return values

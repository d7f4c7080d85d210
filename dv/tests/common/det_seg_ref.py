"""Segment sums of long-code jobs, written from the Segmented jobs section of doc/det.rst."""
from dataclasses import dataclass, field

from det_ref import (DW_CTRL, DW_DET_SCALE, Cell, Grid, GridResult, Job, bit_reverse,
                     clip_signed, round_shift)

CTRL_SEGMENT = 10
CTRL_SEGMENTS_LSB = 16


@dataclass
class SegJob(Job):
    segments: int = 2
    seg_exp: int = 0

    @property
    def half(self):
        return self.points // 2

    @property
    def rows(self):
        return self.win_len // self.half

    @property
    def row_first(self):
        return self.win_start // self.half

    @property
    def window(self):
        return self.win_len

    @property
    def code_points(self):
        return self.segments * self.half

    def kept_rows(self):
        """(q, rho) of every kept row."""
        return [(q, (self.row_first + q) % self.segments) for q in range(self.rows)]

    def descriptor_words(self):
        words = super().descriptor_words()
        words[DW_CTRL] |= (1 << CTRL_SEGMENT) | (self.segments << CTRL_SEGMENTS_LSB)
        words[DW_DET_SCALE] |= (self.seg_exp & 0xFF) << 24
        return words


@dataclass
class SegFrame:
    pass_index: int
    plane: int
    bin_index: int
    seg: int
    row: int
    exp: int
    cells: list  # (re, im) in natural order, N of them
    last_pass: bool = False
    last: bool = False

    def stream(self, log2n):
        return [(bit_reverse(q, log2n), *self.cells[bit_reverse(q, log2n)]) for q in range(1 << log2n)]


@dataclass
class SegCell(Cell):
    seg_re: int = 0
    seg_im: int = 0


def seg_frames(job, rng, amplitude=2000, exp_choices=(0,)):
    """Inverse frames in the order wipe sends their data blocks: pass, plane, segment, row, bin."""
    frames = []
    for pass_index in range(job.passes):
        for plane in range(job.planes):
            for seg in range(job.segments):
                exp = rng.choice(exp_choices)
                for _, row in job.kept_rows():
                    for bin_index in range(job.bins):
                        cells = [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
                                 for _ in range(job.points)]
                        frames.append(SegFrame(pass_index, plane, bin_index, seg, row, exp, cells,
                                               last_pass=pass_index == job.passes - 1))
    frames[-1].last = True
    return frames


class SegGrid(Grid):
    def __init__(self, job):
        super().__init__(job)
        self.result = GridResult()

    def frame(self, frame):
        job = self.job
        q = (frame.row - job.row_first) % job.segments
        period_end = frame.seg == job.segments - 1
        for index, re, im in frame.stream(job.log2n):
            if index >= job.half:
                continue
            c = q * job.half + index
            key = (frame.plane, frame.bin_index, c)
            cell = self.cells.setdefault(key, SegCell())
            shift = frame.exp - job.seg_exp
            u_re, clip_a = clip_signed(round_shift(re, shift), 32)
            u_im, clip_b = clip_signed(round_shift(im, shift), 32)
            clipped = clip_a or clip_b
            if frame.seg == 0:
                cell.seg_re, cell.seg_im = u_re, u_im
            else:
                cell.seg_re, clip_a = clip_signed(cell.seg_re + u_re, 32)
                cell.seg_im, clip_b = clip_signed(cell.seg_im + u_im, 32)
                clipped |= clip_a or clip_b
            if period_end:
                y_re, clip_a = clip_signed(cell.seg_re, 16)
                y_im, clip_b = clip_signed(cell.seg_im, 16)
                clipped |= clip_a or clip_b
                clipped |= self.update(cell, y_re, y_im, job.seg_exp, frame.pass_index)
            if clipped:
                self.result.sat_count = min(self.result.sat_count + 1, 0xFFFFFFFF)
            if period_end:
                self.result.writebacks.append(
                    (self.statistic(cell), c, frame.bin_index, frame.plane, frame.last_pass))
        self.result.frames += 1
        if (period_end and q == job.rows - 1 and frame.plane == job.planes - 1
                and frame.bin_index == job.bins - 1):
            self.result.passes_done += 1

    def zone_values(self, plane, bin_index, point):
        """point is the window index c of the peak; distances are taken modulo S x H."""
        job = self.job
        values = []
        for other_bin in range(max(0, bin_index - job.excl_bins),
                               min(job.bins - 1, bin_index + job.excl_bins) + 1):
            for c in range(job.window):
                ahead = (c - point) % job.code_points
                behind = (point - c) % job.code_points
                if min(ahead, behind) <= job.excl_points:
                    values.append(self.statistic(self.cells[(plane, other_bin, c)]))
        return values

    def store_words(self, plane, bin_index, c):
        """(real store word, imaginary store word, previous store low half) of one cell."""
        cell = self.cells[(plane, bin_index, c)]
        real = ((cell.seg_re & 0xFFFFFFFF) << 32) | (cell.sum_re & 0xFFFFFFFF)
        imag = ((cell.seg_im & 0xFFFFFFFF) << 32) | (cell.sum_im & 0xFFFFFFFF)
        prev = ((cell.prev_im & 0xFFFF) << 16) | (cell.prev_re & 0xFFFF)
        return real, imag, prev

    def word_index(self, plane, bin_index, c):
        job = self.job
        q, tau = divmod(c, job.half)
        return ((plane * job.bins + bin_index) * job.rows + q) * job.half + tau

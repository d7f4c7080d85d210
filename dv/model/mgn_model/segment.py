"""Segmented long-code jobs: code segments, per-bin data blocks, zero-padded frames and segment sums."""
from dataclasses import dataclass

import numpy as np

from . import det, fft, pk, wipe
from .det import rs_array, signed
from .firmware import default_det_scale, fixed, freq_word, nearest, noise_bits, pack, unpack

MASK32 = (1 << 32) - 1
# noise rms of a whole-period segment sum that the default SEG_EXP aims at
SEGMENT_NOISE_BITS = 11


@dataclass
class SegConfig:
    n: int
    half: int
    segments: int
    rows: int
    first_row: int
    bins: int
    planes: int
    passes: int
    seg_exp: int

    @classmethod
    def from_descriptor(cls, desc):
        n = 1 << unpack(desc, "log2n")
        half = n // 2
        return cls(n=n, half=half, segments=unpack(desc, "segments"), rows=unpack(desc, "win_len") // half,
                   first_row=unpack(desc, "win_start") // half, bins=unpack(desc, "nrot"),
                   planes=unpack(desc, "planes"), passes=unpack(desc, "passes"),
                   seg_exp=signed(unpack(desc, "det_scale") >> 24, 8))

    @property
    def period_points(self):
        return self.segments * self.half

    def row(self, q):
        return (self.first_row + q) % self.segments


def rot_value(desc, r):
    return unpack(desc, "rot_first", signed=True) + r * unpack(desc, "rot_step", signed=True)


def code_segment(desc, generator, j, turn=0):
    """Code block of segment j: H points of the replica, then the engine's H zeros.

    With code planes the replica of plane h in pass p starts turn = p + h code periods
    after CODE_PHASE, so point k holds generator position x0 + floor(g x CHIP_RATE / 2^28)
    with g = (turn x S + j) x H + k, wrapping at the end of the code.
    """
    cfg = SegConfig.from_descriptor(desc)
    start = generator.seek(unpack(desc, "code_phase"))
    k = np.arange(cfg.half, dtype=np.int64)
    g = (turn * cfg.segments + j) * cfg.half + k
    steps = (g * unpack(desc, "chip_rate")) >> 28
    chips = generator.period_chips()
    position = (start + steps) % generator.chips_per_period
    re = np.zeros(cfg.n, dtype=np.int64)
    re[:cfg.half] = np.where(chips[position] == 0, wipe.CODE_LEVEL, -wipe.CODE_LEVEL)
    re[:cfg.half] = np.where(generator.kept(position), re[:cfg.half], 0)
    re[:cfg.half] *= wipe.boc_signs(generator, g, unpack(desc, "chip_rate"))
    return wipe.Block(kind=0, re=re, im=np.zeros(cfg.n, dtype=np.int64), exp=wipe.CODE_BLOCK_EXP)


def data_segment(desc, i_codes, q_codes, p, h, j, rho, r):
    """Data block (p, h, j, rho, r): data segments j + rho and j + rho + 1 with bin r's carrier and rates."""
    cfg = SegConfig.from_descriptor(desc)
    rot = rot_value(desc, r)
    freq = (unpack(desc, "carr_freq") + rot * unpack(desc, "rot_freq")) & 0xFFFFFFFF
    spp = unpack(desc, "spp") + rot * unpack(desc, "code_slip", signed=True)
    point_rate = unpack(desc, "point_rate") + ((rot * unpack(desc, "sub_slip", signed=True)) >> 8)
    period = p + h * unpack(desc, "hoff")
    y = (period * cfg.segments + j + rho) * spp
    block = wipe.fill_block(desc, i_codes, q_codes, y, y + 2 * spp, freq, point_rate, 1,
                            f"({p}, {h}, {j}, {rho}, {r})")
    block.pass_index, block.plane = p, h
    return block


class SegGrid:
    """Segment sums and detector sums of the kept cells, indexed (plane, bin, window index)."""

    def __init__(self, desc):
        self.cfg = SegConfig.from_descriptor(desc)
        det_cfg = det.DetConfig.from_descriptor(desc)
        self.grid = det.Grid(det_cfg)
        shape = (self.cfg.planes, self.cfg.bins, self.cfg.rows * self.cfg.half)
        for name in ("sr", "si", "vr", "vi"):
            setattr(self.grid, name, np.zeros(shape, dtype=np.int64))
        self.zr = np.zeros(shape, dtype=np.int64)
        self.zi = np.zeros(shape, dtype=np.int64)
        self.sat_count = 0
        self.passes_done = 0

    def frame(self, out, p, h, j, rho, b):
        """One inverse frame; returns the write-back (values, window indices) at j = S - 1, else None."""
        cfg = self.cfg
        low, high = -(1 << 31), (1 << 31) - 1
        idx = np.asarray(out.idx, dtype=np.int64)
        keep = idx < cfg.half
        tau = idx[keep]
        q = (rho - cfg.first_row) % cfg.segments
        if q >= cfg.rows:
            return None
        c = q * cfg.half + tau
        shift = out.exp - cfg.seg_exp
        ur_raw = rs_array(np.asarray(out.re, dtype=np.int64)[keep], shift)
        ui_raw = rs_array(np.asarray(out.im, dtype=np.int64)[keep], shift)
        ur, ui = np.clip(ur_raw, low, high), np.clip(ui_raw, low, high)
        saturated = (ur != ur_raw) | (ui != ui_raw)
        if j == 0:
            zr, zi = ur, ui
        else:
            zr_raw, zi_raw = self.zr[h, b, c] + ur, self.zi[h, b, c] + ui
            zr, zi = np.clip(zr_raw, low, high), np.clip(zi_raw, low, high)
            saturated |= (zr != zr_raw) | (zi != zi_raw)
        self.zr[h, b, c], self.zi[h, b, c] = zr, zi

        if j < cfg.segments - 1:
            self.sat_count += int(np.count_nonzero(saturated))
            return None
        yr, yi = np.clip(zr, -32768, 32767), np.clip(zi, -32768, 32767)
        saturated |= (yr != zr) | (yi != zi)
        det_saturated, sr, si = self.grid.update(h, b, c, yr, yi, cfg.seg_exp, p)
        saturated |= det_saturated
        self.sat_count = min(self.sat_count + int(np.count_nonzero(saturated)), MASK32)
        if h == cfg.planes - 1 and b == cfg.bins - 1 and q == cfg.rows - 1:
            self.passes_done += 1
        return self.grid.statistics(sr, si), c

    def dump(self):
        """Dump words per plane and bin, window indices 0 to R x H - 1."""
        sr = self.grid.sr.reshape(-1)
        si = self.grid.si.reshape(-1)
        if self.grid.cfg.mode == det.MODE_PCND:
            return [int(v) & MASK32 for v in sr]
        return [((int(i) & MASK32) << 32) | (int(r) & MASK32) for r, i in zip(sr, si)]

    def zone(self, plane, b0, c0, excl_bins, excl_points):
        """Statistics of the kept cells near a peak: code phases within excl_points modulo S x H."""
        cfg = self.cfg
        c = np.arange(cfg.rows * cfg.half)
        period = cfg.period_points
        distance = np.minimum((c - c0) % period, (c0 - c) % period)
        near = c[distance <= excl_points]
        values = []
        for b in range(max(0, b0 - excl_bins), min(cfg.bins - 1, b0 + excl_bins) + 1):
            values.extend(self.grid.statistics(self.grid.sr[plane, b, near], self.grid.si[plane, b, near]).tolist())
        return values


@dataclass
class SegResult:
    report: list
    dump: list
    grid: SegGrid
    fft_sat_count: int


def run(desc, i_codes, q_codes, generator):
    """Bit-accurate segmented job from snapshot codes indexed from job sample 0."""
    cfg = SegConfig.from_descriptor(desc)
    log2n = unpack(desc, "log2n")
    scale = unpack(desc, "scale")
    grid = SegGrid(desc)
    search = pk.PeakSearch(cfg.period_points, unpack(desc, "excl_points"), unpack(desc, "excl_bins"))
    if unpack(desc, "code_planes"):
        return run_code_planes(desc, i_codes, q_codes, generator)
    fft_sat = 0
    codes = {}
    for p in range(cfg.passes):
        for h in range(cfg.planes):
            for j in range(cfg.segments):
                # the engine transforms the code segment again in every group, with the same clips
                if j not in codes:
                    block = code_segment(desc, generator, j)
                    codes[j] = fft.code_frame(block.re, block.im, block.exp, log2n, scale)
                code = codes[j]
                fft_sat += code.saturations
                blocks = [(q, r, data_segment(desc, i_codes, q_codes, p, h, j, cfg.row(q), r))
                          for q in range(cfg.rows) for r in range(cfg.bins)]
                signals = fft.forward_frames(np.stack([b.re for _, _, b in blocks]),
                                             np.stack([b.im for _, _, b in blocks]),
                                             [b.exp for _, _, b in blocks], log2n, scale)
                fft_sat += sum(signal.saturations for signal in signals)
                outs = fft.inverse_frames(signals, code, [(i, 0) for i in range(len(blocks))], log2n, scale)
                for (q, r, _), out in zip(blocks, outs):
                    fft_sat += out.saturations
                    written = grid.frame(out, p, h, j, cfg.row(q), r)
                    if p == cfg.passes - 1:
                        search_written(search, written, r, h)
    return finish(desc, search, grid, fft_sat)


def run_code_planes(desc, i_codes, q_codes, generator):
    """run() for a job with CODE_PLANES set, where every plane correlates the same data.

    The data spectra of a pass are the same in every plane, so they are computed once and
    their saturations counted once per plane, as the engine transforms them again. The
    planes of one segment run together, and write-backs still reach the peak search in
    the engine's order (plane, then row and bin), because they all come at j = S - 1.
    """
    cfg = SegConfig.from_descriptor(desc)
    log2n = unpack(desc, "log2n")
    scale = unpack(desc, "scale")
    grid = SegGrid(desc)
    search = pk.PeakSearch(cfg.period_points, unpack(desc, "excl_points"), unpack(desc, "excl_bins"))
    fft_sat = 0
    codes = {}
    for p in range(cfg.passes):
        for j in range(cfg.segments):
            missing = [p + h for h in range(cfg.planes) if (p + h, j) not in codes]
            if missing:
                blocks = [code_segment(desc, generator, j, turn) for turn in missing]
                spectra = fft.code_frames(np.stack([b.re for b in blocks]), np.stack([b.im for b in blocks]),
                                          blocks[0].exp, log2n, scale)
                codes.update({(turn, j): spectrum for turn, spectrum in zip(missing, spectra)})
            codes.pop((p - 1, j), None)
            plane_codes = [codes[p + h, j] for h in range(cfg.planes)]
            fft_sat += sum(code.saturations for code in plane_codes)

            blocks = [(q, r, data_segment(desc, i_codes, q_codes, p, 0, j, cfg.row(q), r))
                      for q in range(cfg.rows) for r in range(cfg.bins)]
            signals = fft.forward_frames(np.stack([b.re for _, _, b in blocks]),
                                         np.stack([b.im for _, _, b in blocks]),
                                         [b.exp for _, _, b in blocks], log2n, scale)
            fft_sat += cfg.planes * sum(signal.saturations for signal in signals)
            outs = fft.inverse_frames_paired(signals * cfg.planes,
                                             [code for code in plane_codes for _ in signals], log2n, scale)
            for index, out in enumerate(outs):
                h, (q, r, _) = divmod(index, len(blocks))[0], blocks[index % len(blocks)]
                fft_sat += out.saturations
                written = grid.frame(out, p, h, j, cfg.row(q), r)
                if p == cfg.passes - 1:
                    search_written(search, written, r, h)
    return finish(desc, search, grid, fft_sat)


def search_written(search, written, r, h):
    """Final-pass cells that a segment frame completed, to the peak search."""
    if written is not None:
        for value, c in zip(written[0].tolist(), written[1].tolist()):
            search.cell(value, c, r, h)


def finish(desc, search, grid, fft_sat):
    """The job's result: the strongest peak's zone left out of the list, the report and the dump."""
    fft_sat = min(fft_sat, MASK32)
    if search.peaks:
        top = search.peaks[0]
        search.remove_zone(grid.zone(top.plane, top.bin, top.point, search.excl_bins, search.excl_points))
    report = report_words(desc, search, grid, fft_sat)
    return SegResult(report=report, dump=grid.dump(), grid=grid, fft_sat_count=fft_sat)


def report_words(desc, search, grid, fft_sat):
    """Report words: the peak's point field carries its window index, and its carrier is the bin's."""
    det_cfg = grid.grid.cfg
    words = pk.report_words(desc, search, det_cfg, grid.passes_done, fft_sat, grid.sat_count)
    for i, peak in enumerate(search.peaks):
        words[8 + i] = peak.value | (peak.point << 32) | (peak.bin << 48) | (peak.plane << 56) | (1 << 63)
        words[16 + i] = (desc[10] + rot_value(desc, peak.bin) * desc[14]) % (1 << 32)
    return words


def samples_needed(desc):
    """Job samples a segmented job reads: up to the end of the last data segment of any bin."""
    cfg = SegConfig.from_descriptor(desc)
    last_period = cfg.passes - 1 + (cfg.planes - 1) * unpack(desc, "hoff") * (1 - unpack(desc, "code_planes"))
    last_row = max(cfg.row(q) for q in range(cfg.rows))
    needed = 0
    for r in range(cfg.bins):
        spp = unpack(desc, "spp") + rot_value(desc, r) * unpack(desc, "code_slip", signed=True)
        end = (last_period * cfg.segments + cfg.segments - 1 + last_row + 2) * spp
        needed = max(needed, -((-end) >> 24))
    return needed


def peak_position(desc, generator, plane, c):
    """Generator position of the signal at data point 0 of pass 0 for a peak at window index c.

    The replica of the plane begins at data point tau. For an L2C search with both codes
    the CL chip index is the position halved.
    """
    cfg = SegConfig.from_descriptor(desc)
    tau = (unpack(desc, "win_start") + c) % cfg.period_points
    x0 = generator.seek(unpack(desc, "code_phase"))
    steps = ((plane * cfg.period_points - tau) * unpack(desc, "chip_rate")) >> 28
    return (x0 + steps) % generator.chips_per_period


def fields(job, segments, bin_hz, seg_exp=None):
    """Descriptor fields of a segmented job from a firmware Job whose code period spans S segments.

    The default SEG_EXP puts the noise of a whole-period sum near 2^11, and the default
    DET_SCALE treats that sum as the detector input of a block of S x SPP samples.
    """
    values = job.fields()
    n = job.n
    half = n // 2
    samples = job.spp_exact()
    spp = fixed(samples / segments, 24)
    point_rate = nearest(half << 52, spp)
    ratio = bin_hz / job.carrier_hz
    if seg_exp is None:
        seg_exp = int(round(noise_bits(n, samples) - SEGMENT_NOISE_BITS))
    grid_scale = job.det_scale
    if grid_scale is None:
        grid_scale = default_det_scale(job.detector, n, samples, job.passes)
    values.update(
        segment=1,
        segments=segments,
        nsub=1,
        p=1,
        spp=spp,
        point_rate=point_rate,
        rot_freq=freq_word(bin_hz, job.rate_hz),
        code_slip=int(round(-spp * ratio)),
        sub_slip=int(round(point_rate * ratio * 256)),
        chip_rate=int(round(job.code_length * (1 << 28) / (segments * half))),
        win_start=job.win_start,
        win_len=job.win_len or segments * half,
        det_scale=(grid_scale & 0x00FFFFFF) | ((seg_exp & 0xFF) << 24),
    )
    return values


def descriptor(job, segments, bin_hz, seg_exp=None):
    return pack(fields(job, segments, bin_hz, seg_exp))

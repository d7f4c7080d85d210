"""Job level: descriptor and snapshot samples to grid dump words and report record."""
from dataclasses import dataclass, field

import numpy as np

from . import cgen, det, fft, pk, wipe
from .firmware import unpack

MASK32 = (1 << 32) - 1
GENERATOR_FIELDS = (
    "gen_mode", "g1_len", "g2_len", "g1_taps", "g1_init", "g2_taps", "g2_init",
    "gen_len", "g1_reset", "ovl_len", "ovl_en", "overlay", "slot_keep",
    "ovl_mem", "boc_k", "boc_cos",
)


@dataclass
class EngineRun:
    blocks: list
    frames: list
    fft_sat_count: int


@dataclass
class JobResult:
    blocks: list
    frames: list = field(default_factory=list)
    writebacks: list = field(default_factory=list)
    dump: list = field(default_factory=list)
    report: list = field(default_factory=list)
    fft_sat_count: int = 0
    det_sat_count: int = 0
    grid: object = None
    peaks: object = None


def generator(desc, l2c_sel=cgen.L2C_BOTH, memory=None):
    return cgen.Generator({name: unpack(desc, name) for name in GENERATOR_FIELDS}, l2c_sel, memory)


def engine(desc, i_codes, q_codes, l2c_sel=cgen.L2C_BOTH, excised=None, memory=None):
    """Wipe blocks and every inverse frame of a job in output order, as (block, bin, frame).

    ``excised`` marks the signal spectrum bins that excision zeroes.
    """
    log2n = unpack(desc, "log2n")
    scale = unpack(desc, "scale")
    nrot = unpack(desc, "nrot")
    nsub = unpack(desc, "nsub")
    rot_first = unpack(desc, "rot_first")
    rot_step = unpack(desc, "rot_step")
    blocks = wipe.job_blocks(desc, i_codes, q_codes, generator(desc, l2c_sel, memory))
    code = fft.code_frame(blocks[0].re, blocks[0].im, blocks[0].exp, log2n, scale)
    sat = code.saturations
    rotations = [fft.rotation(rot_first, rot_step, r, log2n) for r in range(nrot)]
    data = blocks[1:]
    frames = []

    # batches of blocks keep NumPy busy without holding a whole job in memory
    batch = max(1, 256 // nrot)
    for first in range(0, len(data), batch):
        chunk = data[first : first + batch]
        signals = fft.forward_frames(
            np.stack([block.re for block in chunk]), np.stack([block.im for block in chunk]),
            [block.exp for block in chunk], log2n, scale, excised,
        )
        sat += sum(signal.saturations for signal in signals)
        rows = [(i, rot) for i in range(len(chunk)) for rot in rotations]
        outs = fft.inverse_frames(signals, code, rows, log2n, scale)
        for (i, _), r, out in zip(rows, [r for _ in chunk for r in range(nrot)], outs):
            sat += out.saturations
            frames.append((chunk[i], r * nsub + chunk[i].sub, out))
    return EngineRun(blocks, frames, min(sat, MASK32))


def accumulate(desc, run, keep_writebacks=False):
    """Grid, peak search and report of a job whose engine frames are given."""
    cfg = det.DetConfig.from_descriptor(desc)
    grid = det.Grid(cfg)
    search = pk.PeakSearch(cfg.n, unpack(desc, "excl_points"), unpack(desc, "excl_bins"))
    result = JobResult(blocks=run.blocks, frames=run.frames, grid=grid, peaks=search)
    for block, b, out in run.frames:
        writebacks = grid.frame(out.re, out.im, out.idx, out.exp, block.pass_index, block.plane, b, block.last_pass)
        if writebacks.final:
            for value, point in zip(writebacks.value.tolist(), writebacks.point.tolist()):
                search.cell(value, point, b, block.plane)
        if keep_writebacks:
            result.writebacks.append(writebacks)

    result.fft_sat_count = run.fft_sat_count
    result.det_sat_count = grid.sat_count
    if unpack(desc, "dump"):
        result.dump = grid.dump()
    if search.peaks:
        top = search.peaks[0]
        search.remove_zone(grid.zone(top.plane, top.bin, top.point, search.excl_bins, search.excl_points))
    result.report = pk.report_words(desc, search, cfg, grid.passes_done, result.fft_sat_count, result.det_sat_count)
    return result


def run(desc, i_codes, q_codes, l2c_sel=cgen.L2C_BOTH, keep_frames=False, memory=None):
    """Bit-accurate job. Samples are snapshot codes indexed from job sample 0.

    The report words hold the fields mgn_pk fills. SEQ, TAG, STATUS and DUMP_ERR
    come from the controller and are left at zero.
    """
    result = accumulate(desc, engine(desc, i_codes, q_codes, l2c_sel, memory=memory), keep_writebacks=keep_frames)
    if not keep_frames:
        result.frames = []
    return result

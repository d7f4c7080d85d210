"""Drivers, monitor and NumPy reference for the correlation engine bench."""
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

CORE_PERIOD_PS = 16292
FULL = 0x1FFF
KIND_CODE = 0
KIND_DATA = 1
DESC_WORDS = 32

# register offsets
REG_STATUS = 0x000
REG_FWD_FRAMES = 0x004
REG_INV_FRAMES = 0x008
REG_EXPONENTS = 0x00C
REG_SAT_COUNT = 0x010
REG_FRAME_SAT = 0x014
REG_PASS_COUNT = 0x018
REG_PASS_FIRST = 0x01C
REG_PASS_LAST = 0x020
REG_PASS_MAX = 0x024


def signed(value, bits):
    value = int(value)
    return value - (1 << bits) if value >> (bits - 1) else value


def descriptor(log2n, nrot, nsub, rot_first, rot_step, scale, segments=0, win_start=0, win_len=0):
    words = [0] * DESC_WORDS
    words[0] = (log2n & 0xF) << 12
    if segments:
        words[0] |= (1 << 10) | ((segments & 0xFF) << 16)
        words[4] = (win_start & 0xFFFF) | ((win_len & 0xFFFF) << 16)
    words[1] = (nrot & 0xFF) | ((nsub & 0xF) << 8) | (1 << 16)
    words[2] = (rot_first & 0xFFFF) | ((rot_step & 0xFFFF) << 16)
    words[3] = 1 | (1 << 16)
    words[26] = scale & 0xFFFFFFFF
    return sum(word << (32 * index) for index, word in enumerate(words))


class Block:
    def __init__(self, kind, re, im, exp, pass_index=0, plane=0, sub=0, last_pass=0, last=0, bin_index=0,
                 seg=0, row=0):
        self.kind = kind
        self.re = np.asarray(re, dtype=np.int64)
        self.im = np.asarray(im, dtype=np.int64)
        self.exp = exp
        self.pass_index = pass_index
        self.plane = plane
        self.sub = sub
        self.last_pass = last_pass
        self.last = last
        self.bin_index = bin_index
        self.seg = seg
        self.row = row

    def value(self):
        return (self.re + 1j * self.im) * 2.0**self.exp


class Job:
    def __init__(self, log2n, nrot, nsub, rot_first, rot_step, schedule_fwd, schedule_inv, blocks,
                 segments=0, win_start=0, win_len=0):
        self.log2n = log2n
        self.nrot = nrot
        self.nsub = nsub
        self.rot_first = rot_first
        self.rot_step = rot_step
        self.schedule_fwd = schedule_fwd
        self.schedule_inv = schedule_inv
        self.blocks = blocks
        self.segments = segments
        self.win_start = win_start
        self.win_len = win_len

    @property
    def points(self):
        return 1 << self.log2n

    def rotation(self, r):
        if self.segments:
            return 0
        return (self.rot_first + r * self.rot_step) % self.points

    def descriptor(self):
        scale = (self.schedule_fwd & 0xFFFF) | ((self.schedule_inv & 0xFFFF) << 16)
        return descriptor(self.log2n, self.nrot, self.nsub, self.rot_first, self.rot_step, scale,
                          self.segments, self.win_start, self.win_len)

    def inverse_frames(self):
        """(block, r, bin, last) of every output frame, in output order."""
        frames = []
        for block in self.blocks:
            if block.kind != KIND_DATA:
                continue
            if self.segments:
                frames.append((block, 0, block.bin_index, int(block.last)))
                continue
            for r in range(self.nrot):
                frames.append((block, r, r * self.nsub + block.sub, int(block.last and r == self.nrot - 1)))
        return frames

    def code_of(self):
        """The code block each data block is correlated with: the latest one before it."""
        codes = {}
        code = None
        for block in self.blocks:
            if block.kind == KIND_CODE:
                code = block
            else:
                codes[id(block)] = code
        return codes


def halvings(schedule, log2n):
    return [(schedule >> stage) & 1 for stage in range(log2n)]


def twiddle_stages(log2n):
    """Stages followed by a twiddle multiply."""
    stages = [s for s in range(2, log2n - 1, 2)]
    if log2n % 2 == 1:
        stages.append(log2n - 1)
    return stages


def rounding_noise(log2n, schedule, exp_in):
    """Mean error power per output cell, absolute units, from the roundings of one transform.

    A one-bit round half up leaves an error of 0 or +1/2 LSB per part (mean
    square 1/8), a 15-bit rounding a uniform error (1/12 per part). An error
    made after stage s passes s more radix-2 stages, each doubling its power.
    """
    bits = halvings(schedule, log2n)
    twiddles = twiddle_stages(log2n)
    power = 0.0
    halved = 0
    for stage in range(log2n - 1, -1, -1):
        halved += bits[stage]
        lsb_power = 4.0 ** (exp_in + halved)
        if bits[stage]:
            power += 2 * (1 / 8) * lsb_power * 2.0**stage
        if stage in twiddles:
            power += 2 * (1 / 12) * lsb_power * 2.0**stage
    return power


def reference_frame(job, code, block, r):
    """Correlation of one inverse frame in natural order, and its predicted error power."""
    n = job.points
    spectrum_x = np.fft.fft(block.value())
    spectrum_c = np.fft.fft(code.value())
    rot = job.rotation(r)
    product = np.roll(spectrum_x, -rot) * np.conj(spectrum_c)
    cells = np.fft.ifft(product) * n

    fwd_halvings = sum(halvings(job.schedule_fwd, job.log2n))
    noise_x = rounding_noise(job.log2n, job.schedule_fwd, block.exp)
    noise_c = rounding_noise(job.log2n, job.schedule_fwd, code.exp)
    exp_x = block.exp + fwd_halvings
    peak = max(np.max(np.abs(spectrum_x.real)), np.max(np.abs(spectrum_x.imag)), 2.0**exp_x)
    shift = 15 - int(np.floor(np.log2(peak / 2.0**exp_x))) - 1
    shift = min(max(shift, 0), 15)
    exp_y = exp_x - shift + code.exp + fwd_halvings + 15
    noise_y = (noise_x * np.mean(np.abs(spectrum_c) ** 2) + noise_c * np.mean(np.abs(spectrum_x) ** 2)
               + 2 * (1 / 12) * 4.0**exp_y)
    noise = n * noise_y + rounding_noise(job.log2n, job.schedule_inv, exp_y)
    return cells, noise


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.frames = []
        self.current = None
        self.cycle = 0
        self.take_cycles = []
        self.wipe_task = None
        self.segmented = False

    @classmethod
    async def started(cls, dut, seed, offset=0):
        """A bench out of reset, and the NumPy generator of one test (seed + offset)."""
        bench = cls(dut, seed)
        await bench.start()
        return bench, np.random.default_rng(seed + offset)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CORE_PERIOD_PS, unit="ps").start())
        dut.core_rst_n.value = 0
        for name in ("ctl_job_start", "ctl_job_abort", "wipe_blk_ready", "wipe_out_valid", "ctl_rb_req",
                     "wipe_blk_kind", "wipe_blk_pass", "wipe_blk_plane", "wipe_blk_sub",
                     "wipe_blk_last_pass", "wipe_blk_last", "wipe_blk_exp", "wipe_out_re",
                     "wipe_out_im", "wipe_blk_bin", "wipe_blk_seg", "wipe_blk_row", "ctl_job_desc", "ctl_job_seq", "ctl_rb_write", "ctl_rb_addr",
                     "ctl_rb_wdata"):
            getattr(dut, name).value = 0
        dut.det_frame_ready.value = 1
        await ClockCycles(dut.clk_core, 5)
        dut.core_rst_n.value = 1
        await ClockCycles(dut.clk_core, 3)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.fft_out_valid.value):
                continue
            cell = (
                signed(dut.fft_out_re.value, 16),
                signed(dut.fft_out_im.value, 16),
                int(dut.fft_out_idx.value),
                int(dut.fft_out_sof.value),
                int(dut.fft_out_eof.value),
                int(dut.fft_out_pass.value),
                int(dut.fft_out_plane.value),
                int(dut.fft_out_bin.value),
                signed(dut.fft_out_exp.value, 6),
                int(dut.fft_out_last_pass.value),
                int(dut.fft_out_last.value),
                int(dut.fft_out_seg.value),
                int(dut.fft_out_row.value),
            )
            if cell[3]:
                self.current = {"cells": [], "start": self.cycle}
            if self.current is None:
                raise AssertionError("output cell outside a frame")
            self.current["cells"].append(cell)
            if cell[4]:
                self.current["end"] = self.cycle
                self.frames.append(self.current)
                self.current = None

    async def frame_ready(self, busy):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            if self.rng.random() < busy:
                dut.det_frame_ready.value = 0
                await ClockCycles(dut.clk_core, self.rng.randint(1, 300))
                dut.det_frame_ready.value = 1

    async def wipe(self, blocks, gap=6, latency=(1, 4)):
        """Offer each block, stream it after its take, then offer the next."""
        dut = self.dut
        for block in blocks:
            if gap:
                await ClockCycles(dut.clk_core, self.rng.randint(0, gap))
            dut.wipe_blk_kind.value = block.kind
            dut.wipe_blk_pass.value = block.pass_index
            dut.wipe_blk_plane.value = block.plane
            dut.wipe_blk_sub.value = block.sub
            dut.wipe_blk_last_pass.value = block.last_pass
            dut.wipe_blk_last.value = block.last
            dut.wipe_blk_exp.value = block.exp & 0x3F
            dut.wipe_blk_bin.value = block.bin_index
            dut.wipe_blk_seg.value = block.seg
            dut.wipe_blk_row.value = block.row
            dut.wipe_blk_ready.value = 1
            while True:
                await RisingEdge(dut.clk_core)
                await ReadOnly()
                if int(dut.fft_blk_take.value):
                    break
            self.take_cycles.append(self.cycle)
            await RisingEdge(dut.clk_core)
            dut.wipe_blk_ready.value = 0
            delay = self.rng.randint(*latency) - 1
            if delay:
                await ClockCycles(dut.clk_core, delay)
            # a segmented code block brings its first half only; the engine pads the rest
            count = len(block.re) // 2 if self.segmented and block.kind == KIND_CODE else len(block.re)
            for re, im in zip(block.re[:count], block.im[:count]):
                dut.wipe_out_valid.value = 1
                dut.wipe_out_re.value = int(re) & 0xFFFF
                dut.wipe_out_im.value = int(im) & 0xFFFF
                await RisingEdge(dut.clk_core)
            dut.wipe_out_valid.value = 0

    async def start_job(self, job, gap=6):
        dut = self.dut
        self.frames = []
        self.take_cycles = []
        self.segmented = bool(job.segments)
        await RisingEdge(dut.clk_core)
        dut.ctl_job_desc.value = job.descriptor()
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 1
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        self.start_cycle = self.cycle
        self.wipe_task = cocotb.start_soon(self.wipe(job.blocks, gap=gap))

    async def run(self, job, busy=0.0, gap=6):
        """Run a job to its last frame; returns the output frames."""
        dut = self.dut
        expected = len(job.inverse_frames())
        ready_task = cocotb.start_soon(self.frame_ready(busy)) if busy else None
        await self.start_job(job, gap=gap)
        limit = (expected + 3 * len(job.blocks) + 8) * (job.points + 100) + 5000
        for _ in range(limit):
            await RisingEdge(dut.clk_core)
            if len(self.frames) >= expected and int(dut.fft_idle.value):
                break
        if ready_task is not None:
            ready_task.cancel()
        dut.det_frame_ready.value = 1
        await ClockCycles(dut.clk_core, 4)
        assert len(self.frames) == expected, f"{len(self.frames)} frames out, {expected} expected"
        assert int(dut.fft_idle.value) == 1, "engine not idle after its last frame"
        return self.frames

    async def run_checked(self, job, busy=0.0, gap=6):
        """Run a job and check its frames against NumPy; returns the frames."""
        frames = await self.run(job, busy=busy, gap=gap)
        check_frames(job, frames, self.dut._log)
        return frames

    async def read_reg(self, offset):
        dut = self.dut
        await RisingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 1
        dut.ctl_rb_write.value = 0
        dut.ctl_rb_addr.value = offset
        await RisingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 0
        await ReadOnly()
        assert int(dut.fft_rb_ack.value) == 1, f"no ack for register 0x{offset:03x}"
        return int(dut.fft_rb_rdata.value), int(dut.fft_rb_err.value)

    async def write_reg(self, offset, value):
        dut = self.dut
        await RisingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 1
        dut.ctl_rb_write.value = 1
        dut.ctl_rb_addr.value = offset
        dut.ctl_rb_wdata.value = value
        await RisingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 0
        dut.ctl_rb_write.value = 0
        await ReadOnly()
        assert int(dut.fft_rb_ack.value) == 1, f"no ack for register 0x{offset:03x}"
        return int(dut.fft_rb_err.value)


def check_frames(job, frames, log, margin=4.0):
    """Every output frame against NumPy: tags, index order and error power."""
    n = job.points
    expected = job.inverse_frames()
    assert len(frames) == len(expected), f"{len(frames)} frames out, {len(expected)} expected"
    codes = job.code_of()
    reverse = np.array([int(format(t, f"0{job.log2n}b")[::-1], 2) for t in range(n)])
    worst = 0.0
    for number, (frame, (block, r, bin_index, last)) in enumerate(zip(frames, expected)):
        where = f"frame {number} (pass {block.pass_index}, sub {block.sub}, r {r})"
        cells = frame["cells"]
        assert len(cells) == n, f"{where}: {len(cells)} cells"
        re = np.array([c[0] for c in cells], dtype=float)
        im = np.array([c[1] for c in cells], dtype=float)
        idx = np.array([c[2] for c in cells])
        assert np.array_equal(idx, reverse), f"{where}: fft_out_idx is not the bit-reversed position"
        for c in cells:
            assert c[5] == block.pass_index and c[6] == block.plane, f"{where}: pass or plane tag"
            assert c[7] == bin_index, f"{where}: bin {c[7]}, expected {bin_index}"
            assert c[8] == cells[0][8], f"{where}: exponent changed inside the frame"
            assert c[9] == block.last_pass and c[10] == last, f"{where}: last flags"
            if job.segments:
                assert (c[11], c[12]) == (block.seg, block.row), f"{where}: segment or row tag"
        exp = cells[0][8]
        got = np.zeros(n, dtype=complex)
        got[idx] = (re + 1j * im) * 2.0**exp
        ref, noise = reference_frame(job, codes[id(block)], block, r)
        error = np.mean(np.abs(got - ref) ** 2)
        allowed = margin * noise + 2.0**-26 * np.mean(np.abs(ref) ** 2)
        worst = max(worst, error / allowed)
        assert error <= allowed, (
            f"{where}: error power {error:.4g} over the allowed {allowed:.4g} "
            f"(predicted rounding noise {noise:.4g}, signal {np.mean(np.abs(ref) ** 2):.4g})"
        )
    log.info("N = %d: %d frames within tolerance, worst error at %.2f of the limit", n, len(frames), worst)
    return worst


def random_block(rng, n, amplitude, kind, exp=0, **tag):
    re = rng.integers(-amplitude, amplitude, n, endpoint=True)
    im = rng.integers(-amplitude, amplitude, n, endpoint=True)
    return Block(kind, re, im, exp, **tag)


def data_blocks(rng, n, count, amplitude, nsub=1, exp=0, plane=0):
    blocks = []
    for index in range(count):
        pass_index, sub = divmod(index, nsub)
        blocks.append(random_block(rng, n, amplitude, KIND_DATA, exp=exp, pass_index=pass_index,
                                   plane=plane, sub=sub, last_pass=int(index >= count - nsub),
                                   last=int(index == count - 1)))
    return blocks


def code_and_data(rng, n, count, exp, amplitude=16384):
    """A random code block and count random data blocks, one pass each."""
    return [random_block(rng, n, amplitude, KIND_CODE, exp=exp)] + data_blocks(rng, n, count, amplitude, exp=exp)


def exponent_for(log2n):
    """Block exponent that keeps the frame exponent of a fully halved job near zero."""
    return -((3 * log2n + 15) // 2)


def segmented_blocks(rng, log2n, segments, rows, bins, amplitude, exp, code_segments=None, seed_rows=0):
    """Blocks of one segmented pass in engine order: per code segment, its code block and
    then one data block per row and bin. Code blocks carry zeros in their second half,
    which the bench does not send, so the NumPy reference sees the padded frame."""
    n = 1 << log2n
    half = n // 2
    blocks = []
    count = segments if code_segments is None else code_segments
    for seg in range(count):
        chips = rng.choice([-16384, 16384], half)
        code_re = np.concatenate([chips, np.zeros(half, dtype=np.int64)])
        blocks.append(Block(KIND_CODE, code_re, np.zeros(n, dtype=np.int64), -14, seg=seg))
        for row_number in range(rows):
            row = (seed_rows + row_number) % segments
            for bin_index in range(bins):
                block = random_block(rng, n, amplitude, KIND_DATA, exp=exp, bin_index=bin_index, seg=seg,
                                     row=row, last_pass=1)
                blocks.append(block)
    blocks[-1].last = 1
    return blocks


"""mgn_fft against the bit-accurate model, cell by cell, on its block interface."""
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import fft_env
from fft_env import KIND_CODE, KIND_DATA, Block, signed
from mgn_model import fft as model
from mgn_model import firmware, floatmodel, scenario, wipe
from mgn_model import job as model_job


class Job:
    """One engine job: descriptor fields and the blocks wipe sends, in order."""

    def __init__(self, log2n, nrot, nsub, rot_first, rot_step, scale, blocks):
        self.log2n = log2n
        self.nrot = nrot
        self.nsub = nsub
        self.rot_first = rot_first & 0xFFFF
        self.rot_step = rot_step & 0xFFFF
        self.scale = scale
        self.blocks = blocks

    def descriptor(self):
        return firmware.pack(
            {
                "log2n": self.log2n,
                "nrot": self.nrot,
                "nsub": self.nsub,
                "rot_first": self.rot_first,
                "rot_step": self.rot_step,
                "scale": self.scale,
                "passes": 1,
                "p": 1,
                "planes": 1,
            }
        )

    def expected(self):
        """Expected output frames in order and the job's saturation count."""
        code = None
        frames = []
        saturations = 0
        for block in self.blocks:
            if block.kind == KIND_CODE:
                code = model.code_frame(block.re, block.im, block.exp, self.log2n, self.scale)
                saturations += code.saturations
                continue
            signal = model.forward_frame(block.re, block.im, block.exp, self.log2n, self.scale)
            saturations += signal.saturations
            for r in range(self.nrot):
                rot = model.rotation(self.rot_first, self.rot_step, r, self.log2n)
                out = model.inverse_frame(signal, code, rot, self.log2n, self.scale)
                saturations += out.saturations
                last = int(block.last and r == self.nrot - 1)
                frames.append((block, r * self.nsub + block.sub, out, last))
        return frames, saturations


class Bench(fft_env.Bench):
    """The reset and the wipe and frame-ready drivers of fft_env, with cells kept by name and checked against
    the model."""

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if not int(dut.fft_out_valid.value):
                continue
            cell = {
                "re": signed(dut.fft_out_re.value, 16),
                "im": signed(dut.fft_out_im.value, 16),
                "idx": int(dut.fft_out_idx.value),
                "sof": int(dut.fft_out_sof.value),
                "eof": int(dut.fft_out_eof.value),
                "pass": int(dut.fft_out_pass.value),
                "plane": int(dut.fft_out_plane.value),
                "bin": int(dut.fft_out_bin.value),
                "exp": signed(dut.fft_out_exp.value, 6),
                "last_pass": int(dut.fft_out_last_pass.value),
                "last": int(dut.fft_out_last.value),
            }
            if cell["sof"]:
                self.current = []
            if self.current is None:
                self.current = []
                cell["orphan"] = True
            self.current.append(cell)
            if cell["eof"]:
                self.frames.append(self.current)
                self.current = None

    async def start_job(self, job):
        dut = self.dut
        dut.ctl_job_desc.value = sum(w << (32 * i) for i, w in enumerate(job.descriptor()))
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 1
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0

    async def run(self, job, busy=0.02, timeout_cycles=None):
        dut = self.dut
        n = 1 << job.log2n
        expected, saturations = job.expected()
        self.frames = []
        await self.start_job(job)
        ready_task = cocotb.start_soon(self.frame_ready(busy)) if busy else None
        self.wipe_task = cocotb.start_soon(self.wipe(job.blocks))

        limit = timeout_cycles or (len(expected) + 4 * len(job.blocks) + 8) * (n + 64) + 20000
        for _ in range(limit):
            await RisingEdge(dut.clk_core)
            if len(self.frames) == len(expected):
                break
        if ready_task is not None:
            ready_task.cancel()
        dut.det_frame_ready.value = 1
        await ClockCycles(dut.clk_core, 8)
        await ReadOnly()
        assert len(self.frames) == len(expected), f"{len(self.frames)} frames out, {len(expected)} expected"
        self.check(job, expected)
        count = int(dut.fft_sat_count.value)
        assert count == min(saturations, 2**32 - 1), f"fft_sat_count {count}, model {saturations}"
        await RisingEdge(dut.clk_core)
        return saturations

    def check(self, job, expected):
        log2n = job.log2n
        n = 1 << log2n
        for number, (cells, (block, b, out, last)) in enumerate(zip(self.frames, expected)):
            where = f"frame {number} (pass {block.pass_index}, bin {b}, rot {out.rot})"
            assert len(cells) == n, f"{where}: {len(cells)} cells"
            assert not any(c.get("orphan") for c in cells), f"{where}: cells before sof"
            assert cells[0]["sof"] == 1 and sum(c["sof"] for c in cells) == 1, f"{where}: sof"
            assert sum(c["eof"] for c in cells) == 1, f"{where}: eof"
            re = np.array([c["re"] for c in cells])
            im = np.array([c["im"] for c in cells])
            idx = np.array([c["idx"] for c in cells])
            assert np.array_equal(idx, out.idx), f"{where}: fft_out_idx order"
            wrong = np.nonzero((re != out.re) | (im != out.im))[0]
            assert len(wrong) == 0, (
                f"{where}: {len(wrong)} cells differ, first at position {wrong[0]}: "
                f"got ({re[wrong[0]]}, {im[wrong[0]]}), model ({out.re[wrong[0]]}, {out.im[wrong[0]]})"
            )
            for c in cells:
                assert c["exp"] == out.exp, f"{where}: exponent {c['exp']}, model {out.exp}"
                assert c["bin"] == b and c["pass"] == block.pass_index and c["plane"] == block.plane, where
                assert c["last_pass"] == block.last_pass, where
                assert c["last"] == last, f"{where}: fft_out_last"


def random_block(rng, n, amplitude, kind, **tag):
    re = rng.integers(-amplitude, amplitude, n, endpoint=True)
    im = rng.integers(-amplitude, amplitude, n, endpoint=True)
    exp = int(rng.integers(-8, 8))
    return Block(kind, re, im, exp, **tag)


def data_blocks(rng, n, count, amplitude, nsub=1):
    blocks = []
    for index in range(count):
        pass_index, sub = divmod(index, nsub)
        blocks.append(
            random_block(
                rng, n, amplitude, KIND_DATA, pass_index=pass_index, plane=0, sub=sub,
                last_pass=int(index >= count - nsub), last=int(index == count - 1),
            )
        )
    return blocks


def random_schedule(rng):
    return int(rng.integers(0, 1 << 16))


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
async def sizes_full_scaling(dut):
    """Every size, both directions halving at every stage, so nothing saturates."""
    bench, rng = await Bench.started(dut, seed())
    failures = []
    for log2n in range(8, 14):
        n = 1 << log2n
        nrot = 2 if log2n >= 12 else 3
        blocks = [random_block(rng, n, 20000, KIND_CODE)] + data_blocks(rng, n, 2 if log2n < 13 else 1, 20000)

        # keep the frame exponent in range: 3L + 15 from the schedules and the product
        for block in blocks:
            block.exp = -((3 * log2n + 15 - 8) // 2)
        scale = firmware.scale_word(firmware.full_schedule(log2n), firmware.full_schedule(log2n))
        job = Job(log2n, nrot, 1, int(rng.integers(-n, n)), int(rng.integers(-40, 40)), scale, blocks)
        dut._log.info("N = %d", n)

        # carry on through the sizes so one run shows every size that differs
        try:
            await bench.run(job, busy=0.0)
        except AssertionError as error:
            dut._log.error("N = %d: %s", n, error)
            failures.append(f"N = {n}: {error}")
            await ClockCycles(dut.clk_core, 4 * n)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def random_schedules(dut):
    """Random forward and inverse schedules at small sizes, with frame-ready stalls."""
    bench, rng = await Bench.started(dut, seed(), 100)
    for trial in range(6):
        log2n = int(rng.choice([8, 9, 10]))
        n = 1 << log2n
        amplitude = int(rng.choice([300, 3000, 32767]))
        nsub = int(rng.integers(1, 3))
        blocks = [random_block(rng, n, amplitude, KIND_CODE)] + data_blocks(rng, n, 2 * nsub, amplitude, nsub)
        scale = firmware.scale_word(random_schedule(rng), random_schedule(rng))
        job = Job(log2n, int(rng.integers(1, 5)), nsub, int(rng.integers(-n, n)), int(rng.integers(-n, n)), scale, blocks)
        dut._log.info("trial %d: N = %d, scale 0x%08x, amplitude %d", trial, n, scale, amplitude)
        await bench.run(job, busy=0.02)


@cocotb.test()
async def saturating_inputs(dut):
    """Full-scale and extreme inputs with no halving: stage, product and code store clamps."""
    bench, rng = await Bench.started(dut, seed(), 200)
    for log2n in (8, 9):
        n = 1 << log2n
        code = Block(KIND_CODE, np.full(n, -32768), np.where(np.arange(n) % 3, 32767, -32768), 0)
        extreme = rng.choice([-32768, 32767], size=(2, n))
        data = [
            Block(KIND_DATA, extreme[0], extreme[1], 3, pass_index=0, last_pass=0),
            Block(KIND_DATA, np.full(n, 32767), np.full(n, -32768), -5, pass_index=1, last_pass=1, last=1),
        ]
        job = Job(log2n, 2, 1, 1, -1, 0, [code] + data)
        saturations = await bench.run(job, busy=0.0)
        dut._log.info("N = %d: %d saturations", n, saturations)
        assert saturations > 0


@cocotb.test()
async def rotation_edges(dut):
    """Rotations at the wrap: first -1 and N-1, steps of 0x8000 and 0x7FFF, 128 rows."""
    bench, rng = await Bench.started(dut, seed(), 300)
    n = 256
    scale = firmware.scale_word(0x00FF, 0x00AA)
    cases = ((-1, 1, 4), (n - 1, -1, 4), (0, -32768, 3), (0x7FFF, 0x7FFF, 3), (-n, 3, 128))
    for rot_first, rot_step, nrot in cases:
        blocks = [random_block(rng, n, 8000, KIND_CODE)] + data_blocks(rng, n, 1, 8000)
        job = Job(8, nrot, 1, rot_first, rot_step, scale, blocks)
        dut._log.info("ROT_FIRST %d, ROT_STEP %d, NROT %d", rot_first, rot_step, nrot)
        await bench.run(job, busy=0.01)


@cocotb.test()
async def exponent_clamp(dut):
    """Block exponents at both ends push the frame exponent past [-32, 31]."""
    bench, rng = await Bench.started(dut, seed(), 400)
    n = 256
    for exp in (31, -32):
        code = random_block(rng, n, 1000, KIND_CODE)
        code.exp = exp
        data = random_block(rng, n, 1000, KIND_DATA, last_pass=1, last=1)
        data.exp = exp
        job = Job(8, 1, 1, 0, 0, firmware.scale_word(0xFF, 0xFF), [code, data])
        expected, _ = job.expected()
        assert expected[0][2].exp_raw != expected[0][2].exp
        await bench.run(job, busy=0.0)


def satellite_blocks(rate, log2n, periods, cn0, rng):
    """Code block and two data blocks of a C/A job, from the model's wipe of a 2-bit snapshot."""
    setup, code, chip_rate = scenario.ca_job(7, log2n=log2n, rate=rate, p=periods, passes=2)
    stream, _ = scenario.signal(setup, code, chip_rate, rng, cn0)
    desc = setup.descriptor()
    i_codes, q_codes, _ = floatmodel.snapshot_samples(stream, desc, rng)
    return [Block(b.kind, b.re, b.im, b.exp, pass_index=b.pass_index, plane=b.plane, sub=b.sub,
                  last_pass=b.last_pass, last=b.last)
            for b in wipe.job_blocks(desc, i_codes, q_codes, model_job.generator(desc))]


@cocotb.test()
async def strong_signal_default_schedule(dut):
    """55 dB-Hz C/A blocks at P = 1 and P = 20 through the default schedules: no saturation."""
    bench, rng = await Bench.started(dut, seed(), 600)
    cases = ((firmware.RATE_2M, 11, 1), (firmware.RATE_4M, 13, 1), (firmware.RATE_4M, 13, 20),
             (firmware.RATE_20M, 12, 20))
    for rate, log2n, periods in cases:
        blocks = satellite_blocks(rate, log2n, periods, 55.0, rng)
        job = Job(log2n, 2, 1, -1, 1, firmware.default_scale(log2n), blocks)
        dut._log.info("rate %d, N = %d, P = %d, scale 0x%08x", rate, 1 << log2n, periods, job.scale)
        saturations = await bench.run(job, busy=0.0)
        assert saturations == 0, f"{saturations} saturations on the default schedule"

    # the same blocks with no inverse halving clip at the peak
    unhalved = Job(log2n, 2, 1, -1, 1, firmware.scale_word(firmware.full_schedule(log2n), 0), blocks)
    saturations = await bench.run(unhalved, busy=0.0)
    assert saturations > 0, "an unhalved inverse schedule did not saturate at 55 dB-Hz"


@cocotb.test()
async def abort_then_new_job(dut):
    """An abort in the middle of a job, then a new job that must come out bit-exact."""
    bench, rng = await Bench.started(dut, seed(), 500)
    n = 512
    scale = firmware.scale_word(0x1FF, 0x0AA)
    first = Job(9, 4, 1, -2, 1, scale, [random_block(rng, n, 9000, KIND_CODE)] + data_blocks(rng, n, 3, 9000))
    second = Job(9, 3, 1, 5, -7, scale, [random_block(rng, n, 9000, KIND_CODE)] + data_blocks(rng, n, 2, 9000))

    for abort_cycle in (300, 2 * n + 100, 5 * n + 17):
        await bench.start_job(first)
        bench.wipe_task = cocotb.start_soon(bench.wipe(first.blocks))
        await ClockCycles(dut.clk_core, abort_cycle)

        # the wipe side drops its block with the abort, as the wipe unit does
        dut.ctl_job_abort.value = 1
        bench.wipe_task.cancel()
        dut.wipe_blk_ready.value = 0
        dut.wipe_out_valid.value = 0
        await RisingEdge(dut.clk_core)
        dut.ctl_job_abort.value = 0
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        assert int(dut.fft_idle.value) == 1, "fft_idle not high in the second cycle after the abort"
        await RisingEdge(dut.clk_core)
        bench.current = None
        await bench.run(second, busy=0.0)

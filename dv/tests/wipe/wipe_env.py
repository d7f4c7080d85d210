"""Carrier wipe bench: reader, code generator and engine stand-ins around mgn_wipe."""
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from mgn_model import segment as model_segment
from mgn_model import wipe as model_wipe

import wipe_ref as ref
import regbus

CORE_PERIOD_PS = 16292

# descriptor words
DW_CTRL, DW_GRID, DW_ROT, DW_PASS, DW_WINDOW = 0, 1, 2, 3, 4
DW_ROT_FREQ, DW_CODE_SLIP, DW_SUB_SLIP = 14, 15, 31
DW_TICK_LO, DW_TICK_HI, DW_SPP_LO, DW_SPP_HI = 5, 6, 7, 8
DW_POINT_RATE, DW_CARR_FREQ, DW_CARR_RATE, DW_CARR_PHASE, DW_SUB_FREQ = 9, 10, 11, 12, 13
DW_GEN_CTRL, DW_GEN_LEN, DW_CHIP_RATE, DW_CODE_PHASE = 16, 17, 24, 25

# register offsets
REG_STATUS, REG_BLOCKS_FILLED, REG_BLOCKS_TAKEN, REG_SAT_COUNT = 0x00, 0x04, 0x08, 0x0C
REG_NCO_PHASE_LO, REG_NCO_PHASE_HI, REG_NCO_FREQ_LO, REG_NCO_FREQ_HI = 0x10, 0x14, 0x18, 0x1C
REG_FILL_POS, REG_WIN_TICK_LO, REG_WIN_TICK_HI, REG_WIN_LEN, REG_LAST_EXP = (
    0x20, 0x24, 0x28, 0x2C, 0x30)


def make_cfg(**fields):
    cfg = dict(rate=0, log2n=8, nsub=1, planes=1, hoff=1, passes=1, P=1, start_tick=1000,
               spp=254 << 24, point_rate=round(256 / 254 * 2**28), carr_freq=0x01234567,
               carr_rate=0, carr_phase=0, sub_freq=0x00100000, chip_rate=round(127 / 256 * 2**28),
               code_phase=0, gen_len=126, segment=0, segments=0, nrot=1, rot_first=0, rot_step=0,
               rot_freq=0, code_slip=0, sub_slip=0, win_start=0, win_len=0, gen_mode=0, slot_keep=0,
               code_planes=0, boc_k=0, boc_cos=0)
    cfg.update(fields)
    return cfg


def descriptor_words(cfg):
    words = [0] * 32
    words[DW_CTRL] = ((cfg["rate"] << 3) | (cfg["segment"] << 10) | (cfg["log2n"] << 12)
                      | (cfg["segments"] << 16))
    words[DW_GRID] = (cfg["nrot"] | (cfg["nsub"] << 8) | (cfg["planes"] << 16) | (cfg["code_planes"] << 23)
                      | (cfg["hoff"] << 24))
    words[DW_GEN_CTRL] = (cfg["gen_mode"] | (cfg["slot_keep"] << 20) | (cfg["boc_k"] << 24)
                          | (cfg["boc_cos"] << 28))
    words[DW_ROT] = (cfg["rot_first"] & 0xFFFF) | ((cfg["rot_step"] & 0xFFFF) << 16)
    words[DW_WINDOW] = cfg["win_start"] | (cfg["win_len"] << 16)
    words[DW_ROT_FREQ] = cfg["rot_freq"] & 0xFFFFFFFF
    words[DW_CODE_SLIP] = cfg["code_slip"] & 0xFFFFFFFF
    words[DW_SUB_SLIP] = cfg["sub_slip"] & 0xFFFFFFFF
    words[DW_PASS] = cfg["passes"] | (cfg["P"] << 16)
    words[DW_TICK_LO] = cfg["start_tick"] & 0xFFFFFFFF
    words[DW_TICK_HI] = cfg["start_tick"] >> 32
    words[DW_SPP_LO] = cfg["spp"] & 0xFFFFFFFF
    words[DW_SPP_HI] = cfg["spp"] >> 32
    words[DW_POINT_RATE] = cfg["point_rate"]
    words[DW_CARR_FREQ] = cfg["carr_freq"] & 0xFFFFFFFF
    words[DW_CARR_RATE] = cfg["carr_rate"] & 0xFFFFFFFF
    words[DW_CARR_PHASE] = cfg["carr_phase"] & 0xFFFFFFFF
    words[DW_SUB_FREQ] = cfg["sub_freq"] & 0xFFFFFFFF
    words[DW_GEN_LEN] = cfg["gen_len"]
    words[DW_CHIP_RATE] = cfg["chip_rate"]
    words[DW_CODE_PHASE] = cfg["code_phase"]
    return [word & 0xFFFFFFFF for word in words]


def descriptor(cfg):
    value = 0
    for index, word in enumerate(descriptor_words(cfg)):
        value |= word << (32 * index)
    return value


class SampleSource:
    """2-bit samples by index n from sample 0 of the job."""

    def __init__(self, seed, constant=None):
        self.rng = random.Random(seed)
        self.constant = constant
        self.cache = {}

    def __call__(self, n):
        if self.constant is not None:
            return self.constant
        if n not in self.cache:
            self.cache[n] = (self.rng.randrange(4), self.rng.randrange(4))
        return self.cache[n]


class WipeEnv(regbus.FallingEdgeRegisters):
    unit = "wipe"

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = dut._log
        self.reader_gap = 0.2
        self.take_delay = (0, 20)
        self.seek_cycles = 12
        self.err_at = None
        self.errors = []
        self.requests = []
        self.blocks = []
        self.nco_checks = 0
        self.accept_cycles = []
        self.job = None
        self.window = None
        self.generator_commands = dict(load=0, restore=0, mark=0)

    # clock, reset and the stand-ins
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CORE_PERIOD_PS, unit="ps").start())
        for name in ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_start",
                     "ctl_job_desc", "ctl_job_abort", "snap_rd0_valid", "snap_rd0_i", "snap_rd0_q",
                     "snap_rd0_last", "snap_rd0_err", "cgen_acq_ready", "cgen_acq_chip",
                     "cgen_acq_slot", "fft_blk_take"):
            getattr(dut, name).value = 0
        dut.core_rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_core)
        await FallingEdge(dut.clk_core)
        dut.core_rst_n.value = 1
        cocotb.start_soon(self._counter())
        cocotb.start_soon(self._reader())
        cocotb.start_soon(self._generator())
        cocotb.start_soon(self._engine())

    async def _counter(self):
        while True:
            await FallingEdge(self.dut.clk_core)
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_core)

    # job control
    def expect(self, cfg, samples, code, slots):
        """Expected requests and blocks of a job, from the reference."""
        requests, blocks = [], []
        if cfg["segment"]:
            code_blocks = 0
            for tag in ref.seg_blocks(cfg):
                if tag["kind"] == 0:
                    # code blocks come segment by segment, then plane by plane, then pass by pass
                    j = code_blocks % cfg["segments"]
                    h = (code_blocks // cfg["segments"]) % cfg["planes"]
                    p = code_blocks // (cfg["segments"] * cfg["planes"])
                    code_blocks += 1
                    result = ref.seg_code_block(cfg, code, j, p, h, slots)
                else:
                    result = ref.seg_data_block(cfg, samples, tag)
                    win = result["window"]
                    if win["length"]:
                        requests.append(dict(tag=tag, **win, s=0, freq32=result["freq32"],
                                             end_phase=result["end_phase"],
                                             end_freq=result["end_freq"]))
                blocks.append(dict(tag=tag, **result))
            self._cross_check_segmented(cfg, samples, blocks)
            return requests, blocks
        for tag in ref.blocks(cfg):
            if tag["kind"] == 0:
                result = ref.code_block(cfg, code, slots)
            else:
                result = ref.data_block(cfg, samples, tag)
                win = result["window"]
                if win["length"]:
                    requests.append(dict(tag=tag, **win, s=tag["s"],
                                         end_phase=result["end_phase"],
                                         end_freq=result["end_freq"]))
            blocks.append(dict(tag=tag, **result))
        self._cross_check(cfg, samples, blocks)
        return requests, blocks

    def _cross_check(self, cfg, samples, blocks):
        """The project model's data blocks must agree with wipe_ref before either is trusted."""
        words = descriptor_words(cfg)
        needed = model_wipe.samples_needed(words) + 1
        codes = [samples(n) for n in range(needed)]
        i_codes = np.array([code[0] for code in codes], dtype=np.int64)
        q_codes = np.array([code[1] for code in codes], dtype=np.int64)
        for block in blocks[1:]:
            tag = block["tag"]
            other = model_wipe.data_block(words, i_codes, q_codes, tag["p"], tag["h"], tag["s"])
            # Compare the folded store values, which the normalization rule does not touch.
            # A model exponent of 0 or below is an exact left shift; a positive one has
            # rounded, and then its values must be the store values halved as specified.
            if other.exp <= 0:
                values = [(re >> -other.exp, im >> -other.exp)
                          for re, im in zip(other.re.tolist(), other.im.tolist())]
                same_values = values == block["store"]
            else:
                same_values = other.exp == block["exp"] and list(
                    zip(other.re.tolist(), other.im.tolist())) == block["out"]
            same = other.sat_count == block["saturations"] and same_values
            assert same, f"mgn_model.wipe and wipe_ref disagree on block {tag}"

    def _cross_check_segmented(self, cfg, samples, blocks):
        """The project model's segmented data blocks must agree with wipe_ref."""
        words = descriptor_words(cfg)
        needed = max(b["window"]["n0"] + b["window"]["length"] for b in blocks if "window" in b) + 1
        codes = [samples(n) for n in range(needed)]
        i_codes = np.array([code[0] for code in codes], dtype=np.int64)
        q_codes = np.array([code[1] for code in codes], dtype=np.int64)
        for block in blocks:
            tag = block["tag"]
            if tag["kind"] == 0:
                continue
            other = model_segment.data_segment(words, i_codes, q_codes, tag["p"], tag["h"],
                                               tag["seg"], tag["row"], tag["bin"])
            got = list(zip(other.re.tolist(), other.im.tolist()))
            same = (other.exp == block["exp"] and got == block["out"]
                    and other.sat_count == block["saturations"])
            assert same, f"mgn_model.segment and wipe_ref disagree on block {tag}"

    async def start_job(self, cfg, samples=None, code=None):
        """code lists the chips by generator position: both L2C codes interleaved, CM first, when
        the generator runs both."""
        dut = self.dut
        samples = samples or SampleSource(self.rng.randrange(1 << 30))
        both = ref.both_codes(cfg)
        length = (cfg["gen_len"] + 1) * (2 if both else 1)
        code = code or [self.rng.randrange(2) for _ in range(length)]
        assert len(code) == length
        slots = [position % 2 for position in range(length)] if both else [0] * length
        requests, blocks = self.expect(cfg, samples, code, slots)
        self.generator_commands = dict(load=0, restore=0, mark=0)
        self.job = dict(cfg=cfg, samples=samples, code=code, slots=slots, both=both,
                        t0=ref.first_tick(cfg["start_tick"],
                        cfg["rate"]), requests=requests, blocks=blocks, request_index=0,
                        block_index=0, sat_expected=sum(b["saturations"] for b in blocks))
        await FallingEdge(dut.clk_core)
        assert int(dut.wipe_idle.value) == 1, "wipe not idle at job start"
        dut.ctl_job_desc.value = descriptor(cfg)
        dut.ctl_job_start.value = 1
        await FallingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        return self.job

    async def wait_idle(self, limit):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_core)
            if int(self.dut.wipe_idle.value):
                return
        raise AssertionError(f"wipe not idle after {limit} cycles")

    async def run_job(self, cfg, samples=None, code=None, limit=200000):
        job = await self.start_job(cfg, samples, code)
        await self.wait_idle(limit)
        await self.cycles(2)
        self.check_job_complete()
        return job

    def check_job_complete(self):
        job = self.job
        assert not self.errors, "; ".join(self.errors[:5])
        assert job["block_index"] == len(job["blocks"]), (
            f"{job['block_index']} of {len(job['blocks'])} blocks read")
        assert job["request_index"] == len(job["requests"]), (
            f"{job['request_index']} of {len(job['requests'])} windows requested")

    async def reset_pulse(self):
        """core_rst_n low for three cycles in the middle of traffic."""
        dut = self.dut
        dut.core_rst_n.value = 0
        self.window = None
        dut.snap_rd0_valid.value = 0
        dut.snap_rd0_last.value = 0
        dut.fft_blk_take.value = 0
        await self.cycles(3)
        dut.core_rst_n.value = 1

    async def abort(self):
        self.dut.ctl_job_abort.value = 1
        await FallingEdge(self.dut.clk_core)
        self.dut.ctl_job_abort.value = 0

    # snapshot reader 0
    def _check_nco(self, where, phase, freq):
        dut = self.dut
        got_phase = int(dut.u_fill.nco_phase_q.value)
        got_freq = int(dut.u_fill.nco_freq_q.value)
        if (got_phase, got_freq) != (phase, freq):
            self.errors.append(f"NCO at {where}: phase {got_phase:012x} freq {got_freq:012x}, "
                               f"expected {phase:012x} {freq:012x}")
        self.nco_checks += 1

    async def _reader(self):
        dut = self.dut
        self.window = None
        while True:
            await FallingEdge(dut.clk_core)
            dut.snap_rd0_err.value = 0
            if self.window is not None and int(dut.wipe_rd_cancel.value):
                self.window = None
                dut.snap_rd0_valid.value = 0
                dut.snap_rd0_last.value = 0
                continue
            if int(dut.wipe_rd_req.value):
                if self.window is not None:
                    self.errors.append("request while the window is open")
                self.window = self._open_window(int(dut.wipe_rd_tick.value),
                                                int(dut.wipe_rd_len.value))
                continue
            if self.window is None:
                dut.snap_rd0_valid.value = 0
                dut.snap_rd0_last.value = 0
                continue

            # a window streams
            if self.window["end_check"]:
                self._check_nco("window end", self.window["end_phase"], self.window["end_freq"])
                self.window = None
                dut.snap_rd0_valid.value = 0
                dut.snap_rd0_last.value = 0
                continue
            if not self.window["presented"]:
                if self.err_at is not None and self.window["sent"] == self.err_at[0] \
                        and self.window["number"] == self.err_at[2]:
                    dut.snap_rd0_valid.value = 0
                    dut.snap_rd0_last.value = 0
                    dut.snap_rd0_err.value = self.err_at[1]
                    self.window = None
                    continue
                if self.rng.random() < self.reader_gap:
                    dut.snap_rd0_valid.value = 0
                    continue
                i_code, q_code = self.job["samples"](self.window["n"] + self.window["sent"])
                dut.snap_rd0_i.value = i_code
                dut.snap_rd0_q.value = q_code
                dut.snap_rd0_last.value = int(self.window["sent"] == self.window["length"] - 1)
                dut.snap_rd0_valid.value = 1
                self.window["presented"] = True
            if int(dut.wipe_rd_ready.value):
                self.window["accepts"] += 1
                self.window["sent"] += 1
                self.window["presented"] = False
                if self.window["sent"] == self.window["length"]:
                    self.accept_cycles.append((self.window["length"],
                                               self.cycle - self.window["opened"]))
                    self.window["end_check"] = self.window["expected"] is not None
                    if not self.window["end_check"]:
                        self.window = None

    def _open_window(self, tick, length):
        job = self.job
        rate = ref.TICKS_PER_SAMPLE[job["cfg"]["rate"]]
        n = -((job["t0"] - tick) // rate)
        index = job["request_index"]
        expected = job["requests"][index] if index < len(job["requests"]) else None
        job["request_index"] += 1
        self.requests.append((tick, length, self.cycle))
        if expected is None:
            self.errors.append(f"unexpected window request tick {tick} length {length}")
        else:
            if (tick, length) != (expected["tick"], expected["length"]):
                self.errors.append(f"window {index}: tick {tick} length {length}, expected "
                                   f"{expected['tick']} {expected['length']}")
            if "freq32" in expected:
                phase, freq = ref.nco_closed_freq(job["cfg"], expected["freq32"], expected["n0"])
                summed = ref.nco_summed_freq(job["cfg"], expected["freq32"], expected["n0"])
            else:
                phase, freq = ref.nco_closed(job["cfg"], expected["s"], expected["n0"])
                summed = ref.nco_summed(job["cfg"], expected["s"], expected["n0"])[-1]
            if summed != phase:
                self.errors.append("reference closed form disagrees with the running sum")
            self._check_nco(f"window {index} start", summed, freq)
        return dict(n=n, length=length, sent=0, presented=False, accepts=0, opened=self.cycle,
                    number=index, expected=expected, end_check=False,
                    end_phase=expected["end_phase"] if expected else 0,
                    end_freq=expected["end_freq"] if expected else 0)

    # acquisition code generator
    async def _generator(self):
        """Generator of doc/cgen.rst by position: load, step, bookmark mark and restore."""
        dut = self.dut
        position = 0
        bookmark = 0
        seek_left = 0
        ready = 0
        pending_step = False
        while True:
            await FallingEdge(dut.clk_core)
            if self.job is None:
                continue
            length = len(self.job["code"])
            if pending_step and ready:
                position = (position + 1) % length
            pending_step = False
            if seek_left:
                seek_left -= 1
                if seek_left == 0:
                    ready = 1
            if ready:
                # a new job may bring a shorter code than the one the index ran on
                dut.cgen_acq_chip.value = self.job["code"][position % length]
                dut.cgen_acq_slot.value = self.job["slots"][position % length]
            dut.cgen_acq_ready.value = ready
            if int(dut.wipe_gen_mark.value):
                self.generator_commands["mark"] += 1
                if not ready:
                    self.errors.append("bookmark marked while not ready")
                bookmark = position
            if int(dut.wipe_gen_restore.value):
                self.generator_commands["restore"] += 1
                if not ready:
                    self.errors.append("bookmark restored while not ready")
                position = bookmark
                ready = 0
                seek_left = 2
            elif int(dut.wipe_gen_load.value):
                self.generator_commands["load"] += 1
                chip = int(dut.wipe_gen_chip.value)
                position = (2 * chip if self.job["both"] else chip) % length
                ready = 0
                seek_left = self.seek_cycles + 1
            elif int(dut.wipe_gen_step.value):
                if not ready:
                    self.errors.append("generator step while not ready")
                pending_step = True

    # correlation engine
    async def _engine(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_core)
            if int(dut.wipe_out_valid.value):
                self.errors.append(f"output sample outside a read-out at cycle {self.cycle}")
            if not int(dut.wipe_blk_ready.value):
                continue
            delay = self.rng.randint(*self.take_delay)
            for _ in range(delay):
                await FallingEdge(dut.clk_core)
            if not int(dut.wipe_blk_ready.value):
                continue
            await self._take_block()

    async def _take_block(self):
        dut = self.dut
        job = self.job
        tags = dict(kind=int(dut.wipe_blk_kind.value), p=int(dut.wipe_blk_pass.value),
                    h=int(dut.wipe_blk_plane.value), s=int(dut.wipe_blk_sub.value),
                    bin=int(dut.wipe_blk_bin.value), seg=int(dut.wipe_blk_seg.value),
                    row=int(dut.wipe_blk_row.value), last_pass=int(dut.wipe_blk_last_pass.value),
                    last=int(dut.wipe_blk_last.value))
        exponent = ref.signed(int(dut.wipe_blk_exp.value), 6)
        dut.fft_blk_take.value = 1
        await FallingEdge(dut.clk_core)
        dut.fft_blk_take.value = 0
        n_points = 1 << job["cfg"]["log2n"]
        if job["block_index"] < len(job["blocks"]):
            n_points = len(job["blocks"][job["block_index"]]["out"])
        delay = 1
        while not int(dut.wipe_out_valid.value):
            await FallingEdge(dut.clk_core)
            delay += 1
            if delay > 8:
                break
        samples = []
        while int(dut.wipe_out_valid.value) and len(samples) < n_points:
            samples.append((ref.signed(int(dut.wipe_out_re.value), 16),
                            ref.signed(int(dut.wipe_out_im.value), 16)))
            await FallingEdge(dut.clk_core)
        if int(dut.wipe_out_valid.value):
            self.errors.append("read-out longer than N samples")
        index = job["block_index"]
        job["block_index"] += 1
        self.blocks.append(dict(tags=tags, exp=exponent, out=samples, delay=delay))
        if delay != 3:
            self.errors.append(f"block {index}: first sample {delay} cycles after the take")
        if len(samples) != n_points:
            self.errors.append(f"block {index}: {len(samples)} samples without a gap, expected "
                               f"{n_points}")
        if index >= len(job["blocks"]):
            self.errors.append(f"unexpected block {index} {tags}")
            return
        expected = job["blocks"][index]
        if tags != expected["tag"]:
            self.errors.append(f"block {index}: tags {tags}, expected {expected['tag']}")
        if exponent != expected["exp"]:
            self.errors.append(f"block {index}: exponent {exponent}, expected {expected['exp']}")
        if samples != expected["out"]:
            wrong = [k for k, (got, want) in enumerate(zip(samples, expected["out"])) if got != want]
            first = wrong[0] if wrong else len(samples)
            self.errors.append(
                f"block {index} {tags}: {len(wrong)} samples differ, first at point {first}: "
                f"{samples[first] if first < len(samples) else None} expected "
                f"{expected['out'][first] if first < len(expected['out']) else None}")

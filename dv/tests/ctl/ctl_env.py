"""Testbench environment for mgn_ctl: register map, unit stand-ins, memory."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiSlaveWrite, AxiWriteBus

CLK_PS = 16292
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# Control window, as doc/regs/ctl.rst gives it
REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "IRQ_STATUS": 0x008,
    "IRQ_ENABLE": 0x00C,
    "QUEUE_STATUS": 0x010,
    "PUSH": 0x014,
    "PUSH_RESULT": 0x018,
    "LAST_SEQ": 0x01C,
    "ABORT": 0x020,
    "ABORT_FLUSH": 0x024,
    "RUNNING_SEQ": 0x028,
    "RING_BASE": 0x02C,
    "RING_SIZE": 0x030,
    "RING_WR": 0x034,
    "RING_RD": 0x038,
    "HELD_STATUS": 0x03C,
    "HELD_SEQ": 0x040,
    "HELD_ACK": 0x044,
    "AXI_ERR": 0x048,
}
DESC_BASE = 0x100
HELD_BASE = 0x200

# name: (access, reset, writable bits)
REG_SPEC = {
    "ID": ("RO", 0x4D474E31, 0),
    "VERSION": ("RO", 0x00010000, 0),
    "IRQ_STATUS": ("W1C", 0, 0x3FF),
    "IRQ_ENABLE": ("RW", 0, 0x1FFF),
    "QUEUE_STATUS": ("RO", 0, 0),
    "PUSH": ("W1P", 0, 0),
    "PUSH_RESULT": ("RO", 0, 0),
    "LAST_SEQ": ("RO", 0xFFFFFFFF, 0),
    "ABORT": ("WO", 0, 0),
    "ABORT_FLUSH": ("WO", 0, 0),
    "RUNNING_SEQ": ("RO", 0, 0),
    "RING_BASE": ("RW", 0, 0xFFFFFF00),
    "RING_SIZE": ("RW", 0, 0xF),
    "RING_WR": ("RO", 0, 0),
    "RING_RD": ("RW", 0, 0xFFFF),
    "HELD_STATUS": ("RO", 0, 0),
    "HELD_SEQ": ("RO", 0, 0),
    "HELD_ACK": ("W1P", 0, 0),
    "AXI_ERR": ("W1C", 0, 0xF),
}

IRQ = {
    "REPORT": 0,
    "REFUSED": 1,
    "AXI_ERR": 2,
    "HELD": 3,
    "GAP_A": 4,
    "GAP_B": 5,
    "OVF": 6,
    "SNAP": 7,
    "HIST": 8,
    "QUEUE_EMPTY": 9,
}

REF = {
    "NONE": 0,
    "FULL": 1,
    "LOG2N": 2,
    "CELLS": 3,
    "BINS": 4,
    "PLANES": 5,
    "PASSES": 6,
    "PREFILT": 7,
    "WINDOW": 8,
    "RATE": 9,
    "DETECTOR": 10,
    "UNSUPPORTED": 11,
    "GEN": 12,
    "ROT": 13,
    "DUMP_ADDR": 14,
    "BRANCHES": 15,
    "CANDS": 16,
    "OVERLAY": 17,
    "SEG_DETECTOR": 18,
    "CODE_PLANES": 19,
    "SLOT_KEEP": 20,
    "MEM_RATE": 21,
    "MEM_RANGE": 22,
    "MEM_OVL": 23,
    "BOC_RATE": 24,
}

ST = {"OK": 0, "ABORTED": 1, "LAPPED": 2, "NODATA": 3, "GAP": 4, "CONFIG": 5}

UNITS = ["fe", "snap", "cgen", "wipe", "fft", "det", "pk", "icm", "gpc", "trk", "lpa"]
CHAIN = ["snap", "cgen", "wipe", "fft", "det", "pk", "gpc"]
APB_LIMIT = 48

DESC_DEFAULT = {
    "STREAM": 0,
    "BAND": 0,
    "RATE": 0,
    "DETECTOR": 1,
    "DUMP": 0,
    "EXCISE": 0,
    "SEGMENT": 0,
    "SEGMENTS": 0,
    "LOG2N": 8,
    "TAG": 0,
    "NROT": 4,
    "NSUB": 2,
    "PLANES": 1,
    "HOFF": 0,
    "ROT_FIRST": 0,
    "ROT_STEP": 1,
    "PASSES": 4,
    "P": 1,
    "WIN_START": 0,
    "WIN_LEN": 0,
    "GEN_MODE": 0,
    "G1_LEN": 10,
    "G2_LEN": 10,
    "OVL_LEN": 0,
    "OVL_EN": 0,
    "DUMP_ADDR": 0,
}

# word, lsb, width
DESC_FIELDS = {
    "STREAM": (0, 0, 1),
    "BAND": (0, 1, 2),
    "RATE": (0, 3, 2),
    "DETECTOR": (0, 5, 3),
    "DUMP": (0, 8, 1),
    "EXCISE": (0, 9, 1),
    "SEGMENT": (0, 10, 1),
    "LOG2N": (0, 12, 4),
    "SEGMENTS": (0, 16, 8),
    "TAG": (0, 24, 8),
    "NROT": (1, 0, 8),
    "NSUB": (1, 8, 4),
    "PLANES": (1, 16, 7),
    "CODE_PLANES": (1, 23, 1),
    "HOFF": (1, 24, 8),
    "ROT_FIRST": (2, 0, 16),
    "ROT_STEP": (2, 16, 16),
    "PASSES": (3, 0, 16),
    "P": (3, 16, 5),
    "GPC_M": (3, 24, 5),
    "WIN_START": (4, 0, 16),
    "WIN_LEN": (4, 16, 16),
    "GEN_MODE": (16, 0, 2),
    "G1_LEN": (16, 4, 5),
    "G2_LEN": (16, 9, 5),
    "OVL_LEN": (16, 14, 5),
    "OVL_EN": (16, 19, 1),
    "SLOT_KEEP": (16, 20, 2),
    "OVL_MEM": (16, 22, 1),
    "BOC_K": (16, 24, 4),
    "BOC_COS": (16, 28, 1),
    "GEN_LEN": (17, 0, 20),
    "MEM_BASE": (18, 0, 13),
    "OVL_BASE": (20, 0, 13),
    "OVL_MLEN": (22, 0, 12),
    "CHIP_RATE": (24, 0, 32),
    "CAND_N": (28, 16, 7),
    "CAND_SRC": (28, 23, 1),
    "DUMP_ADDR": (29, 0, 32),
}


def make_desc(**fields):
    """32 descriptor words; unnamed words carry a pattern so copies can be checked."""
    values = dict(DESC_DEFAULT)
    values.update(fields)
    words = [0] * 32
    for word in range(32):
        if word not in (0, 1, 2, 3, 4, 16, 29):
            words[word] = (0x5A000000 | (word << 16) | (values["TAG"] << 4)) & MASK32
    for name, value in values.items():
        word, lsb, width = DESC_FIELDS[name]
        words[word] &= ~(((1 << width) - 1) << lsb) & MASK32
        words[word] |= (value & ((1 << width) - 1)) << lsb
    return words


def pk_word(seq, idx):
    """What the peak stand-in offers on pk_rpt_word for word idx of job seq."""
    return ((seq + 1) * 0x9E3779B97F4A7C15 + (idx + 1) * 0xC2B2AE3D27D4EB4F) & MASK64


def dump_word(seq, idx):
    return ((seq & 0xFFFF) << 48) | (0xD0 << 40) | (idx & 0xFFFFFFFF)


def expected_report(seq, tag, status, reached_pk, dump_err=False):
    """Report words as doc/interface.rst and doc/ctl.rst define them."""
    word0 = seq | (tag << 32) | (status << 40) | (int(dump_err) << 51)
    if reached_pk:
        word0 |= pk_word(seq, 0) & (0x7 << 48)
    words = [word0]
    for idx in range(1, 32):
        words.append(pk_word(seq, idx) if reached_pk else 0)
    return words


class ErrorMemory:
    """AXI slave target: a sparse byte store that refuses writes to chosen ranges."""

    def __init__(self):
        self.data = {}
        self.error_ranges = []
        self.refuse = None
        self.beats = []

    async def write(self, address, data):
        self.beats.append(address)
        for low, high in self.error_ranges:
            if low <= address < high:
                raise ValueError("injected error")
        if self.refuse is not None and self.refuse(address, data):
            raise ValueError("injected error")
        for offset, value in enumerate(data):
            self.data[address + offset] = value

    def read64(self, address):
        return int.from_bytes(bytes(self.data.get(address + i, 0) for i in range(8)), "little")

    def written(self, address):
        return address in self.data

    def clear(self):
        self.data.clear()
        self.beats.clear()


class JobPlan:
    """How the chain stand-in behaves for one job, chosen by TAG."""

    def __init__(self, run=20, dump_words=0, err=None, hang=False, abort_idle=6, valid_prob=0.7, last_word=True,
                 pk_delay=4):
        self.run = run
        self.dump_words = dump_words
        self.last_word = last_word
        self.pk_delay = pk_delay
        self.err = err
        self.hang = hang
        self.abort_idle = abort_idle
        self.valid_prob = valid_prob


class CtlEnv:
    """Clock, reset, APB master, AXI slave and the stand-ins for the other units."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.rng = random.Random(seed if seed is not None else cocotb.RANDOM_SEED)
        self.mem = ErrorMemory()
        self.unit_mode = {unit: "normal" for unit in UNITS}
        self.unit_regs = {unit: {} for unit in UNITS}
        self.unit_requests = {unit: [] for unit in UNITS}
        self.plans = {}
        self.default_plan = JobPlan()
        self.started = []
        self.aborts_seen = 0
        self.hold_busy = set()
        self.apb_cycles = []
        self.pk_done_cycles = []
        self.det_done_cycles = []
        self.cycle = 0
        self.job = None
        self.job_seq_for_pk = 0
        self.rb_pending = {}
        self.wait_states = []
        self._waits = 0
        self.decerr = False
        self.b_delay = None
        self.on_response = None
        self.apb = None
        self.axi = None

    # start-up
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CLK_PS, unit="ps").start())
        dut.core_rst_n.value = 0
        for name in ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"]:
            getattr(dut, name).value = 0
        for unit in UNITS:
            getattr(dut, f"{unit}_rb_ack").value = 0
            getattr(dut, f"{unit}_rb_rdata").value = 0
            getattr(dut, f"{unit}_rb_err").value = 0
        for unit in CHAIN:
            getattr(dut, f"{unit}_idle").value = 1
        for name in ["fe_a_rate", "fe_a_band", "fe_b_rate", "fe_b_band", "wipe_job_err"]:
            getattr(dut, name).value = 0
        for name in ["det_dump_valid", "det_dump_data", "det_dump_last", "det_done", "pk_done"]:
            getattr(dut, name).value = 0
        for name in ["fe_evt_gap_a", "fe_evt_gap_b", "fe_evt_ovf", "fe_evt_hist", "snap_evt",
                     "icm_irq", "trk_irq", "lpa_irq"]:
            getattr(dut, name).value = 0
        # the confirmation stand-in is done whenever the peaks are
        dut.gpc_done.value = 1
        self.set_rpt_word(0)

        self.apb = ApbMaster(ApbBus.from_prefix(dut, None), dut.clk_core, timeout_max=200)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.axi = AxiSlaveWrite(
            AxiWriteBus.from_prefix(dut, "m_axi"),
            dut.clk_core,
            dut.core_rst_n,
            target=self.mem,
            reset_active_level=False,
        )
        self.axi.log.setLevel("WARNING")
        self.set_backpressure(0.0)
        send = self.axi.b_channel.send

        # b_delay draws the cycles between a burst's last beat and its response,
        # and on_response sees the burst's last beat address and its answer
        async def send_response(response):
            if self.decerr and int(response.bresp) == 2:
                response.bresp = 3
            delay = self.b_delay() if self.b_delay is not None else 0
            if delay:
                await ClockCycles(dut.clk_core, delay)
            if self.on_response is not None:
                self.on_response(self.mem.beats[-1], int(response.bresp))
            await send(response)

        self.axi.b_channel.send = send_response

        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._pk_word_loop())
        await ClockCycles(dut.clk_core, 3)
        await self.release_reset()

    async def release_reset(self):
        await Timer(CLK_PS // 3, unit="ps")
        self.dut.core_rst_n.value = 1
        await RisingEdge(self.dut.clk_core)

    def set_rpt_word(self, value):
        """The report word stand-ins: peaks, excision and confirmation offer the same word."""
        for name in ["pk_rpt_word", "fft_rpt_word", "gpc_rpt_word"]:
            getattr(self.dut, name).value = value

    def set_backpressure(self, stall):
        def pauses():
            while True:
                yield self.rng.random() < stall

        self.axi.aw_channel.set_pause_generator(pauses())
        self.axi.w_channel.set_pause_generator(pauses())
        self.axi.b_channel.set_pause_generator(pauses())

    # register access
    async def read(self, addr, err=False):
        start = self.cycle
        value = await self.apb.read(addr, error_expected=err)
        self.apb_cycles.append(self.cycle - start)
        return value

    async def write(self, addr, value, strb=-1, err=False):
        start = self.cycle
        await self.apb.write(addr, value & MASK32, strb=strb, error_expected=err)
        self.apb_cycles.append(self.cycle - start)

    async def reg(self, name):
        return await self.read(REG[name])

    async def set_reg(self, name, value, err=False):
        await self.write(REG[name], value, err=err)

    async def push(self, words):
        """Stage and push a descriptor; returns (accepted, reason, seq)."""
        for idx, word in enumerate(words):
            await self.write(DESC_BASE + 4 * idx, word)
        await self.write(REG["PUSH"], 1)
        result = await self.reg("PUSH_RESULT")
        seq = await self.reg("LAST_SEQ")
        return bool(result >> 8 & 1), result & 0xFF, seq

    async def wait_reports(self, count, limit=20000):
        for _ in range(limit // 50):
            if await self.reg("RING_WR") >= count:
                return
            await ClockCycles(self.dut.clk_core, 50)
        raise AssertionError(f"RING_WR did not reach {count}")

    async def wait_queue_idle(self, limit=40000):
        for _ in range(limit // 50):
            status = await self.reg("QUEUE_STATUS")
            if status == 0:
                return
            await ClockCycles(self.dut.clk_core, 50)
        raise AssertionError("queue did not drain")

    async def wait_for(self, predicate, what, limit=20000):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk_core)
        raise AssertionError(f"timed out waiting for {what}")

    async def wait_started(self, count, limit=20000):
        await self.wait_for(lambda: len(self.started) >= count, f"job {count - 1} to start", limit)

    def ring_report(self, base, entry):
        return [self.mem.read64(base + 256 * entry + 8 * idx) for idx in range(32)]

    async def pulse(self, name):
        getattr(self.dut, name).value = 1
        await RisingEdge(self.dut.clk_core)
        getattr(self.dut, name).value = 0

    # reset of the core domain with its peers
    async def core_reset(self, cycles=5):
        dut = self.dut
        dut.core_rst_n.value = 0
        self.apb.clear()
        self.apb._restart()
        dut.psel.value = 0
        dut.penable.value = 0
        self._chain_reset()
        await ClockCycles(dut.clk_core, cycles)

    # stand-ins, one loop for every unit so each cycle costs one trigger
    def _chain_reset(self):
        self.job = None
        self.hold_busy = set()
        self.rb_pending = {}

    async def _pk_word_loop(self):
        dut = self.dut
        while True:
            await dut.ctl_rpt_idx.value_change
            seq = self.job_seq_for_pk
            self.set_rpt_word(pk_word(seq, int(dut.ctl_rpt_idx.value)))

    async def _cycle_loop(self):
        dut = self.dut
        self._chain_reset()
        clk = dut.clk_core
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if not dut.core_rst_n.value:
                self._drive_idle_outputs()
                continue
            self._apb_monitor()
            self._register_bus()
            self._chain()

    def _apb_monitor(self):
        # wait states of each access: access-phase cycles with pready low
        dut = self.dut
        if int(dut.psel.value) and int(dut.penable.value):
            if int(dut.pready.value):
                self.wait_states.append(self._waits)
                self._waits = 0
            else:
                self._waits += 1

    def _drive_idle_outputs(self):
        dut = self.dut
        for unit in UNITS:
            getattr(dut, f"{unit}_rb_ack").value = 0
            getattr(dut, f"{unit}_rb_rdata").value = 0
            getattr(dut, f"{unit}_rb_err").value = 0
        dut.det_dump_valid.value = 0
        dut.det_dump_last.value = 0
        dut.det_done.value = 0
        dut.pk_done.value = 0
        dut.wipe_job_err.value = 0
        for unit in CHAIN:
            getattr(dut, f"{unit}_idle").value = 1

    def _register_bus(self):
        dut = self.dut
        for unit in UNITS:
            getattr(dut, f"{unit}_rb_ack").value = 0
            getattr(dut, f"{unit}_rb_rdata").value = 0
            getattr(dut, f"{unit}_rb_err").value = 0
        for unit in UNITS:
            if int(getattr(dut, f"ctl_rb_req_{unit}").value):
                write = int(dut.ctl_rb_write.value)
                addr = int(dut.ctl_rb_addr.value)
                wdata = int(dut.ctl_rb_wdata.value)
                self.unit_requests[unit].append((write, addr, wdata))
                mode = self.unit_mode[unit]
                if mode == "silent":
                    continue
                delay = mode if isinstance(mode, int) else self.rng.randint(1, 16)
                self.rb_pending[unit] = [delay, write, addr, wdata]
        for unit, entry in list(self.rb_pending.items()):
            entry[0] -= 1
            if entry[0] > 0:
                continue
            del self.rb_pending[unit]
            _, write, addr, wdata = entry
            unmapped = addr >= 0x800
            getattr(dut, f"{unit}_rb_ack").value = 1
            getattr(dut, f"{unit}_rb_err").value = int(unmapped)
            if write and not unmapped:
                self.unit_regs[unit][addr] = wdata
            if not write and not unmapped:
                getattr(dut, f"{unit}_rb_rdata").value = self.unit_regs[unit].get(
                    addr, (UNITS.index(unit) << 24) | addr
                )

    def _chain(self):
        dut = self.dut
        dut.det_done.value = 0
        dut.pk_done.value = 0
        dut.wipe_job_err.value = 0
        job = self.job

        if int(dut.ctl_job_abort.value) and job is not None:
            self.aborts_seen += 1
            job["aborted"] = True
            job["idle_at"] = self.cycle + job["plan"].abort_idle
            dut.det_dump_valid.value = 0
            dut.det_dump_last.value = 0

        if int(dut.ctl_job_start.value):
            desc_bits = int(dut.ctl_job_desc.value)
            words = [(desc_bits >> (32 * idx)) & MASK32 for idx in range(32)]
            seq = int(dut.ctl_job_seq.value)
            tag = words[0] >> 24
            plan = self.plans.get(tag, self.default_plan)
            job = {
                "seq": seq,
                "words": words,
                "plan": plan,
                "t0": self.cycle,
                "sent": 0,
                "aborted": False,
                "idle_at": None,
                "pk_at": None,
                "done": False,
            }
            self.job = job
            self.job_seq_for_pk = seq
            self.set_rpt_word(pk_word(seq, int(dut.ctl_rpt_idx.value)))
            self.started.append((seq, words))
            busy = [unit for unit in CHAIN if self.rng.random() < 0.5] or ["fft"]
            for unit in busy:
                getattr(dut, f"{unit}_idle").value = 0
            return

        for unit in CHAIN:
            if unit in self.hold_busy:
                getattr(dut, f"{unit}_idle").value = 0
            elif job is None:
                getattr(dut, f"{unit}_idle").value = 1

        if job is None:
            return
        plan = job["plan"]
        age = self.cycle - job["t0"]

        if job["aborted"]:
            if self.cycle >= job["idle_at"]:
                self._job_idle()
            return

        if plan.err is not None and age == plan.err[0]:
            dut.wipe_job_err.value = plan.err[1]

        # dump stream, valid held until taken
        if age >= plan.run and job["sent"] < plan.dump_words:
            valid = int(dut.det_dump_valid.value)
            if valid and int(dut.ctl_dump_ready.value):
                job["sent"] += 1
                valid = 0
            if job["sent"] >= plan.dump_words:
                dut.det_dump_valid.value = 0
                dut.det_dump_last.value = 0
            elif not valid:
                offer = self.rng.random() < plan.valid_prob
                dut.det_dump_valid.value = int(offer)
                dut.det_dump_data.value = dump_word(job["seq"], job["sent"])
                dut.det_dump_last.value = int(offer and plan.last_word and job["sent"] == plan.dump_words - 1)
            return

        # a hanging job delivers its dump and then waits for an abort
        if plan.hang:
            return

        # done pulses
        if job["pk_at"] is None and age >= plan.run:
            job["pk_at"] = self.cycle + plan.pk_delay
            dut.det_done.value = 1
            self.det_done_cycles.append(self.cycle)
        elif job["pk_at"] is not None and self.cycle == job["pk_at"]:
            dut.pk_done.value = 1
            self.pk_done_cycles.append(self.cycle)
            job["done"] = True
        elif job["done"]:
            self._job_idle()

    def _job_idle(self):
        dut = self.dut
        for unit in CHAIN:
            if unit not in self.hold_busy:
                getattr(dut, f"{unit}_idle").value = 1
        dut.det_dump_valid.value = 0
        dut.det_dump_last.value = 0
        self.job = None

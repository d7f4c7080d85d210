"""Top-level bench environment: resets, APB master, AXI memory and sample player."""
import logging
import os
import pathlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Edge, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiRamWrite, AxiWriteBus

import regmap

CORE_PERIOD_PS = 16292
FE_PERIOD_PS = 3 * CORE_PERIOD_PS
MEMORY_SIZE = 2**32


class ApbError(Exception):
    pass


class ApbMaster:
    """APB4 master on clk_core, reset with rst_core_n like the block."""

    def __init__(self, tb, limit=64):
        self.tb = tb
        self.clk = tb.clk_core
        self.limit = limit
        self.lock = cocotb.triggers.Lock()
        self.accesses = 0
        self.errors = 0
        self.max_waits = 0
        self.idle()

    def idle(self):
        self.tb.psel.value = 0
        self.tb.penable.value = 0
        self.tb.pwrite.value = 0
        self.tb.paddr.value = 0
        self.tb.pwdata.value = 0
        self.tb.pstrb.value = 0
        self.tb.pprot.value = 0

    async def access(self, address, write, data=0, strobes=0xF, aligned=False):
        """One transfer. Returns (read data, pslverr, wait states)."""
        async with self.lock:
            if not aligned:
                await RisingEdge(self.clk)
            tb = self.tb
            tb.psel.value = 1
            tb.penable.value = 0
            tb.pwrite.value = int(write)
            tb.paddr.value = address & 0xFFFF
            tb.pwdata.value = data & 0xFFFFFFFF if write else 0
            tb.pstrb.value = strobes if write else 0
            tb.pprot.value = 0
            await RisingEdge(self.clk)
            tb.penable.value = 1
            waits = 0
            while True:
                await ReadOnly()
                if int(tb.pready.value):
                    rdata = int(tb.prdata.value)
                    error = bool(int(tb.pslverr.value))
                    await RisingEdge(self.clk)
                    break
                await RisingEdge(self.clk)
                waits += 1
                if waits > self.limit:
                    self.idle()
                    raise ApbError(f"no pready within {self.limit} cycles at 0x{address:04x}")
            self.idle()
            self.accesses += 1
            self.errors += int(error)
            self.max_waits = max(self.max_waits, waits)
            return rdata, error, waits

    async def read(self, address):
        rdata, error, _ = await self.access(address, False)
        if error:
            raise ApbError(f"pslverr on read of 0x{address:04x}")
        return rdata

    async def write(self, address, data, strobes=0xF):
        _, error, _ = await self.access(address, True, data, strobes)
        if error:
            raise ApbError(f"pslverr on write of 0x{address:04x}")


class AxiMemory(AxiRamWrite):
    """AXI slave memory that logs every beat and can answer chosen beats with SLVERR."""

    def __init__(self, tb):
        super().__init__(AxiWriteBus.from_prefix(tb, "m_axi"), tb.clk_core, tb.rst_core_n,
                         reset_active_level=False, size=MEMORY_SIZE)
        self.beats = []
        self.fail_address = None
        # injected errors are expected, so only real faults of the model are shown
        self.log.setLevel(logging.ERROR)

    async def _write(self, address, data):
        self.beats.append((address, bytes(data)))
        if self.fail_address is not None and self.fail_address(address):
            raise IOError(f"injected error at 0x{address:08x}")
        await super()._write(address, data)

    def set_pause(self, generator_factory):
        """Back-pressure on AW and W and delayed B, from one generator factory each."""
        if generator_factory is None:
            # clearing a generator leaves the channel in its last pause state
            for channel in (self.aw_channel, self.w_channel, self.b_channel):
                channel.clear_pause_generator()
                channel.pause = False
            return
        self.aw_channel.set_pause_generator(generator_factory())
        self.w_channel.set_pause_generator(generator_factory())
        self.b_channel.set_pause_generator(generator_factory())

    def qwords(self, address, count):
        data = self.read(address, 8 * count)
        return [int.from_bytes(data[8 * k:8 * k + 8], "little") for k in range(count)]


class SamplePlayer:
    """Drives the HDL sample player, which reads one line per clk_fe cycle."""

    PATH_CHARS = 512

    def __init__(self, tb):
        self.player = tb.player

    def idle(self, field_a=0, field_b=0):
        self.player.idle_a.value = field_a
        self.player.idle_b.value = field_b

    def play(self, path):
        text = str(pathlib.Path(path).resolve()).encode()
        if len(text) >= self.PATH_CHARS:
            raise ValueError(f"sample file path too long: {path}")
        self.player.path.value = int.from_bytes(text, "big")
        # the toggle lives in the testbench, because every test makes its own player object
        current = self.player.load.value
        self.player.load.value = 1 - int(current) if current.is_resolvable else 1

    def stop(self, folder):
        """Stop any file still playing, by loading an empty one."""
        empty = pathlib.Path(folder) / "no_samples.txt"
        empty.write_text("")
        self.play(empty)

    @property
    def active(self):
        return bool(int(self.player.active.value))

    @property
    def played(self):
        return int(self.player.played.value)


def start_clocks(tb):
    """Clocks from cocotb, for simulators where the testbench does not make them.
    Every test starts its own, because cocotb ends a test's tasks with the test."""
    # Start low, so the first edge comes after the testbench has pulsed the resets.
    Clock(tb.clk_core, CORE_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(tb.clk_fe, FE_PERIOD_PS, unit="ps").start(start_high=False)


class TopEnv:
    def __init__(self, tb):
        self.tb = tb
        self.clk = tb.clk_core
        self.log = tb._log
        if os.environ.get("MGN_COCOTB_CLOCKS") == "1":
            start_clocks(tb)
        self.regs = regmap.load()
        self.apb = ApbMaster(tb)
        self.mem = AxiMemory(tb)
        self.player = SamplePlayer(tb)
        self.build_dir = pathlib.Path(os.environ.get("MGN_BUILD_DIR", "build/top"))
        self.build_dir.mkdir(parents=True, exist_ok=True)

    # time
    async def cycles(self, count):
        """Wait count core cycles with one timer, ending just after a rising edge."""
        if count > 1:
            await Timer((count - 1) * CORE_PERIOD_PS, "ps")
        await RisingEdge(self.clk)

    def now_cycles(self):
        return int(self.tb.core_cycles.value)

    # resets
    async def reset(self, core=True, fe=True, cycles=8):
        if core:
            self.tb.rst_core_n.value = 0
            self.apb.idle()
        if fe:
            self.tb.rst_fe_n.value = 0
        await self.cycles(cycles)
        await FallingEdge(self.clk)
        if fe:
            self.tb.rst_fe_n.value = 1
        if core:
            self.tb.rst_core_n.value = 1
        await RisingEdge(self.clk)

    async def start(self):
        """Power-on reset of both domains, with the player quiet."""
        self.player.idle()
        self.player.stop(self.build_dir)
        await self.reset(core=True, fe=True, cycles=10)
        await self.cycles(4)

    # registers by name
    def address(self, window, name):
        return regmap.address(self.regs, window, name)

    async def read(self, window, name):
        return await self.apb.read(self.address(window, name))

    async def write(self, window, name, value):
        await self.apb.write(self.address(window, name), value)

    async def wait_for(self, condition, timeout_cycles, poll_cycles=100):
        """Poll a Python condition every poll_cycles core cycles."""
        waited = 0
        while not condition():
            if waited >= timeout_cycles:
                raise TimeoutError(f"condition not met in {timeout_cycles} cycles")
            await self.cycles(poll_cycles)
            waited += poll_cycles

    async def wait_signal(self, signal, value, timeout_cycles):
        """Wait until signal equals value, or fail after timeout_cycles."""
        deadline = Timer(timeout_cycles * CORE_PERIOD_PS, "ps")
        while int(signal.value) != value:
            result = await First(Edge(signal), deadline)
            if result is deadline:
                raise TimeoutError(f"{signal._name} did not become {value} in {timeout_cycles} cycles")

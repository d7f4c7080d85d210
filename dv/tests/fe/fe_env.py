"""Clocks, resets, sample driver, output monitor and register access for the mgn_fe bench."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import fe_ref
import regbus

CORE_PERIOD_PS = 16290
# A few picoseconds short of three core periods, so the phase between the clocks
# sweeps through a full core period over a couple of thousand samples.
FE_PERIOD_PS = 3 * CORE_PERIOD_PS - 10

# register offsets in the window
STATUS = 0x000
OVF_COUNT = 0x004
DROP_COUNT = 0x008
TICK_LO = 0x00C
TICK_HI = 0x010
STREAM_BASE = {"a": 0x100, "b": 0x200}
CTRL = 0x00
IF_FREQ = 0x04
DC_CTRL = 0x08
DC_I = 0x0C
DC_Q = 0x10
HIST_WIN = 0x14
GAP_COUNT = 0x18
MISS_COUNT = 0x1C
HIST_FILL = 0x20
HIST_I = 0x40
HIST_Q = 0x80

STATUS_GAP = {"a": 1 << 0, "b": 1 << 1}
STATUS_OVF = 1 << 2
STATUS_HIST = {"a": 1 << 3, "b": 1 << 4}


def signed(value, bits):
    value = int(value)
    return value - (1 << bits) if value >> (bits - 1) else value


def ctrl_word(enable, rate, band=0):
    return (enable & 1) | (rate << 1) | (band << 3)


class Sample:
    """What the bench drives on one stream in one clk_fe cycle."""

    __slots__ = ("valid", "raw_i", "raw_q", "mode")

    def __init__(self, valid=0, raw_i=0, raw_q=0, mode=3):
        self.valid = valid
        self.raw_i = raw_i
        self.raw_q = raw_q
        self.mode = mode


def random_samples(rng, count, modes=(0, 1, 2, 3)):
    return [Sample(1, rng.randrange(16), rng.randrange(16), rng.choice(modes)) for _ in range(count)]


def counter_samples(first, count):
    """Stream B reference pattern: the 8-bit cycle index split over I and Q, 4 bits each."""
    return [Sample(1, (first + n) & 0xF, ((first + n) >> 4) & 0xF, 3) for n in range(count)]


def entries_from(samples, first_tick, breaks=()):
    return [fe_ref.Entry(first_tick + n, s.valid, s.raw_i, s.raw_q, s.mode, n in breaks)
            for n, s in enumerate(samples)]


class FeEnv:
    def __init__(self, dut):
        self.dut = dut
        self.feed = []
        self.cycle = 0
        self.driven = []
        self.outputs = {"a": [], "b": []}
        self.output_times = {"a": [], "b": []}
        self.events = {"gap_a": 0, "gap_b": 0, "ovf": 0, "hist": 0}
        self.gap_events = {"a": [], "b": []}
        self.core_clock = None
        self.core_task = None
        self.core_edges = 0
        self.taps = {"a": [], "b": []}
        self.tap_gap_ticks = {"a": [], "b": []}
        self.tap_flush_ticks = {"a": [], "b": []}

    # clocks and resets

    async def start(self):
        dut = self.dut
        dut.fe_rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.ctl_rb_req.value = 0
        dut.ctl_rb_write.value = 0
        dut.ctl_rb_addr.value = 0
        dut.ctl_rb_wdata.value = 0
        self.notch_control()
        self.drive(Sample(), Sample())
        self.start_core_clock()
        await Timer(3700, unit="ps")
        cocotb.start_soon(Clock(dut.clk_fe, FE_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self.fe_driver())
        cocotb.start_soon(self.core_monitor())
        await Timer(200, unit="ns")
        await self.release_core_reset()
        await self.release_fe_reset()
        for _ in range(4):
            await FallingEdge(dut.clk_core)

    def start_core_clock(self):
        self.core_clock = Clock(self.dut.clk_core, CORE_PERIOD_PS, unit="ps")
        self.core_task = self.core_clock.start()

    def stop_core_clock(self):
        self.core_task.cancel()

    async def release_core_reset(self):
        # the unit gets its resets from synchronizers, so they rise just after a clock edge
        await RisingEdge(self.dut.clk_core)
        await Timer(100, unit="ps")
        self.dut.core_rst_n.value = 1

    async def release_fe_reset(self):
        await RisingEdge(self.dut.clk_fe)
        await Timer(100, unit="ps")
        self.dut.fe_rst_n.value = 1

    # samples

    def drive(self, a, b):
        dut = self.dut
        dut.fe_a_valid.value = a.valid
        dut.fe_a_i.value = a.raw_i
        dut.fe_a_q.value = a.raw_q
        dut.fe_a_mode.value = a.mode
        dut.fe_b_valid.value = b.valid
        dut.fe_b_i.value = b.raw_i
        dut.fe_b_q.value = b.raw_q
        dut.fe_b_mode.value = b.mode

    def queue(self, samples_a, samples_b):
        """Queues samples; returns the clk_fe cycle index of the first one."""
        assert len(samples_a) == len(samples_b)
        first = self.cycle + len(self.feed)
        self.feed.extend(zip(samples_a, samples_b))
        return first

    async def fe_driver(self):
        while True:
            await FallingEdge(self.dut.clk_fe)
            pair = self.feed.pop(0) if self.feed else (Sample(), Sample())
            self.drive(*pair)
            self.driven.append(pair)
            self.cycle += 1

    async def wait_fed(self, extra_cycles=60):
        while self.feed:
            await FallingEdge(self.dut.clk_fe)
        for _ in range(extra_cycles):
            await FallingEdge(self.dut.clk_fe)

    def notch_control(self, engage=0, seed=0, freq=None, freeze=0, shift=6, step=12):
        """Drives the notch ports that mgn_icm drives in the top; freq lists eight frequencies."""
        dut = self.dut
        dut.icm_notch_engage.value = engage
        dut.icm_notch_seed.value = seed
        dut.icm_tone_freq.value = sum((f & 0xFFFFFFFF) << (32 * n) for n, f in enumerate(freq or [0] * 8))
        dut.icm_notch_freeze.value = freeze
        dut.icm_notch_shift.value = shift
        dut.icm_notch_step.value = step

    # outputs

    async def core_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_core)
            self.core_edges += 1
            for stream in ("a", "b"):
                if int(getattr(dut, f"fe_{stream}_tap_valid").value):
                    self.taps[stream].append((get_sim_time("ps"),
                                              int(getattr(dut, f"fe_{stream}_tap_tick").value),
                                              signed(getattr(dut, f"fe_{stream}_tap_i").value, 8),
                                              signed(getattr(dut, f"fe_{stream}_tap_q").value, 8)))
                    if int(getattr(dut, f"fe_{stream}_tap_gap").value):
                        self.tap_gap_ticks[stream].append(int(getattr(dut, f"fe_{stream}_tap_tick").value))
                    if int(getattr(dut, f"fe_{stream}_tap_flush").value):
                        self.tap_flush_ticks[stream].append(int(getattr(dut, f"fe_{stream}_tap_tick").value))
            for stream in ("a", "b"):
                if int(getattr(dut, f"fe_{stream}_out_valid").value):
                    self.outputs[stream].append(fe_ref.Output(
                        int(getattr(dut, f"fe_{stream}_out_tick").value),
                        signed(getattr(dut, f"fe_{stream}_out_i").value, 8),
                        signed(getattr(dut, f"fe_{stream}_out_q").value, 8),
                        int(getattr(dut, f"fe_{stream}_out_gap").value)))
                    self.output_times[stream].append(get_sim_time("ps"))
            for name in ("gap_a", "gap_b", "ovf", "hist"):
                self.events[name] += int(getattr(dut, f"fe_evt_{name}").value)

    def clear_outputs(self):
        self.outputs = {"a": [], "b": []}
        self.output_times = {"a": [], "b": []}
        self.taps = {"a": [], "b": []}
        self.tap_gap_ticks = {"a": [], "b": []}
        self.tap_flush_ticks = {"a": [], "b": []}

    # register bus, driven between clk_core edges

    async def access(self, offset, write=False, data=0):
        return await regbus.access_next_cycle(self.dut, "fe", offset, write, data)

    async def read(self, offset):
        data, err = await self.access(offset)
        assert not err, f"read of {offset:#x} gave an error"
        return data

    async def write(self, offset, data):
        _, err = await self.access(offset, True, data)
        assert not err, f"write of {offset:#x} gave an error"

    async def configure(self, stream, rate, freq=0, dc_shift=0, enable=1, band=0):
        base = STREAM_BASE[stream]
        await self.write(base + DC_CTRL, dc_shift)
        await self.write(base + IF_FREQ, freq)
        await self.write(base + CTRL, ctrl_word(enable, rate, band))


def first_tick_of(outputs, first_gap=True):
    assert outputs, "no output at all"
    if first_gap:
        assert outputs[0].gap == 1, "first output of a run has no gap flag"
    return outputs[0].tick


def compare(label, got, expected):
    assert len(got) == len(expected), f"{label}: {len(got)} outputs, model gives {len(expected)}"
    for n, (g, e) in enumerate(zip(got, expected)):
        assert (g.tick, g.i, g.q, g.gap) == (e.tick, e.i, e.q, e.gap), (
            f"{label}: output {n} is (tick {g.tick}, {g.i}, {g.q}, gap {g.gap}), "
            f"model (tick {e.tick}, {e.i}, {e.q}, gap {e.gap})")


def seeded(salt):
    return random.Random(salt + 7919 * cocotb.RANDOM_SEED)

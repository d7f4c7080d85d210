"""Tracking bench environment: clock, reset, register bus, stream player and event log."""
import os
import pathlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from trk_stream import write_player_file
import regbus

CLOCK_PS = 16290


class Dump:
    FIELDS = ("cycle", "ch", "gen", "tick", "ms", "flags", "e_i", "e_q", "p_i", "p_q", "l_i", "l_q",
              "carr_freq", "code_freq", "epoch", "boc", "ve_i", "ve_q", "vl_i", "vl_q")

    def __init__(self, values):
        for name, value in zip(self.FIELDS, values):
            setattr(self, name, value)

    def sums(self):
        return (self.e_i, self.e_q, self.p_i, self.p_q, self.l_i, self.l_q)

    def all_sums(self):
        """VE, E, P, L and VL sums in the model's order."""
        return (self.ve_i, self.ve_q) + self.sums() + (self.vl_i, self.vl_q)

    def __repr__(self):
        return f"Dump(ch {self.ch}, tick {self.tick}, ms {self.ms}, P {self.p_i}/{self.p_q})"


class TrkEnv:
    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk_core
        self.log = dut._log
        self.build_dir = pathlib.Path(os.environ.get("MGN_BUILD_DIR", "build/trk"))
        self.build_dir.mkdir(parents=True, exist_ok=True)
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.files = 0
        self.log_path = None
        self.logged_before = (0, 0, 0)

    async def start(self, name):
        """Clock, log file and reset with every input quiet."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CLOCK_PS, unit="ps").start(start_high=False))
        self.log_path = self.build_dir / f"{name}.log"
        if self.log_path.exists():
            self.log_path.unlink()
        dut.logger.path.value = int.from_bytes(str(self.log_path.resolve()).encode(), "big")
        self.quiet_inputs()
        dut.core_rst_n.value = 0
        await Timer(5 * CLOCK_PS, unit="ps")
        await FallingEdge(self.clk)
        # the logger counts nothing in reset, and its counters are set by now
        self.logged_before = self.logged_counts()
        dut.core_rst_n.value = 1
        await FallingEdge(self.clk)

    def quiet_inputs(self):
        dut = self.dut
        for name in ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "lpa_nco_valid",
                     "lpa_nco_ch", "lpa_nco_gen", "lpa_nco_carr_freq", "lpa_nco_code_freq", "lpa_gen_bump",
                     "lpa_gen_bump_ch", "lpa_bitsync_valid", "lpa_bitsync_ch", "lpa_bitsync_ms",
                     "lpa_ho_valid", "lpa_ho_ch", "lpa_ho_tick", "lpa_ho_chip", "lpa_ho_code_phase",
                     "lpa_ho_code_freq", "lpa_ho_carr_freq", "lpa_ho_carr_phase", "lpa_epoch_tick",
                     "lpa_epoch_arm", "lpa_jump_valid", "lpa_jump_ch", "lpa_jump_gen", "lpa_jump_dir"):
            getattr(dut, name).value = 0

    # time
    async def cycles(self, count):
        if count > 1:
            await Timer((count - 1) * CLOCK_PS, unit="ps")
        await FallingEdge(self.clk)

    def now(self):
        return int(self.dut.logger.cycle.value)

    # register bus
    async def access(self, offset, write, data=0):
        await FallingEdge(self.clk)
        return await regbus.access_falling(self.dut, "trk", offset, write, data & 0xFFFFFFFF, clock=self.clk)

    async def write(self, offset, data):
        _, err = await self.access(offset, True, data)
        assert err == 0, f"write to {offset:#x} refused"

    async def read(self, offset):
        data, err = await self.access(offset, False)
        assert err == 0, f"read of {offset:#x} refused"
        return data

    # stream player
    def play(self, first_tick, last_tick, stream_a=None, rate_a=None, stream_b=None, rate_b=None, jitter=True,
             delays=(0, 0)):
        """Write a player file and start it; returns the core cycle offsets of the samples."""
        self.files += 1
        path = self.build_dir / f"streams{self.files}.txt"
        rng = None
        if jitter:
            import numpy as np
            rng = np.random.default_rng(self.seed * 1000 + self.files)
        placed = write_player_file(path, first_tick, last_tick, stream_a, rate_a, stream_b, rate_b, rng, delays)
        player = self.dut.player
        player.path.value = int.from_bytes(str(path.resolve()).encode(), "big")
        current = player.load.value
        player.load.value = 1 - int(current) if current.is_resolvable else 1
        return placed

    @property
    def playing(self):
        return bool(int(self.dut.player.active.value)) or int(self.dut.player.loads.value) == 0

    async def wait_played(self, limit):
        """Wait until the player file is done, bounded in core cycles."""
        await self.cycles(4)
        waited = 0
        while bool(int(self.dut.player.active.value)):
            assert waited < limit, f"stream player still running after {limit} cycles"
            await self.cycles(1000)
            waited += 1000

    # event log
    def logged_counts(self):
        logger = self.dut.logger
        return tuple(int(counter.value) for counter in (logger.dumps, logger.handoffs, logger.epochs))

    def events(self):
        """Every logged dump, hand-off answer and epoch; call it between clock edges.

        A line of another shape, or a count that differs from the logger's own counters,
        fails the test, so that a lost or cut line never passes as fewer events.
        """
        assert self.log_path is not None, "events read before the bench started"
        dumps, handoffs, epochs = [], [], []
        lines = self.log_path.read_text().splitlines() if self.log_path.exists() else []
        for line in lines:
            parts = line.split()
            kind = parts[0] if parts else ""
            fields = {"dump": len(Dump.FIELDS), "handoff": 2, "epoch": 1}.get(kind)
            assert fields is not None and len(parts) == fields + 1, f"unparsed line in {self.log_path}: {line!r}"
            values = [int(v) for v in parts[1:]]
            if kind == "dump":
                dumps.append(Dump(values))
            elif kind == "handoff":
                handoffs.append(tuple(values))
            else:
                epochs.append(values[0])
        counted = [now - before for now, before in zip(self.logged_counts(), self.logged_before)]
        read = [len(dumps), len(handoffs), len(epochs)]
        assert read == counted, f"{self.log_path} holds {read} dumps, hand-offs and epochs, the logger counted {counted}"
        return dumps, handoffs, epochs

    def dumps_of(self, channel):
        return [d for d in self.events()[0] if d.ch == channel]

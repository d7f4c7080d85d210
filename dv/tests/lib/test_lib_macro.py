"""Random traffic on one RAM wrapper size with the SG13G2 macro models behind it."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from mgn_watchdog import watchdog

PORTS = int(os.environ["MGN_MACRO_PORTS"])
WIDTH = int(os.environ["MGN_MACRO_WIDTH"])
DEPTH = int(os.environ["MGN_MACRO_DEPTH"])
CYCLES = 3000


class ReadCheck:
    """rdata two cycles after a read, held until the next read arrives."""

    def __init__(self):
        self.stages = [None, None]
        self.expected = None
        self.checked = 0

    def step(self, issued, observed):
        arrived = self.stages.pop(0)
        self.stages.append(issued)
        if arrived is not None:
            self.expected = arrived
        if self.expected is not None and self.expected != "unknown":
            assert observed is not None, f"{PORTS}P {DEPTH}x{WIDTH}: rdata unknown, expected {self.expected:#x}"
            assert observed == self.expected, (
                f"{PORTS}P {DEPTH}x{WIDTH}: rdata {observed:#x}, expected {self.expected:#x}")
            self.checked += 1


def address(rng, recent):
    """Mostly a few hot words, so reads find written data, with edges and random spread."""
    choice = rng.random()
    if choice < 0.4 and recent:
        return rng.choice(recent)
    if choice < 0.5:
        return rng.choice([0, DEPTH - 1, DEPTH // 2, DEPTH // 2 - 1])
    return rng.randrange(DEPTH)


@cocotb.test()
@watchdog(4 * CYCLES, clock="clk")
async def macro_random(dut):
    """Reads return the last written word; a two-port read of the word written in its cycle is old."""
    rng = random.Random(cocotb.RANDOM_SEED * 7919 + DEPTH + WIDTH + PORTS)
    cocotb.start_soon(Clock(dut.clk, 16290, unit="ps").start())
    for name in ("en", "we", "addr", "wdata", "rd_en", "rd_addr", "rst_n"):
        getattr(dut, name).value = 0
    contents = {}
    recent = []
    check = ReadCheck()
    collisions = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        observed = int(dut.rdata.value) if dut.rdata.value.is_resolvable else None
        write_share = 0.7 if cycle < CYCLES // 3 else 0.4
        issued = None
        word = rng.getrandbits(WIDTH)
        if PORTS == 1:
            en = int(rng.random() < 0.8)
            we = int(rng.random() < write_share)
            where = address(rng, recent)
            dut.en.value = en
            dut.we.value = we
            dut.addr.value = where
            dut.wdata.value = word
            if en and not we:
                issued = contents.get(where, "unknown")
            if en and we:
                contents[where] = word
                recent = (recent + [where])[-8:]
        else:
            wr = int(rng.random() < write_share)
            rd = int(rng.random() < 0.7)
            wr_where = address(rng, recent)
            rd_where = wr_where if rng.random() < 0.2 else address(rng, recent)
            dut.en.value = wr
            dut.we.value = wr
            dut.addr.value = wr_where
            dut.wdata.value = word
            dut.rd_en.value = rd
            dut.rd_addr.value = rd_where
            if rd:
                issued = contents.get(rd_where, "unknown")
                collisions += int(wr and wr_where == rd_where)
            if wr:
                contents[wr_where] = word
                recent = (recent + [wr_where])[-8:]
        check.step(issued, observed)
    assert check.checked > CYCLES // 4, f"only {check.checked} reads checked"
    if PORTS == 2:
        assert collisions > 50, f"only {collisions} same-word read and write cycles"

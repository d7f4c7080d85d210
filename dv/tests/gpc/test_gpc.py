"""Confirmation unit tests: tap outputs and final-pass statistics driven from Python,
results and report words checked against gpc_ref, written from doc/gpc.rst."""
import cmath
import math
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from gpc_ref import Confirmation
from mgn_watchdog import wait_until, watchdog
import regbus
from unit_reset import start_unit

DET_GPCDD = 3
DET_MCDD = 4
DET_PCND = 1

REG_STATUS = 0x000
REG_CTRL = 0x004
REG_TAPPED = 0x00C
REG_RES_SEL = 0x010
REG_RES_INFO = 0x014
REG_RES_STAT_LO = 0x018
REG_RES_STAT_HI = 0x01C
REG_RES_NEXT_LO = 0x020
REG_RES_NEXT_HI = 0x024
REG_RES_CENTRE = 0x028
REG_RES_LOWER = 0x02C
REG_RES_UPPER = 0x030


def cand_reg(index):
    return 0x100 + 4 * index


def descriptor(detector, branches=0, cands=0, overlay_len=0, overlay=0, passes=1):
    words = [0] * 32
    words[0] = detector << 5
    words[3] = passes | (1 << 16) | (branches << 24)
    words[16] = overlay_len << 14
    words[23] = overlay
    words[28] = cands << 16
    value = 0
    for index, word in enumerate(words):
        value |= word << (32 * index)
    return value


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class GpcBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.done = 0

    async def start(self):
        await start_unit(self.dut, ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_start",
                                    "ctl_job_desc", "ctl_job_seq", "ctl_job_abort", "det_done", "det_tap_cands",
                                    "det_tap_valid", "det_tap_cand", "det_tap_pass", "det_tap_re", "det_tap_im",
                                    "det_tap_ctr_valid", "det_tap_ctr_cand", "det_tap_lo_valid", "det_tap_lo_cand",
                                    "det_tap_hi_valid", "det_tap_hi_cand", "det_tap_stat", "ctl_rpt_idx"))
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            if self.dut.gpc_done.value:
                self.done += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_core)

    async def access(self, address, write=False, data=0):
        value, error, _ = await regbus.access_rising(self.dut, "gpc", address, write, data)
        return value, error

    async def read(self, address):
        value, error = await self.access(address)
        assert not error, f"read of 0x{address:03x} gave an error"
        return value

    async def write(self, address, data):
        _, error = await self.access(address, True, data)
        assert not error, f"write of 0x{address:03x} gave an error"

    async def job_start(self, desc, cells):
        dut = self.dut
        await wait_until(dut.clk_core, lambda: dut.gpc_idle.value, 100_000, "gpc_idle")
        table = 0
        for index, (plane, bin_index, point) in enumerate(cells):
            table |= ((plane << 20) | (bin_index << 13) | point) << (27 * index)
        dut.det_tap_cands.value = table
        dut.ctl_job_desc.value = desc
        dut.ctl_job_start.value = 1
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0

    async def tap(self, cand, pass_index, value):
        dut = self.dut
        dut.det_tap_valid.value = 1
        dut.det_tap_cand.value = cand
        dut.det_tap_pass.value = pass_index & 15
        dut.det_tap_re.value = value[0] & 0xFFFF
        dut.det_tap_im.value = value[1] & 0xFFFF
        await RisingEdge(dut.clk_core)
        dut.det_tap_valid.value = 0
        for _ in range(self.rng.choice([0, 0, 1, 3])):
            await RisingEdge(dut.clk_core)

    async def stats(self, centre=None, lower=None, upper=None, value=0):
        dut = self.dut
        for role, cand in (("ctr", centre), ("lo", lower), ("hi", upper)):
            getattr(dut, f"det_tap_{role}_valid").value = int(cand is not None)
            getattr(dut, f"det_tap_{role}_cand").value = cand or 0
        dut.det_tap_stat.value = value
        await RisingEdge(dut.clk_core)
        for role in ("ctr", "lo", "hi"):
            getattr(dut, f"det_tap_{role}_valid").value = 0

    async def finish(self, cycles=400_000):
        dut = self.dut
        before = self.done
        dut.det_done.value = 1
        await RisingEdge(dut.clk_core)
        dut.det_done.value = 0
        await wait_until(dut.clk_core, lambda: self.done > before, cycles, "gpc_done")
        await self.cycles(2)

    async def report(self, index):
        dut = self.dut
        dut.ctl_rpt_idx.value = index
        await Timer(1, unit="ps")
        await ReadOnly()
        value = int(dut.gpc_rpt_word.value)
        await RisingEdge(dut.clk_core)
        return value


def signal(rng, pass_index, amplitude, turn, phase, sign=1, noise=300):
    rotation = cmath.exp(1j * (phase + 2 * math.pi * turn * pass_index))
    sample = sign * amplitude * rotation
    return (int(sample.real) + rng.randint(-noise, noise), int(sample.imag) + rng.randint(-noise, noise))


async def check_candidates(bench, ref, cells, stats):
    """Result registers of every candidate, and the best candidate of the job."""
    best = None
    for cand in range(len(cells)):
        await bench.write(REG_RES_SEL, cand)
        info = await bench.read(REG_RES_INFO)
        stat = await bench.read(REG_RES_STAT_LO) | await bench.read(REG_RES_STAT_HI) << 32
        follow = await bench.read(REG_RES_NEXT_LO) | await bench.read(REG_RES_NEXT_HI) << 32
        centre = await bench.read(REG_RES_CENTRE)
        lower = await bench.read(REG_RES_LOWER)
        upper = await bench.read(REG_RES_UPPER)
        seen = stats.get(cand, {}) if cand in ref.data else {}
        want_centre, want_lower, want_upper = seen.get("ctr", 0), seen.get("lo", 0), seen.get("hi", 0)
        if cand in ref.data:
            want = ref.combine(cand)
        else:
            want = (0, 0, 0, 0, False)
        amb_lo = not ref.mcdd and "lo" in seen and "ctr" in seen and want_lower > want_centre
        amb_hi = not ref.mcdd and "hi" in seen and "ctr" in seen and want_upper > want_centre
        want_info = (int(cand in ref.data) | amb_lo << 1 | amb_hi << 2 | ("lo" in seen) << 3 |
                     ("hi" in seen) << 4 | ("ctr" in seen) << 5 | want[2] << 8 | want[3] << 16)
        assert info == want_info, f"cand {cand}: RES_INFO 0x{info:x}, expected 0x{want_info:x}"
        assert stat == want[0], f"cand {cand}: STAT {stat}, expected {want[0]}"
        assert follow == want[1], f"cand {cand}: NEXT {follow}, expected {want[1]}"
        assert (centre, lower, upper) == (want_centre, want_lower, want_upper), f"cand {cand}: grid statistics"
        if cand in ref.data and (best is None or want[0] > best[1][0]):
            best = (cand, want, amb_lo, amb_hi, want_centre, want_lower, want_upper)
    return best


async def check_report(bench, ref, detector, cells, best):
    words = [await bench.report(index) for index in range(28, 32)]
    if best is None:
        assert words == [0, 0, 0, 0], f"report words {words} with no data"
        return
    cand, want, amb_lo, amb_hi, centre, lower, upper = best
    plane, bin_index, point = cells[cand]
    dft_clip = any(ref.combine(index)[4] for index in ref.data)
    cell = (point | bin_index << 16 | plane << 24 | cand << 32 | want[2] << 40 | want[3] << 48 | 1 << 56 |
            amb_lo << 57 | amb_hi << 58 | ref.lag_sat << 59 | dft_clip << 60 | detector << 61)
    assert words[0] == want[0], f"word 28 {words[0]}, expected {want[0]}"
    assert words[1] == cell, f"word 29 0x{words[1]:x}, expected 0x{cell:x}"
    if detector == DET_MCDD:
        assert words[2] == want[1], "word 30"
        assert words[3] == want[0] - want[1], "word 31"
    else:
        assert words[2] == lower | upper << 32, "word 30"
        assert words[3] == centre | len(ref.data) << 32, "word 31"


@cocotb.test()
@watchdog(600_000)
async def gpcdd_job(dut):
    """Four candidates, one without data, ambiguous neighbours; M = 16 over more than 16
    passes, M above the pass count, and a shift of zero that saturates the lag sums."""
    bench = GpcBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    for branches, passes, shift in ((5, 12, 2), (16, 20, 0), (16, 6, 1), (2, 6, 5)):
        cells = [(0, 9, 100), (0, 3, 7), (1, 4, 255), (0, 0, 31)]
        await bench.write(REG_CTRL, shift)
        ref = Confirmation(False, branches, len(cells), shift)
        await bench.job_start(descriptor(DET_GPCDD, branches, len(cells), passes=passes), cells)
        turns = {0: 0.11, 2: -0.3, 3: rng.choice([0.46, -0.2])}
        for pass_index in range(passes):
            for cand in (0, 2, 3):
                value = signal(rng, pass_index, 9000 if cand != 3 else 20000, turns[cand], rng.random())
                ref.output(cand, pass_index, value)
                await bench.tap(cand, pass_index, value)
        stats = {0: {"ctr": 5000, "lo": 4000, "hi": 6000}, 1: {"lo": 77}, 2: {"ctr": 800, "hi": 700},
                 3: {"lo": 90}}
        for cand, roles in stats.items():
            for role, value in roles.items():
                await bench.stats(**{{"ctr": "centre", "lo": "lower", "hi": "upper"}[role]: cand}, value=value)
        await bench.finish()
        status = await bench.read(REG_STATUS)
        assert status & 0x3 == 0x3, f"STATUS 0x{status:x}"
        assert bool(status >> 2 & 1) == ref.lag_sat, "LAG_SAT"
        assert await bench.read(REG_TAPPED) == 3 * passes
        best = await check_candidates(bench, ref, cells, stats)
        await check_report(bench, ref, DET_GPCDD, cells, best)


@cocotb.test()
@watchdog(2_000_000)
async def mcdd_job(dut):
    """NH20 and NH10 with a residual carrier: the scored phase is the one sent, and a
    candidate in plane 66 is reported with all seven plane bits."""
    bench = GpcBench(dut, cocotb.RANDOM_SEED + 10)
    await bench.start()
    rng = bench.rng
    for length, overlay in ((20, 0x72B4C), (10, 0x0CA)):
        cells = [(66, 2, 40), (0, 5, 41)]
        shift = 3
        await bench.write(REG_CTRL, shift)
        ref = Confirmation(True, 0, len(cells), shift, length, overlay)
        passes = 2 * length + 5
        await bench.job_start(descriptor(DET_MCDD, 0, len(cells), length, overlay, passes), cells)
        offset = rng.randrange(length)
        for pass_index in range(passes):
            bit = overlay >> ((pass_index + offset) % length) & 1
            value = signal(rng, pass_index, 6000, 0.05, 0.4, -1 if bit else 1, noise=1500)
            ref.output(0, pass_index, value)
            await bench.tap(0, pass_index, value)
        await bench.finish()
        best = await check_candidates(bench, ref, cells, {})
        assert best[0] == 0 and best[1][3] == offset, f"best phase {best[1][3]}, sent {offset}"
        await check_report(bench, ref, DET_MCDD, cells, best)


@cocotb.test()
@watchdog(200_000)
async def abort_and_other_detector(dut):
    """An abort in mid-job leaves no results; a PCND job passes det_done on."""
    bench = GpcBench(dut, cocotb.RANDOM_SEED + 20)
    await bench.start()
    cells = [(0, 1, 1)]
    await bench.job_start(descriptor(DET_GPCDD, 4, 1, passes=8), cells)
    for pass_index in range(3):
        await bench.tap(0, pass_index, (100, -200))
    dut.ctl_job_abort.value = 1
    await RisingEdge(dut.clk_core)
    dut.ctl_job_abort.value = 0
    await wait_until(dut.clk_core, lambda: dut.gpc_idle.value, 8, "idle after abort")
    assert bench.done == 0
    assert await bench.read(REG_STATUS) & 0x2 == 0
    await bench.job_start(descriptor(DET_PCND), cells)
    await bench.cycles(5)
    dut.det_done.value = 1
    await RisingEdge(dut.clk_core)
    dut.det_done.value = 0
    await ReadOnly()
    assert not dut.gpc_done.value
    await RisingEdge(dut.clk_core)
    await ReadOnly()
    assert dut.gpc_done.value, "gpc_done two cycles after det_done"
    await RisingEdge(dut.clk_core)
    for index in range(28, 32):
        assert await bench.report(index) == 0
    # table registers read back their fields
    await bench.write(cand_reg(63), 0xFFFF_FFFF)
    assert await bench.read(cand_reg(63)) == 0x7F7F_1FFF
    await bench.write(cand_reg(5), 0x5A03_0102)
    assert await bench.read(cand_reg(5)) == 0x5A03_0102
    _, error = await bench.access(REG_STATUS, True, 1)
    assert error, "write to STATUS must fail"
    _, error = await bench.access(0x040)
    assert error, "unmapped read must fail"

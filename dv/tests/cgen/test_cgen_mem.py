"""Code generator bench, memory codes: chips and memory overlays against MemRef, seeks, the bookmark, the
MEM_ADDR and MEM_DATA port while the acquisition generator reads, and MEM_WAIT."""
import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from mgn_watchdog import watchdog
import regbus
from cgen_ref import MemRef
from test_cgen import Bench, descriptor

REG_PERIOD = 0x014
REG_MEM_ADDR = 0x020
REG_MEM_DATA = 0x024
REG_MEM_WAIT = 0x028
MODE_MEM = 3
OVL_MEM_BIT = 22

# worst waits of doc/boc.rst, Code memory access
BOUND_ACQ = 24
BOUND_APB = 11
# a memory load is six fetches of at most ten cycles each, then ready
LOAD_CYCLES = 6 * 10 + 4


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def mem_config(base, code_last, ovl_base=0, ovl_length=0, ovl_len=0, overlay=0):
    cfg = dict(mode=MODE_MEM, g1_len=0, g2_len=0, code_last=code_last, g1_taps=base, g1_init=0,
               g2_taps=ovl_base, g2_init=0, g1_reset=ovl_length, ovl_en=int(bool(ovl_length or ovl_len)),
               ovl_len=ovl_len, overlay=overlay)
    return cfg


class MemBench(Bench):

    async def job_mem(self, cfg, ovl_mem):
        """Start a job with OVL_MEM set or clear in GEN_CTRL."""
        dut = self.dut
        value = descriptor(cfg)
        if ovl_mem:
            value |= 1 << (16 * 32 + OVL_MEM_BIT)
        dut.ctl_job_desc.value = value
        dut.ctl_job_start.value = 1
        await FallingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        await FallingEdge(dut.clk_core)

    async def fill(self, words, start, count, rng):
        await self.reg_write(REG_MEM_ADDR, start)
        for address in range(start, start + count):
            value = rng.getrandbits(32)
            words[address % 8192] = value
            await self.reg_write(REG_MEM_DATA, value)

    async def mem_load(self, target):
        edges = await self.load(target, limit=LOAD_CYCLES - 3)
        assert edges is not None and edges <= LOAD_CYCLES, f"memory load took {edges} cycles"
        return edges


def first_difference(got, expected):
    return next(i for i in range(len(expected)) if got[i] != expected[i])


@cocotb.test()
@watchdog(200_000)
async def mem_codes(dut):
    """Codes of 4,092, 10,230 and 32q + 1 chips, from chip 0 and across the wrap."""
    bench = MemBench(dut)
    await bench.start()
    rng = random.Random(seed())
    words = {}
    await bench.fill(words, 0x0100, 128, rng)
    await bench.fill(words, 0x0200, 320, rng)
    await bench.fill(words, 0x1000, 4, rng)

    for base, length in ((0x0100, 4092), (0x0200, 10230), (0x1000, 97)):
        cfg = mem_config(base, length - 1)
        await bench.job_mem(cfg, False)
        ref = MemRef(words, base, length - 1)
        await bench.mem_load(0)
        count = max(length + 40, 5 * length)
        chips, _ = await bench.chips(count)
        expected = ref.run_from(0, count)[0]
        assert chips == expected, f"{length}-chip code differs at step {first_difference(chips, expected)}"

        target = length - rng.randint(1, 40)
        await bench.mem_load(target)
        chips, _ = await bench.chips(200)
        expected = ref.run_from(target, 200)[0]
        assert chips == expected, f"{length}-chip code from {target} differs at step " \
            f"{first_difference(chips, expected)}"


@cocotb.test()
@watchdog(400_000)
async def mem_overlays(dut):
    """Memory overlays of 25 and 1,800 bits across their wrap, and the register overlay in mode 3."""
    bench = MemBench(dut)
    await bench.start()
    rng = random.Random(seed() + 10)
    words = {}
    await bench.fill(words, 0x1100, 4, rng)
    await bench.fill(words, 0x1200, 57, rng)
    await bench.fill(words, 0x1300, 3, rng)

    for code_base, code_last, ovl_length in ((0x1100, 96, 25), (0x1300, 64, 1800)):
        cfg = mem_config(code_base, code_last, 0x1200, ovl_length)
        await bench.job_mem(cfg, True)
        ref = MemRef(words, code_base, code_last, 0x1200, ovl_length)
        await bench.mem_load(0)
        count = (code_last + 1) * (ovl_length + 3)
        chips, ovls = await bench.chips(count)
        expected_chips, expected_ovls = ref.run_from(0, count)
        assert chips == expected_chips, f"chips differ at step {first_difference(chips, expected_chips)}"
        assert ovls == expected_ovls, f"{ovl_length}-bit overlay differs at step " \
            f"{first_difference(ovls, expected_ovls)}"
        period = await bench.reg_read(REG_PERIOD)
        assert period == 3 % ovl_length, f"PERIOD {period} after {ovl_length + 3} code periods"

    # OVL_MEM clear: the 20-bit register overlay applies in mode 3 too
    overlay = rng.getrandbits(20)
    cfg = mem_config(0x1100, 96, ovl_len=7, overlay=overlay)
    await bench.job_mem(cfg, False)
    await bench.mem_load(0)
    _, ovls = await bench.chips(97 * 9)
    expected = [(overlay >> ((step // 97) % 7)) & 1 for step in range(97 * 9)]
    assert ovls == expected, "register overlay in mode 3"


@cocotb.test()
@watchdog(120_000)
async def mem_seeks_and_bookmark(dut):
    """Loads at random chips, and a mark and restores on an L1C-length code with its overlay."""
    bench = MemBench(dut)
    await bench.start()
    rng = random.Random(seed() + 20)
    words = {}
    await bench.fill(words, 0x0400, 320, rng)
    await bench.fill(words, 0x0600, 57, rng)
    cfg = mem_config(0x0400, 10229, 0x0600, 1800)
    await bench.job_mem(cfg, True)
    ref = MemRef(words, 0x0400, 10229, 0x0600, 1800)
    for target in [0, 31, 32, 10229] + [rng.randint(0, 10229) for _ in range(6)]:
        await bench.mem_load(target)
        chips, ovls = await bench.chips(80)
        expected_chips, expected_ovls = ref.run_from(target, 80)
        assert chips == expected_chips, f"load at {target}"
        assert ovls == expected_ovls, f"overlay after the load at {target}"

    # mark part-way, run on across the wrap, then restore twice
    target = 10229 - rng.randint(100, 300)
    await bench.mem_load(target)
    before = rng.randint(10, 90)
    after = rng.randint(400, 700)
    expected_chips, expected_ovls = ref.run_from(target, before + after)
    chips, _ = await bench.chips(before)
    assert chips == expected_chips[:before]
    assert await bench.pulse("wipe_gen_mark") == (1, 1), "mark changed ready"
    chips, ovls = await bench.chips(after)
    assert chips == expected_chips[before:] and ovls == expected_ovls[before:], "run-on after the mark"
    for restore in range(2):
        first, _ = await bench.pulse("wipe_gen_restore")
        assert first == 0, "ready stayed high after a restore"
        edges = 2
        while not int(dut.cgen_acq_ready.value):
            await FallingEdge(dut.clk_core)
            edges += 1
            assert edges <= LOAD_CYCLES, "restore did not refill the words in time"
        chips, ovls = await bench.chips(after)
        assert chips == expected_chips[before:], f"chips after restore {restore}"
        assert ovls == expected_ovls[before:], f"overlay after restore {restore}"


@cocotb.test()
@watchdog(150_000)
async def mem_port_and_wait(dut):
    """MEM_DATA read-back while the generator runs, answer time, address wrap, and MEM_WAIT."""
    bench = MemBench(dut)
    await bench.start()
    rng = random.Random(seed() + 30)
    words = {}
    await bench.fill(words, 0x0800, 128, rng)
    await bench.fill(words, 0x1FFE, 4, rng)
    assert await bench.reg_read(REG_MEM_ADDR) == 2, "MEM_ADDR did not wrap at 8,192"
    apb_wait = await bench.reg_read(REG_MEM_WAIT) >> 24
    assert apb_wait != 0, "no APB wait recorded"
    await bench.reg_write(REG_MEM_WAIT, 0x00FFFFFF)
    assert await bench.reg_read(REG_MEM_WAIT) == apb_wait << 24, "a write of zeros to APB cleared it"
    await bench.reg_write(REG_MEM_WAIT, 0x01000000)
    assert await bench.reg_read(REG_MEM_WAIT) == 0, "MEM_WAIT not cleared by a write of ones"

    cfg = mem_config(0x0800, 4091)
    await bench.job_mem(cfg, False)
    ref = MemRef(words, 0x0800, 4091)
    await bench.mem_load(0)
    count = 4092 * 3

    async def read_back():
        answers = []
        await bench.reg_write(REG_MEM_ADDR, 0x0800)
        for address in range(0x0800, 0x0880):
            data, err, cycles = await regbus.access_rising(dut, "cgen", REG_MEM_DATA)
            await FallingEdge(dut.clk_core)
            assert err == 0
            assert data == words[address], f"read-back of word {address:#x}"
            answers.append(cycles)
        return answers

    reader = cocotb.start_soon(read_back())
    chips, _ = await bench.chips(count)
    answers = await reader
    expected = ref.run_from(0, count)[0]
    assert chips == expected, f"chips differ at step {first_difference(chips, expected)} beside APB reads"
    assert max(answers) <= 13, f"MEM_DATA answered after {max(answers)} cycles"

    wait = await bench.reg_read(REG_MEM_WAIT)
    acquisition, lane, seek, apb = (wait & 0xFF, (wait >> 8) & 0xFF, (wait >> 16) & 0xFF, wait >> 24)
    assert 0 < acquisition <= BOUND_ACQ, f"acquisition wait {acquisition}"
    assert 0 < apb <= BOUND_APB, f"APB wait {apb}"
    assert lane == 0 and seek == 0, "lane waits without lane reads"

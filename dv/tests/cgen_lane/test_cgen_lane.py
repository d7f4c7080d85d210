"""Tracking lane code generator bench: a seek places the prompt and its five replica values, then run steps
move them on. Shift-register and memory codes from 1 chip up, register and memory overlays, epoch counts;
expected values from GenRef and MemRef."""
import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from mgn_watchdog import wait_until, watchdog

# the code references of the code generator bench
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "cgen"))
from cgen_ref import GenRef, MemRef  # noqa: E402

CLOCK_PS = 16290
MODE_GOLD = 0
MODE_SINGLE = 1
MODE_CMCL = 2
MODE_MEM = 3
OVL_MEM_BIT = 22
# cfg_wr_word of each generator register
WORD_CTRL, WORD_LEN, WORD_G1_TAPS, WORD_G1_INIT, WORD_G2_TAPS, WORD_G2_INIT, WORD_G1_RESET, WORD_OVERLAY = range(8)
SEEK_CYCLES = 300
TAPS = 5


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Code:
    """One channel's code: generator fields and the chip and overlay bit of every position. A position is
    a chip, or a CM or CL slot of a chip with both L2C codes (pair)."""

    def __init__(self, fields, chips, ovl_bits, pair=False):
        self.fields = fields
        self.chips = chips
        self.ovl_bits = ovl_bits
        self.pair = pair
        self.length = len(chips)

    def place(self, position):
        """Position within its period and overlay period, counted from index 0 of period 0."""
        offset = position % self.length
        period = position // self.length
        periods = len(self.ovl_bits)
        return offset, (period % periods) if periods else 0

    def index_slot(self, offset):
        return (offset >> 1, offset & 1) if self.pair else (offset, 0)

    def replica(self, position, pilot):
        index, period = self.place(position)
        ovl = self.ovl_bits[period] if self.ovl_bits else 0
        return self.chips[index] ^ (pilot & ovl)


def register_code(rng, mode, length, ovl_len):
    """A Gold or single-register code of length chips, with a register overlay of ovl_len bits."""
    g1_len = rng.randint(3, 10)
    g2_len = rng.randint(3, 10)
    fields = dict(mode=mode, g1_len=g1_len, g2_len=g2_len, code_last=length - 1,
                  g1_taps=rng.getrandbits(g1_len) | 1 << (g1_len - 1), g1_init=rng.getrandbits(g1_len) or 1,
                  g2_taps=rng.getrandbits(g2_len) | 1 << (g2_len - 1), g2_init=rng.getrandbits(g2_len) or 1,
                  g1_reset=0, ovl_en=int(ovl_len > 0), ovl_len=ovl_len, overlay=rng.getrandbits(20), ovl_mem=0)
    ref = GenRef(mode, 0, g1_len, g2_len, fields["g1_taps"], fields["g1_init"], fields["g2_taps"],
                 fields["g2_init"], length - 1, 0, fields["ovl_en"], ovl_len, fields["overlay"])
    pair = mode == MODE_CMCL
    chips = ref.sequence(0, 2 * length if pair else length)
    ovl_bits = [(fields["overlay"] >> period) & 1 for period in range(ovl_len)]
    return Code(fields, chips, ovl_bits, pair), {}


def memory_code(rng, length, ovl_length, ovl_mem):
    """A memory code of length chips at a random base, with a memory overlay of ovl_length bits (ovl_mem)
    or a register overlay of that many bits."""
    words = {}
    base = rng.randrange(0, 4096)
    ovl_base = rng.randrange(4096, 8000)
    for word in range((length + 31) // 32):
        words[base + word] = rng.getrandbits(32)
    for word in range((ovl_length + 31) // 32 if ovl_mem else 0):
        words[ovl_base + word] = rng.getrandbits(32)
    ref = MemRef(words, base, length - 1, ovl_base, ovl_length if ovl_mem else 0)
    overlay = rng.getrandbits(20)
    fields = dict(mode=MODE_MEM, g1_len=0, g2_len=0, code_last=length - 1, g1_taps=base, g1_init=0,
                  g2_taps=ovl_base, g2_init=0, g1_reset=ovl_length if ovl_mem else 0,
                  ovl_en=int(ovl_length > 0), ovl_len=0 if ovl_mem else ovl_length, overlay=overlay,
                  ovl_mem=int(ovl_mem))
    chips = [ref.chip(index) for index in range(length)]
    if ovl_mem:
        ovl_bits = [ref.ovl(period) for period in range(ovl_length)]
    else:
        ovl_bits = [(overlay >> period) & 1 for period in range(ovl_length)]
    return Code(fields, chips, ovl_bits), words


class LaneBench:

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.words = {}
        self.epoch_steps = [0, 0, 0]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for name in ("cfg_wr_en", "cfg_wr_slot", "cfg_wr_word", "cfg_wr_data", "cfg_rd_slot", "cfg_rd_word",
                     "cfg_epoch_steps", "seek_req", "seek_req_slot", "seek_req_chip", "seek_req_period",
                     "seek_req_pilot", "seek_req_slot_sel", "seek_cancel", "seek_cancel_slot", "run_slot",
                     "run_take", "run_step", "mem_gnt", "mem_rvalid", "mem_rdata"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(40, unit="ns")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.memory())

    async def memory(self):
        """Code memory port: a request is granted after a random wait, and its word comes two cycles later."""
        dut = self.dut
        returns = [None, None]
        while True:
            granted = None
            if int(dut.mem_req.value) and self.rng.random() < 0.5:
                granted = int(dut.mem_addr.value)
            dut.mem_gnt.value = int(granted is not None)
            answer = returns.pop(0)
            dut.mem_rvalid.value = int(answer is not None)
            dut.mem_rdata.value = self.words.get(answer, 0) if answer is not None else 0
            returns.append(granted)
            await FallingEdge(dut.clk)

    async def program(self, slot, code, epoch_steps):
        f = code.fields
        ctrl = (f["mode"] | f["g1_len"] << 4 | f["g2_len"] << 9 | (f["ovl_len"] & 0x1F) << 14
                | f["ovl_en"] << 19 | f["ovl_mem"] << OVL_MEM_BIT)
        values = {WORD_CTRL: ctrl, WORD_LEN: f["code_last"], WORD_G1_TAPS: f["g1_taps"],
                  WORD_G1_INIT: f["g1_init"], WORD_G2_TAPS: f["g2_taps"], WORD_G2_INIT: f["g2_init"],
                  WORD_G1_RESET: f["g1_reset"], WORD_OVERLAY: f["overlay"]}
        dut = self.dut
        for word, value in values.items():
            dut.cfg_wr_en.value = 1
            dut.cfg_wr_slot.value = slot
            dut.cfg_wr_word.value = word
            dut.cfg_wr_data.value = value
            await FallingEdge(dut.clk)
        dut.cfg_wr_en.value = 0
        self.epoch_steps[slot] = epoch_steps
        dut.cfg_epoch_steps.value = sum(steps << (20 * channel) for channel, steps in enumerate(self.epoch_steps))

    async def seek(self, slot, chip, period, pilot):
        dut = self.dut
        dut.seek_req.value = 1
        dut.seek_req_slot.value = slot
        dut.seek_req_chip.value = chip
        dut.seek_req_period.value = period
        dut.seek_req_pilot.value = pilot
        dut.seek_req_slot_sel.value = 0
        await FallingEdge(dut.clk)
        dut.seek_req.value = 0
        await wait_until(dut.clk, lambda: int(dut.seek_done.value), SEEK_CYCLES, "seek_done", rising=False)
        assert int(dut.seek_done_slot.value) == slot
        await FallingEdge(dut.clk)

    async def step(self, slot):
        dut = self.dut
        dut.run_slot.value = slot
        dut.run_take.value = 1
        dut.run_step.value = 1
        await FallingEdge(dut.clk)
        dut.run_take.value = 0
        dut.run_step.value = 0


async def read_prompt(bench, slot):
    """Prompt index and slot, period, the five replica values (oldest, two positions late, first) and the
    epoch flag."""
    dut = bench.dut
    dut.run_slot.value = slot
    await Timer(1, unit="ps")
    hist = int(dut.run_hist.value)
    values = [(hist >> (2 * (TAPS - 1 - tap))) & 3 for tap in range(TAPS)]
    prompt = (int(dut.run_index.value), int(dut.run_prompt_slot.value))
    return prompt, int(dut.run_period.value), values, int(dut.run_epoch_begin.value)


async def seek_and_run(bench, code, slot, target, period, pilot, epoch_steps, steps, spacing):
    """Seek to target in period, then take steps run steps; check the prompt, its replica values and the
    epoch flag after the seek and after every step."""
    await bench.program(slot, code, epoch_steps)
    await bench.seek(slot, target, period, pilot)
    periods = len(code.ovl_bits)
    position = (period + 2 * max(periods, 1)) * code.length + (2 * target if code.pair else target)
    what = (f"mode {code.fields['mode']} length {code.length} overlay {periods} "
            f"{'memory' if code.fields['ovl_mem'] else 'register'} target {target} period {period} pilot {pilot}")
    for step in range(steps + 1):
        prompt, got_period, values, begin = await read_prompt(bench, slot)
        expected_offset, expected_period = code.place(position)
        expected_prompt = code.index_slot(expected_offset)
        expected = [code.replica(position + offset, pilot) for offset in range(-2, 3)]
        assert (prompt, got_period) == (expected_prompt, expected_period), \
            f"{what}, step {step}: prompt at {prompt} in period {got_period}, expected {expected_prompt} in " \
            f"{expected_period}"
        assert values == expected, f"{what}, step {step}: replica values {values}, expected {expected}"
        if step:
            limit = epoch_steps if 0 < epoch_steps < code.length else code.length
            expected_begin = int(expected_offset % limit == 0)
            assert begin == expected_begin, f"{what}, step {step}: epoch begin {begin}, expected {expected_begin}"
        if step == steps:
            break
        await bench.step(slot)
        position += 1
        for _ in range(spacing):
            await FallingEdge(bench.dut.clk)


def targets_of(rng, length):
    near = {0, 1, 2, length - 1, length - 2}
    near.add(rng.randrange(length))
    return sorted(target for target in near if 0 <= target < length)


@cocotb.test()
@watchdog(400_000, clock="clk")
async def seek_short_register_codes(dut):
    """Gold, single-register and both-L2C-code generators of 1 to 8 chips, every seek target, with and without
    a register overlay and pilot wipe."""
    rng = random.Random(seed() * 31 + 1)
    bench = LaneBench(dut, rng)
    await bench.start()
    for length in range(1, 9):
        for mode in (MODE_GOLD, MODE_SINGLE, MODE_CMCL):
            ovl_len = rng.choice((0, rng.randint(2, 20)))
            code, _ = register_code(rng, mode, length, ovl_len)
            for target in range(length):
                period = rng.randrange(ovl_len) if ovl_len else 0
                await seek_and_run(bench, code, rng.randrange(3), target, period, rng.randint(0, 1),
                                   rng.randint(0, length + 1), 3 * length + 4, 0)


@cocotb.test()
@watchdog(400_000, clock="clk")
async def seek_short_memory_codes(dut):
    """Memory codes of 1 to 8 chips, every seek target, with a memory overlay or a register overlay."""
    rng = random.Random(seed() * 31 + 2)
    bench = LaneBench(dut, rng)
    await bench.start()
    for length in range(1, 9):
        for ovl_mem in (True, False):
            ovl_length = rng.randint(1, 70) if ovl_mem else rng.choice((0, rng.randint(2, 20)))
            code, words = memory_code(rng, length, ovl_length, ovl_mem)
            bench.words = words
            for target in range(length):
                period = rng.randrange(ovl_length) if ovl_length else 0
                await seek_and_run(bench, code, rng.randrange(3), target, period, 1,
                                   rng.randint(0, length + 1), 3 * length + 4, 0)


@cocotb.test()
@watchdog(400_000, clock="clk")
async def seek_longer_codes(dut):
    """Codes of 9 to 100 chips in both kinds, seeks near the period ends, run steps spaced for the fetches."""
    rng = random.Random(seed() * 31 + 3)
    bench = LaneBench(dut, rng)
    await bench.start()
    for length in (9, 31, 32, 33, 40, 64, 65, 100):
        for kind in ("register", "memory"):
            if kind == "register":
                ovl_len = rng.choice((0, rng.randint(2, 20)))
                code, words = register_code(rng, MODE_GOLD, length, ovl_len)
            else:
                ovl_len = rng.randint(1, 100)
                code, words = memory_code(rng, length, ovl_len, True)
            bench.words = words
            for target in targets_of(rng, length):
                period = rng.randrange(ovl_len) if ovl_len else 0
                await seek_and_run(bench, code, rng.randrange(3), target, period, 1, rng.randint(0, length),
                                   40, 24)

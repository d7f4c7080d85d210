"""Library cell tests: both FIFOs and both RAM wrappers."""
import random


import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.simtime import get_sim_time

from mgn_watchdog import watchdog

FIFO_DEPTH = 8
R1_BIG_DEPTH = 300
R1_SMALL_DEPTH = 64
R2_BIG_DEPTH = 600
R2_SMALL_DEPTH = 128


def value(signal):
    return int(signal.value)


async def reset_all(dut):
    dut.rst_a_n.value = 0
    dut.rst_b_n.value = 0
    for name in ("sf_in_valid", "sf_out_ready", "af_wr_valid", "af_rd_ready", "r1_en", "r1_we",
                 "r2_wr_en", "r2_rd_en"):
        getattr(dut, name).value = 0
    for name in ("sf_in_data", "af_wr_data", "r1_addr", "r1_wdata", "r2_wr_addr", "r2_wr_data",
                 "r2_rd_addr"):
        getattr(dut, name).value = 0
    await Timer(50, unit="ns")
    dut.rst_a_n.value = 1
    dut.rst_b_n.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk_a)


def start_clocks(dut, period_a, period_b):
    cocotb.start_soon(Clock(dut.clk_a, period_a, unit="ps").start())
    cocotb.start_soon(Clock(dut.clk_b, period_b, unit="ps").start())


# synchronous FIFO

@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def fifo_sync_random(dut):
    """Random valid and ready against a queue model, count checked every cycle."""
    rng = random.Random(11 + 1000 * cocotb.RANDOM_SEED)
    start_clocks(dut, 10000, 7000)
    await reset_all(dut)

    queue = []
    next_word = 0
    valid = 0
    pushed = popped = 0
    saw_full = saw_empty = False
    for cycle in range(3000):
        await FallingEdge(dut.clk_a)
        assert value(dut.sf_count) == len(queue), f"cycle {cycle}: count {value(dut.sf_count)}, model {len(queue)}"
        assert value(dut.sf_in_ready) == (len(queue) < FIFO_DEPTH)
        assert value(dut.sf_out_valid) == (len(queue) > 0)
        saw_full |= len(queue) == FIFO_DEPTH
        saw_empty |= len(queue) == 0 and cycle > 10
        if queue:
            assert value(dut.sf_out_data) == queue[0], f"cycle {cycle}: head {value(dut.sf_out_data):#x}, model {queue[0]:#x}"

        # phases bias the queue toward full, then toward empty
        phase = (cycle // 300) % 2
        in_probability = 0.8 if phase == 0 else 0.3
        out_probability = 0.3 if phase == 0 else 0.8
        ready_now = value(dut.sf_in_ready)
        if not valid and rng.random() < in_probability:
            valid = 1
            dut.sf_in_data.value = next_word
        dut.sf_in_valid.value = valid
        out_ready = int(rng.random() < out_probability)
        dut.sf_out_ready.value = out_ready

        popping = out_ready and queue
        if popping:
            queue.pop(0)
            popped += 1
        if valid and ready_now:
            queue.append(next_word)
            next_word = (next_word + 1) & 0xFFFF
            valid = 0
            pushed += 1
    assert saw_full and saw_empty, "the run never reached full and empty"
    dut._log.info("sync FIFO: %d pushed, %d popped", pushed, popped)


# asynchronous FIFO

class AsyncFifoScoreboard:
    def __init__(self):
        self.resets = 0
        self.floor_after_reset = 0
        self.presented = 0
        self.last_read = None
        self.last_read_resets = 0
        self.reads = 0
        self.writes = 0
        self.writer_done = False
        self.old_words_until = 0


async def async_writer(dut, board, rng, cycles, probability, stop):
    """Offers counting words; a word counts as accepted once a clk_a cycle passes with no reset."""
    valid = 0
    pending = None
    cycle = 0
    while cycle < cycles or valid:
        cycle += 1
        await FallingEdge(dut.clk_a)
        if pending is not None:
            word, resets_then = pending
            pending = None
            if board.resets == resets_then:
                board.presented = word + 1
                board.writes += 1
                valid = 0
        if not valid and cycle < cycles and not stop() and rng.random() < probability():
            valid = 1
        dut.af_wr_valid.value = valid
        dut.af_wr_data.value = board.presented & 0xFFFF
        if valid and value(dut.af_wr_ready):
            pending = (board.presented, board.resets)
    dut.af_wr_valid.value = 0
    board.writer_done = True


async def async_reader(dut, board, rng, cycles, probability):
    """Takes words and checks their order; keeps taking until the writer has finished."""
    cycle = 0
    while cycle < cycles or not board.writer_done:
        cycle += 1
        await FallingEdge(dut.clk_b)
        ready = int(rng.random() < probability()) if cycle < cycles else 1
        dut.af_rd_ready.value = ready
        if ready and value(dut.af_rd_valid):
            word = value(dut.af_rd_data)
            continues = board.last_read is not None and word == (board.last_read + 1) & 0xFFFF
            if continues and get_sim_time("ps") < board.old_words_until:
                # a word queued before a write-side reset, read while the reset crosses
                board.last_read = word
                board.reads += 1
                continue
            if board.last_read is not None and board.last_read_resets == board.resets:
                assert word == (board.last_read + 1) & 0xFFFF, f"read {word:#x} after {board.last_read:#x}"
            else:
                assert word >= (board.floor_after_reset & 0xFFFF), (
                    f"read {word:#x}, written before the last reset (floor {board.floor_after_reset:#x})")
            board.last_read = word
            board.last_read_resets = board.resets
            board.reads += 1
    dut.af_rd_ready.value = 0


async def pulse_reset(dut, board, signal, clock, low_cycles, old_words_ps=0):
    board.resets += 1
    board.floor_after_reset = board.presented
    board.old_words_until = get_sim_time("ps") + old_words_ps
    signal.value = 0
    for _ in range(low_cycles):
        await RisingEdge(clock)
    await Timer(rng_offset(), unit="ps")
    signal.value = 1


def rng_offset():
    return random.randint(100, 2900)


async def async_fifo_traffic(dut, period_a, period_b, seed):
    rng = random.Random(seed + 1000 * cocotb.RANDOM_SEED)
    start_clocks(dut, period_a, period_b)
    await reset_all(dut)
    board = AsyncFifoScoreboard()
    state = {"write_probability": 0.7, "read_probability": 0.6, "stop": False}
    total_ns = 60000
    cycles_a = total_ns * 1000 // period_a
    cycles_b = total_ns * 1000 // period_b
    writer = cocotb.start_soon(async_writer(dut, board, rng, cycles_a, lambda: state["write_probability"],
                                            lambda: state["stop"]))
    reader = cocotb.start_soon(async_reader(dut, board, rng, cycles_b, lambda: state["read_probability"]))

    # resets of each side alone, at times unrelated to either clock
    for step in range(6):
        await Timer(7000 + rng.randint(0, 900), unit="ns")
        state["write_probability"] = rng.choice([0.2, 0.7, 1.0])
        state["read_probability"] = rng.choice([0.2, 0.6, 1.0])
        await Timer(rng.randint(1, 9999), unit="ps")
        if step % 2 == 0:
            # the write side must stay in reset for six read clocks
            shortest = -(-6 * period_b // period_a)
            await pulse_reset(dut, board, dut.rst_a_n, dut.clk_a, rng.randint(shortest, shortest + 5),
                              old_words_ps=3 * period_b)
        else:
            await pulse_reset(dut, board, dut.rst_b_n, dut.clk_b, rng.randint(1, 6))
    await writer
    await reader
    assert board.reads > 500, f"only {board.reads} words read"
    dut._log.info("async FIFO: %d written, %d read, %d resets", board.writes, board.reads, board.resets)


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def fifo_async_slow_writer(dut):
    """Unrelated clocks, reader faster, random valid and ready, resets of each side alone."""
    await async_fifo_traffic(dut, 10000, 6130, 21)


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def fifo_async_fast_writer(dut):
    """Writer faster than the reader, so the FIFO runs full, resets of each side alone."""
    await async_fifo_traffic(dut, 4870, 11030, 22)


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def fifo_async_full_empty(dut):
    """A stalled reader lets exactly the depth in, then the reader drains to empty."""
    rng = random.Random(23 + 1000 * cocotb.RANDOM_SEED)
    start_clocks(dut, 10000, 13370)
    await reset_all(dut)
    board = AsyncFifoScoreboard()
    writer = cocotb.start_soon(async_writer(dut, board, rng, 60, lambda: 1.0, lambda: False))
    for _ in range(66):
        await FallingEdge(dut.clk_a)
    assert board.writes == FIFO_DEPTH, f"{board.writes} words accepted with the reader stalled"
    assert value(dut.af_wr_ready) == 0, "wr_ready high while full"
    assert value(dut.af_wr_valid) == 1, "the writer should still be offering its ninth word"
    reader = cocotb.start_soon(async_reader(dut, board, rng, 40, lambda: 1.0))
    await reader
    await writer
    assert board.writes == FIFO_DEPTH + 1
    assert board.reads == FIFO_DEPTH + 1, f"{board.reads} words read"
    assert value(dut.af_rd_valid) == 0, "rd_valid high while empty"
    for _ in range(4):
        await FallingEdge(dut.clk_a)
    assert value(dut.af_wr_ready) == 1, "wr_ready low after draining"


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def fifo_async_reset_empties(dut):
    """A write-side reset with words queued empties the read side within three read clocks, and the
    first word written after it comes out."""
    start_clocks(dut, 10000, 13370)
    await reset_all(dut)
    board = AsyncFifoScoreboard()
    rng = random.Random(24 + 1000 * cocotb.RANDOM_SEED)
    await cocotb.start_soon(async_writer(dut, board, rng, 6, lambda: 1.0, lambda: False))
    await FallingEdge(dut.clk_b)
    assert value(dut.af_rd_valid) == 1, "no word queued before the reset"
    dut.rst_a_n.value = 0
    await Timer(1, unit="ns")
    assert value(dut.af_wr_ready) == 0, "write side ready during its reset"
    for _ in range(3):
        await RisingEdge(dut.clk_b)
    await Timer(1, unit="ns")
    assert value(dut.af_rd_valid) == 0, "read side still offers data three clocks into a write-side reset"
    await Timer(60, unit="ns")
    dut.rst_a_n.value = 1
    for _ in range(10):
        await FallingEdge(dut.clk_b)
        assert value(dut.af_rd_valid) == 0, "words survived the reset"
    assert value(dut.af_wr_ready) == 1

    # the first word after the reset is kept
    await FallingEdge(dut.clk_a)
    dut.af_wr_valid.value = 1
    dut.af_wr_data.value = 0x5A5A
    await FallingEdge(dut.clk_a)
    dut.af_wr_valid.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk_b)
        if value(dut.af_rd_valid):
            break
    assert value(dut.af_rd_valid) == 1 and value(dut.af_rd_data) == 0x5A5A, "the first word after the reset was lost"


# RAM wrappers

class PipelineCheck:
    """Expected rdata: the word of the latest read, seen two cycles after it was issued."""

    def __init__(self, name):
        self.name = name
        self.stages = [None]
        self.expected = None
        self.checked = 0

    def issue(self, word):
        self.stages.append(word)

    def idle(self):
        self.stages.append(None)

    def check(self, observed):
        arrived = self.stages.pop(0)
        if arrived is not None:
            self.expected = arrived
        if self.expected is not None and self.expected != "unknown":
            assert observed == self.expected, f"{self.name}: rdata {observed:#x}, expected {self.expected:#x}"
            self.checked += 1


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def ram_1p_random(dut):
    """Random reads and writes, rdata two cycles after a read and held otherwise."""
    rng = random.Random(31 + 1000 * cocotb.RANDOM_SEED)
    start_clocks(dut, 10000, 7000)
    await reset_all(dut)
    big = {}
    small = {}
    big_check = PipelineCheck("ram_1p 300x40")
    small_check = PipelineCheck("ram_1p 64x40")
    for cycle in range(4000):
        await FallingEdge(dut.clk_a)
        if cycle > 0:
            big_check.check(value(dut.r1_big_rdata))
            small_check.check(value(dut.r1_small_rdata))
        en = int(rng.random() < 0.7)
        we = int(rng.random() < (0.6 if cycle < 1500 else 0.3))
        address = rng.randrange(R1_BIG_DEPTH) if rng.random() < 0.7 else rng.randrange(R1_SMALL_DEPTH)
        word = rng.getrandbits(40)
        dut.r1_en.value = en
        dut.r1_we.value = we
        dut.r1_addr.value = address
        dut.r1_wdata.value = word
        if en and we:
            big[address] = word
            if address < R1_SMALL_DEPTH:
                small[address] = word
        if en and not we:
            big_check.issue(big.get(address, "unknown"))
            if address < R1_SMALL_DEPTH:
                small_check.issue(small.get(address, "unknown"))
            else:
                small_check.idle()
        else:
            big_check.idle()
            small_check.idle()
    assert big_check.checked > 1000 and small_check.checked > 1000


@cocotb.test()
@watchdog(50_000, clock="clk_a")
async def ram_2p_random(dut):
    """Random writes and reads in the same cycle, same-address reads return the old word."""
    rng = random.Random(32 + 1000 * cocotb.RANDOM_SEED)
    start_clocks(dut, 10000, 7000)
    await reset_all(dut)
    contents = {}
    big_check = PipelineCheck("ram_2p 600x20")
    small_check = PipelineCheck("ram_2p 128x20")
    collisions = 0
    last_write = None
    for cycle in range(4000):
        await FallingEdge(dut.clk_a)
        if cycle > 0:
            big_check.check(value(dut.r2_big_rd_data))
            small_check.check(value(dut.r2_small_rd_data))
        wr_en = int(rng.random() < 0.6)
        rd_en = int(rng.random() < 0.6)
        # narrow address ranges make collisions and back-to-back hits common
        span = R2_SMALL_DEPTH if rng.random() < 0.5 else R2_BIG_DEPTH
        wr_address = rng.randrange(span) if rng.random() < 0.5 else rng.randrange(8)
        rd_choice = rng.random()
        if rd_choice < 0.25:
            rd_address = wr_address
        elif rd_choice < 0.45 and last_write is not None:
            rd_address = last_write
        else:
            rd_address = rng.randrange(span) if rng.random() < 0.5 else rng.randrange(8)
        word = rng.getrandbits(20)
        dut.r2_wr_en.value = wr_en
        dut.r2_wr_addr.value = wr_address
        dut.r2_wr_data.value = word
        dut.r2_rd_en.value = rd_en
        dut.r2_rd_addr.value = rd_address
        if rd_en:
            old = contents.get(rd_address, "unknown")
            if wr_en and wr_address == rd_address:
                collisions += 1
            big_check.issue(old)
            if rd_address < R2_SMALL_DEPTH:
                small_check.issue(old)
            else:
                small_check.idle()
        else:
            big_check.idle()
            small_check.idle()
        if wr_en:
            contents[wr_address] = word
            last_write = wr_address
        else:
            last_write = None
    assert collisions > 100, f"only {collisions} same-address cycles"
    assert big_check.checked > 1000 and small_check.checked > 500

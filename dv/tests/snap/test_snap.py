"""Snapshot bench: capture and replay against the capture buffer model of doc/snap.rst."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from mgn_watchdog import watchdog
from mgn_model.tickorder import TICK_MODULUS, wrap
import regbus
from snap_model import ERR_GAP, ERR_LAPPED, ERR_NO_DATA, SAMPLES, SnapModel

CLOCK_PS = 16290

REG_CTRL = 0x000
REG_THRESH = 0x004
REG_STATUS = 0x008
REG_EVENTS = 0x00C
REG_SESSION_LO = 0x010
REG_SESSION_HI = 0x014
REG_WRAP_LO = 0x018
REG_WRAP_HI = 0x01C
REG_LAST_LO = 0x020
REG_LAST_HI = 0x024
REG_WR_PTR = 0x028
REG_RD0_STATUS = 0x030
REG_RD1_STATUS = 0x034
REG_RD1_TICK_LO = 0x040
REG_RD1_TICK_HI = 0x044
REG_RD1_LEN = 0x048
REG_RD1_CTRL = 0x04C
REG_RD1_CMD = 0x050
REG_RD1_COUNT = 0x054
REG_RD1_SIG = 0x058

RATE_2M, RATE_4M, RATE_20M = 0, 1, 2
STEP = {RATE_2M: 10, RATE_4M: 5, RATE_20M: 1}


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Bench(regbus.FallingEdgeRegisters):
    unit = "snap"

    def __init__(self, dut):
        self.dut = dut
        self.model = SnapModel()
        self.rng = random.Random(seed())
        self.rate = {0: RATE_20M, 1: RATE_20M}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CLOCK_PS, unit="ps").start())
        for name in ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_abort",
                     "gen_a_start", "gen_a_first_tick", "gen_a_count", "gen_a_step", "gen_a_gap",
                     "gen_b_start", "gen_b_first_tick", "gen_b_count", "gen_b_step", "gen_b_gap",
                     "wipe_rd_req", "wipe_rd_tick", "wipe_rd_len", "wipe_rd_cancel", "wipe_rd_ready",
                     "icm_rd_req", "icm_rd_tick", "icm_rd_len", "icm_rd_cancel", "icm_rd_ready"):
            getattr(dut, name).value = 0
        dut.gen_a_interval.value = 1
        dut.gen_b_interval.value = 1
        dut.fe_a_rate.value = RATE_20M
        dut.fe_b_rate.value = RATE_20M
        dut.core_rst_n.value = 0
        await Timer(40, unit="ns")
        await FallingEdge(dut.clk_core)
        dut.core_rst_n.value = 1
        await FallingEdge(dut.clk_core)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_core)

    # register bus
    async def reg_tick(self, low_addr):
        low = await self.reg_read(low_addr)
        high = await self.reg_read(low_addr + 4)
        return (high << 32) | low

    # capture control
    async def arm(self, stream=0, mode=0):
        await self.reg_write(REG_CTRL, 0)
        self.model.stop()
        await self.reg_write(REG_CTRL, 1 | (mode << 1) | (stream << 2))
        self.model.arm(stream, mode)

    async def stop(self):
        await self.reg_write(REG_CTRL, 0)
        self.model.stop()

    async def set_thresh(self, value):
        await self.reg_write(REG_THRESH, value)
        self.model.thresh = value

    def play_start(self, stream, first_tick, count, rate=RATE_20M, interval=1, gap=False):
        """Start a player burst; the model takes it at once, which is exact as long as no register
        changes capture while the burst runs."""
        dut = self.dut
        prefix = "gen_b_" if stream else "gen_a_"
        getattr(dut, "fe_b_rate" if stream else "fe_a_rate").value = rate
        getattr(dut, prefix + "first_tick").value = first_tick
        getattr(dut, prefix + "count").value = count
        getattr(dut, prefix + "step").value = STEP[rate]
        getattr(dut, prefix + "interval").value = interval
        getattr(dut, prefix + "gap").value = int(gap)
        getattr(dut, prefix + "start").value = 1
        self.model.feed_burst(stream, first_tick, count, STEP[rate], gap, rate)
        return first_tick + count * STEP[rate]

    async def play_pulse_end(self, stream):
        dut = self.dut
        prefix = "gen_b_" if stream else "gen_a_"
        await FallingEdge(dut.clk_core)
        getattr(dut, prefix + "start").value = 0

    async def play(self, stream, first_tick, count, rate=RATE_20M, interval=1, gap=False):
        next_tick = self.play_start(stream, first_tick, count, rate, interval, gap)
        await self.play_pulse_end(stream)
        await self.play_wait(stream)
        return next_tick

    async def play_wait(self, stream):
        busy = self.dut.gen_b_busy if stream else self.dut.gen_a_busy
        if int(busy.value):
            await FallingEdge(busy)
        await FallingEdge(self.dut.clk_core)
        # let the last word reach the store
        await self.cycles(4)

    # readers
    async def window(self, reader, start_tick, length, ready_chance=1.0, ready_hold=0, timeout=None,
                     via="port"):
        """Request a window and collect it. Returns (samples, error, cycles)."""
        dut = self.dut
        if reader == 0:
            dut.wipe_rd_tick.value = start_tick
            dut.wipe_rd_len.value = length
            dut.wipe_rd_req.value = 1
            names = ("snap_rd0_valid", "snap_rd0_i", "snap_rd0_q", "snap_rd0_last", "snap_rd0_err",
                     "wipe_rd_ready", "wipe_rd_req")
        else:
            dut.icm_rd_tick.value = start_tick
            dut.icm_rd_len.value = length
            dut.icm_rd_req.value = 1
            names = ("snap_rd1_valid", "snap_rd1_i", "snap_rd1_q", "snap_rd1_last", "snap_rd1_err",
                     "icm_rd_ready", "icm_rd_req")
        valid, sample_i, sample_q, last, err, ready, req = (getattr(dut, name) for name in names)
        await FallingEdge(dut.clk_core)
        req.value = 0
        samples = []
        limit = timeout if timeout is not None else 200 + 4 * length
        rng = random.Random(self.rng.getrandbits(32))
        begin = get_sim_time("ps")
        cycle = 0
        while cycle < limit:
            go = cycle >= ready_hold and rng.random() < ready_chance
            ready.value = int(go)
            error = int(err.value)
            if error:
                ready.value = 0
                # the reader is idle from the next cycle on
                await FallingEdge(dut.clk_core)
                return samples, error, cycle
            if int(valid.value) and go:
                samples.append((int(sample_i.value), int(sample_q.value)))
                if int(last.value):
                    assert len(samples) == length, f"last after {len(samples)} of {length} samples"
                    await FallingEdge(dut.clk_core)
                    ready.value = 0
                    return samples, 0, cycle
            elif not int(valid.value) and cycle >= ready_hold:
                # nothing to take: sleep until the reader shows a sample or an error
                await First(RisingEdge(valid), ValueChange(err),
                            Timer((limit - cycle) * CLOCK_PS, unit="ps"))
            await FallingEdge(dut.clk_core)
            cycle = (get_sim_time("ps") - begin) // CLOCK_PS
        ready.value = 0
        hier = getattr(dut.u_snap, f"u_reader{reader}")
        raise AssertionError(f"reader {reader} window at {start_tick} ended neither by last nor error "
                             f"(state {int(hier.rd_state_q.value)}, {len(samples)} samples, issue tick "
                             f"{int(hier.issue_tick_q.value)}, left {int(hier.issue_remain_q.value)})")

    def expected(self, start_tick, length):
        ticks = self.model.window(start_tick, length)
        return [self.model.code_at(tick) for tick in ticks]

    def check_samples(self, samples, start_tick, length, what):
        expected = self.expected(start_tick, length)
        assert None not in expected[:len(samples)], f"{what}: model holds no sample there"
        for index, (got, want) in enumerate(zip(samples, expected)):
            assert got == want, f"{what}: sample {index} is {got}, expected {want}"

    def signature(self, start_tick, length):
        signature = 0
        for code_i, code_q in self.expected(start_tick, length):
            signature = ((signature << 4) | (signature >> 28)) & 0xFFFFFFFF
            signature ^= (code_q << 2) | code_i
        return signature

    def held(self, start_tick, length):
        """Samples of a window that the store holds, from its first one on."""
        expected = self.expected(start_tick, length)
        return expected.index(None) if None in expected else length

    async def reg_window(self, start_tick, length):
        await self.reg_write(REG_RD1_TICK_LO, start_tick & 0xFFFFFFFF)
        await self.reg_write(REG_RD1_TICK_HI, start_tick >> 32)
        await self.reg_write(REG_RD1_LEN, length)
        await self.reg_write(REG_RD1_CMD, 1)

    async def reg_window_end(self, limit=4000):
        for _ in range(limit // 20):
            status = await self.reg_read(REG_RD1_STATUS)
            if status & 1 == 0:
                return status
            await self.cycles(20)
        raise AssertionError(f"reader 1 still busy after {limit} cycles")

    async def check_status(self, reader, want, what):
        got = await self.reg_read(REG_RD1_STATUS if reader else REG_RD0_STATUS)
        assert got == want, (f"{what}: RD{reader}_STATUS {got:#010x} (BUSY {got & 1}, WAIT {got >> 1 & 1}, "
                             f"ERR {got >> 4 & 3}, REMAIN {got >> 8}), expected {want:#010x}")


def status_word(busy, wait, err, remain):
    """RDn_STATUS as the register table gives it."""
    return remain << 8 | err << 4 | wait << 1 | busy


@cocotb.test()
@watchdog(67_000)
async def replay_basic(dut):
    """Windows inside a held capture at the real 20.46 Msps pace, with back-pressure."""
    bench = Bench(dut)
    await bench.start()
    t0 = 1000 + bench.rng.randrange(64)
    await bench.arm(stream=0)
    assert await bench.reg_read(REG_STATUS) & 1 == 1
    await bench.play(0, t0, 4004, interval=3)

    assert await bench.reg_tick(REG_SESSION_LO) == t0
    assert await bench.reg_tick(REG_LAST_LO) == t0 + 3999, "the partial last word must not count"
    assert await bench.reg_tick(REG_WRAP_LO) == t0
    assert await bench.reg_read(REG_WR_PTR) == (1 << 16) | 500
    status = await bench.reg_read(REG_STATUS)
    assert status == (1 << 16) | (RATE_20M << 4) | 0b0011, f"status {status:#x}"

    for reader in (0, 1):
        start = t0 + bench.rng.randrange(8, 1500)
        length = bench.rng.randrange(300, 1200)
        samples, error, _ = await bench.window(reader, start, length, ready_chance=0.7)
        assert error == 0 and len(samples) == length
        bench.check_samples(samples, start, length, f"reader {reader}")

    # full-speed replay runs at one sample per clock once started
    samples, error, cycles = await bench.window(0, t0 + 3, 2000)
    assert error == 0
    bench.check_samples(samples, t0 + 3, 2000, "full speed")
    assert cycles < 2000 + 40, f"2000 samples took {cycles} cycles"

    # a window that reaches back before the session
    samples, error, _ = await bench.window(0, t0 - 1, 10)
    assert samples == [] and error == ERR_GAP
    assert (await bench.reg_read(REG_RD0_STATUS) >> 4) & 3 == ERR_GAP

    # a window of length 0 does nothing
    dut.wipe_rd_len.value = 0
    dut.wipe_rd_req.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_rd_req.value = 0
    for _ in range(40):
        await FallingEdge(dut.clk_core)
        assert int(dut.snap_idle.value) == 1 and int(dut.snap_rd0_err.value) == 0


@cocotb.test()
@watchdog(1_200_000)
async def far_ahead_and_lapped(dut):
    """A window more than a buffer ahead waits for capture; lapped windows stop with error 1."""
    bench = Bench(dut)
    await bench.start()
    t0 = 50_000
    await bench.arm(stream=0)

    # requested before any capture, 270,000 samples ahead; its word address aliases an early word
    far = t0 + 270_000 + 5
    far_task = cocotb.start_soon(bench.window(0, far, 400, timeout=300_000))
    await bench.cycles(3)
    # reader 1 follows capture live from the first sample
    live_task = cocotb.start_soon(bench.window(1, t0, 3000, timeout=300_000))
    end = await bench.play(0, t0, 271_000)

    samples, error, _ = await far_task
    assert error == 0, f"far-ahead window ended with error {error}"
    bench.check_samples(samples, far, 400, "far-ahead window")
    samples, error, _ = await live_task
    assert error == 0
    bench.check_samples(samples, t0, 3000, "live window")

    assert await bench.reg_read(REG_STATUS) >> 2 & 1 == 1
    assert await bench.reg_tick(REG_WRAP_LO) == t0 + SAMPLES
    oldest = bench.model.oldest_tick

    # overwritten before the request
    samples, error, _ = await bench.window(0, t0 + 1000, 50)
    assert samples == [] and error == ERR_LAPPED
    samples, error, _ = await bench.window(1, oldest - 1, 50)
    assert samples == [] and error == ERR_LAPPED
    samples, error, _ = await bench.window(0, oldest, 64)
    assert error == 0
    bench.check_samples(samples, oldest, 64, "oldest held samples")
    events = await bench.reg_read(REG_EVENTS)
    assert events & 0b0110 == 0b0110
    await bench.reg_write(REG_EVENTS, 0b0110)
    assert await bench.reg_read(REG_EVENTS) & 0b0110 == 0

    # lapped in mid-window: the reader is held, capture runs over its words
    start = bench.model.oldest_tick + 40
    length = 6000
    bench.play_start(0, end, 8000)
    task = cocotb.start_soon(bench.window(0, start, length, ready_hold=1500, timeout=20_000))
    await bench.play_pulse_end(0)
    samples, error, _ = await task
    await bench.play_wait(0)
    assert error == ERR_LAPPED, f"error {error} after {len(samples)} samples"
    assert 0 < len(samples) < length
    bench.check_samples(samples, start, len(samples), "samples before the lap")


@cocotb.test()
@watchdog(1_100_000)
async def one_shot_and_no_data(dut):
    """One-shot capture at 2.046 Msps fills and freezes; windows past its end stop with error 2."""
    bench = Bench(dut)
    await bench.start()
    t0 = 9 + 10 * 7_777
    await bench.arm(stream=1, mode=1)
    await bench.play(1, t0, SAMPLES + 300, rate=RATE_2M)

    status = await bench.reg_read(REG_STATUS)
    assert status & 0b1111 == 0b1110, f"status {status:#x}"
    assert (status >> 4) & 3 == RATE_2M and (status >> 6) & 1 == 1
    assert await bench.reg_read(REG_EVENTS) & 1 == 1
    assert int(dut.snap_evt_count.value) == 1
    last = t0 + (SAMPLES - 1) * 10
    assert await bench.reg_tick(REG_LAST_LO) == last
    assert bench.model.last_tick == last

    # off-grid start ticks round up to the next sample
    start = t0 + 123_456
    samples, error, _ = await bench.window(0, start, 300, ready_chance=0.5)
    assert error == 0
    bench.check_samples(samples, start, 300, "off-grid window")

    # across the end of the frozen snapshot
    start = last - 10 * 49
    samples, error, _ = await bench.window(1, start, 80)
    assert error == ERR_NO_DATA and len(samples) == 50
    bench.check_samples(samples, start, 50, "end of one-shot")
    samples, error, _ = await bench.window(0, last + 100, 8)
    assert samples == [] and error == ERR_NO_DATA

    # a gap after the snapshot is full does not touch it
    tag = await bench.reg_read(REG_STATUS) >> 16
    await bench.play(1, last + 5000, 100, rate=RATE_2M, gap=True)
    assert await bench.reg_read(REG_STATUS) >> 16 == tag

    # capture stopped by firmware while a reader waits
    await bench.arm(stream=0)
    t1 = 777
    await bench.play(0, t1, 203)
    task = cocotb.start_soon(bench.window(0, t1 + 190, 40, timeout=2000))
    await bench.cycles(60)
    assert (await bench.reg_read(REG_RD0_STATUS)) & 0b11 == 0b11, "reader should be waiting"
    await bench.stop()
    samples, error, _ = await task
    assert error == ERR_NO_DATA and len(samples) == 10
    bench.check_samples(samples, t1 + 190, 10, "before the stop")


@cocotb.test()
@watchdog(36_000)
async def rate_change_and_gap(dut):
    """A gap with a rate change restarts capture; a window across it stops with error 3."""
    bench = Bench(dut)
    await bench.start()
    await bench.arm(stream=1)
    t0 = 4_000
    end = await bench.play(1, t0, 3000)

    # a window that runs into the future, then the stream restarts at 4.092 Msps
    start = t0 + 2500
    task = cocotb.start_soon(bench.window(0, start, 5000, timeout=20_000))
    end = await bench.play(1, end, 1200)
    prefix = bench.expected(start, 1700)
    first_new = end + 800 + 4 - (end + 800) % 5
    end_new = await bench.play(1, first_new, 2400, rate=RATE_4M, gap=True)
    samples, error, _ = await task
    assert error == ERR_GAP, f"error {error} after {len(samples)} samples"
    assert 0 < len(samples) <= 1700
    assert samples == prefix[:len(samples)], "samples before the gap differ"
    events = await bench.reg_read(REG_EVENTS)
    assert events & 0b1010 == 0b1010

    status = await bench.reg_read(REG_STATUS)
    assert status >> 16 == 2 and (status >> 4) & 3 == RATE_4M
    assert await bench.reg_tick(REG_SESSION_LO) == first_new

    # old samples are gone, new ones replay with the 5-tick grid
    samples, error, _ = await bench.window(1, start, 10)
    assert samples == [] and error == ERR_GAP
    start = first_new + 5 * 300 - 3
    samples, error, _ = await bench.window(1, start, 500)
    assert error == 0
    bench.check_samples(samples, start, 500, "after the rate change")

    # a tick jump without the gap flag also restarts capture
    jump = end_new + 5 * 17
    await bench.play(1, jump, 400, rate=RATE_4M)
    assert await bench.reg_read(REG_STATUS) >> 16 == 3
    assert bench.model.t0 == jump and bench.model.tag == 3
    samples, error, _ = await bench.window(0, jump, 400)
    assert error == 0
    bench.check_samples(samples, jump, 400, "after the tick jump")

    # samples of the other stream are ignored
    await bench.play(0, jump + 10_000, 800, gap=True)
    assert await bench.reg_read(REG_STATUS) >> 16 == 3


@cocotb.test()
@watchdog(20_000)
async def live_follow_same_word(dut):
    """Readers that want the word capture is writing wait for the write and read it the cycle after."""
    bench = Bench(dut)
    await bench.start()
    await bench.arm(stream=0)
    start = 123_000
    for reader in (0, 1):
        end = bench.play_start(0, start, 2048, interval=bench.rng.choice([1, 2, 3]))
        task = cocotb.start_soon(bench.window(reader, start, 2048, timeout=20_000))
        await bench.play_pulse_end(0)
        samples, error, _ = await task
        await bench.play_wait(0)
        assert error == 0
        bench.check_samples(samples, start, 2048, f"live reader {reader}")
        start = end
    assert bench.model.tag == 1
    assert int(dut.same_word_waits.value) > 0, "no read met the write of its own word"


@cocotb.test()
@watchdog(150_000)
async def both_readers_and_priority(dut):
    """Both readers at full speed over old data while capture writes at full rate."""
    bench = Bench(dut)
    await bench.start()
    await bench.arm(stream=0)
    t0 = 7
    end = await bench.play(0, t0, 20_000)
    bench.play_start(0, end, 12_000)
    task0 = cocotb.start_soon(bench.window(0, t0 + 100, 8000))
    task1 = cocotb.start_soon(bench.window(1, t0 + 100, 8000, ready_chance=0.9))
    await bench.play_pulse_end(0)
    samples0, error0, cycles0 = await task0
    samples1, error1, cycles1 = await task1
    await bench.play_wait(0)
    assert error0 == 0 and error1 == 0
    bench.check_samples(samples0, t0 + 100, 8000, "reader 0")
    bench.check_samples(samples1, t0 + 100, 8000, "reader 1")
    assert cycles0 < 8000 + 100, f"reader 0 took {cycles0} cycles for 8000 samples"
    assert int(dut.conflicts_capture.value) > 0, "no capture bank conflict was exercised"
    assert int(dut.conflicts_readers.value) > 0, "no reader bank conflict was exercised"

    # reader 1 from the register window into its own sink
    start = t0 + 5_003
    length = 3_000
    await bench.reg_write(REG_RD1_CTRL, 1)
    await bench.reg_write(REG_RD1_TICK_LO, start & 0xFFFFFFFF)
    await bench.reg_write(REG_RD1_TICK_HI, start >> 32)
    await bench.reg_write(REG_RD1_LEN, length)
    await bench.reg_write(REG_RD1_CMD, 1)
    for _ in range(500):
        await bench.cycles(20)
        if (await bench.reg_read(REG_RD1_STATUS)) & 1 == 0:
            break
    assert await bench.reg_read(REG_RD1_COUNT) == length
    assert await bench.reg_read(REG_RD1_SIG) == bench.signature(start, length)
    await bench.reg_write(REG_RD1_CTRL, 0)

    # cancel and abort end a window at once, without an error
    for how in ("cancel", "abort"):
        dut.wipe_rd_tick.value = t0 + 50
        dut.wipe_rd_len.value = 5000
        dut.wipe_rd_req.value = 1
        await FallingEdge(dut.clk_core)
        dut.wipe_rd_req.value = 0
        dut.wipe_rd_ready.value = 1
        await bench.cycles(100)
        assert int(dut.snap_idle.value) == 0
        getattr(dut, "wipe_rd_cancel" if how == "cancel" else "ctl_job_abort").value = 1
        await FallingEdge(dut.clk_core)
        dut.wipe_rd_cancel.value = 0
        dut.ctl_job_abort.value = 0
        for _ in range(30):
            assert int(dut.snap_idle.value) == 1 and int(dut.snap_rd0_valid.value) == 0
            assert int(dut.snap_rd0_err.value) == 0
            await FallingEdge(dut.clk_core)
        dut.wipe_rd_ready.value = 0
    samples, error, _ = await bench.window(0, t0 + 60, 100)
    assert error == 0
    bench.check_samples(samples, t0 + 60, 100, "after cancel")


@cocotb.test()
@watchdog(20_000)
async def registers_and_threshold(dut):
    """Reset values, threshold, stream select, holding registers, errors and reader 0 before data."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.reg_read(REG_THRESH) == 0x10
    assert await bench.reg_read(REG_CTRL) == 0
    assert await bench.reg_read(REG_STATUS) == 0

    # no session and capture stopped
    samples, error, _ = await bench.window(0, 100, 10)
    assert samples == [] and error == ERR_NO_DATA
    await bench.cycles(2)
    assert int(dut.snap_evt_count.value) == 1

    for addr, write in ((REG_STATUS, True), (REG_LAST_LO, True), (REG_RD1_COUNT, True),
                        (0x02C, False), (0x05C, True), (0xFFC, False)):
        data, err = await bench.reg_access(addr, write, 0xFFFFFFFF)
        assert err == 1 and data == 0, f"offset {addr:#x} not refused"
    assert await bench.reg_read(REG_RD1_CMD) == 0

    # threshold 40 on stream B, stream A ignored
    await bench.set_thresh(40)
    await bench.arm(stream=1)
    high = (1 << 33) - 2000
    bench.play_start(0, 900, 500)
    await bench.play_pulse_end(0)
    await bench.play(1, high, 800)
    await bench.play_wait(0)
    assert await bench.reg_read(REG_CTRL) == 0b101
    assert await bench.reg_tick(REG_SESSION_LO) == high
    samples, error, _ = await bench.window(0, high + 8, 700, ready_chance=0.8)
    assert error == 0
    bench.check_samples(samples, high + 8, 700, "threshold 40")

    # the high half is held at the read of the low half
    low = await bench.reg_read(REG_LAST_LO)
    await bench.play(1, high + 800, 2048)
    high_half = await bench.reg_read(REG_LAST_HI)
    assert (high_half << 32 | low) == high + 799
    assert await bench.reg_tick(REG_LAST_LO) == high + 2847

    # arming again starts a new session on the next sample
    await bench.arm(stream=1)
    await bench.play(1, high + 5000, 16)
    status = await bench.reg_read(REG_STATUS)
    assert status >> 16 == 2 and status & 0b11 == 0b11


@cocotb.test()
@watchdog(30_000)
async def window_after_rearm(dut):
    """A window requested between re-arming and the first new sample waits for that sample."""
    bench = Bench(dut)
    await bench.start()
    await bench.set_thresh(5)
    await bench.arm(stream=0)
    await bench.play(0, 1000, 800)

    # inside the new session: waits, then streams the new samples
    await bench.arm(stream=0)
    task = cocotb.start_soon(bench.window(0, 5003, 300, timeout=4000))
    await bench.cycles(300)
    assert not task.done(), "window ended before capture had a sample of the new session"
    assert int(dut.snap_idle.value) == 0
    await bench.play(0, 4990, 600)
    samples, error, _ = await task
    assert error == 0, f"window after re-arm ended with error {error}"
    bench.check_samples(samples, 5003, 300, "after re-arm")

    # older than the new session: the gap error, but only once the new session exists
    await bench.arm(stream=0)
    task = cocotb.start_soon(bench.window(0, 1200, 50, timeout=4000))
    await bench.cycles(300)
    assert not task.done(), "window ended before capture had a sample of the new session"
    await bench.play(0, 9000, 64)
    _, error, _ = await task
    assert error == ERR_GAP, f"error {error}, expected the gap error"

    # stopped after re-arming with no sample: the previous session stays readable
    await bench.reg_write(REG_CTRL, 0)
    await bench.reg_write(REG_CTRL, 1)
    bench.model.arm(0, 0)
    await bench.reg_write(REG_CTRL, 0)
    bench.model.stop()
    samples, error, _ = await bench.window(0, 9008, 40)
    assert error == 0
    bench.check_samples(samples, 9008, 40, "stopped after re-arm")


@cocotb.test()
@watchdog(60_000)
async def windows_across_the_tick_wrap(dut):
    """Capture at 20.46 Msps runs on across the tick wrap at 2^48 in one session. A window requested
    before capture reaches it waits and then streams across the wrap, windows that straddle the wrap or
    follow it equal the model, and a window before the session still ends with the gap error. At
    4.092 Msps, with the player keeping the 5-tick step across the wrap, a window that starts within
    R - 1 ticks below 2^48 streams from the sample after the wrap."""
    bench = Bench(dut)
    await bench.start()
    await bench.arm(stream=0)
    t0 = TICK_MODULUS - 3000 + bench.rng.randrange(64)
    ahead = TICK_MODULUS - 40
    task = cocotb.start_soon(bench.window(0, ahead, 600, timeout=20_000))
    await bench.cycles(3)
    await bench.play(0, t0, 6000)
    samples, error, _ = await task
    assert error == 0, f"window across the wrap ended with error {error} after {len(samples)} samples"
    bench.check_samples(samples, ahead, 600, "window requested ahead of capture")
    assert bench.model.tag == 1 and await bench.reg_read(REG_STATUS) >> 16 == 1, "capture restarted at the wrap"
    assert await bench.reg_tick(REG_SESSION_LO) == t0
    assert await bench.reg_tick(REG_LAST_LO) == bench.model.last_tick < 3100

    for reader in (0, 1):
        start = TICK_MODULUS - bench.rng.randrange(100, 900)
        samples, error, _ = await bench.window(reader, start, 1500, ready_chance=0.7)
        assert error == 0
        bench.check_samples(samples, start, 1500, f"reader {reader} across the wrap")
        start = bench.rng.randrange(0, 1000)
        samples, error, _ = await bench.window(reader, start, 700)
        assert error == 0
        bench.check_samples(samples, start, 700, f"reader {reader} after the wrap")
    samples, error, _ = await bench.window(1, wrap(t0 - 1), 10)
    assert samples == [] and error == ERR_GAP

    # 4.092 Msps: ticks ..., 2^48 - 2, 3, 8, ... in one session
    await bench.arm(stream=1)
    t1 = TICK_MODULUS - 2 - 5 * 700
    await bench.play(1, t1, 1400, rate=RATE_4M)
    assert bench.model.tag == 2
    for start, first in ((TICK_MODULUS - 1, 3), (TICK_MODULUS - 4, TICK_MODULUS - 2)):
        samples, error, _ = await bench.window(0, start, 50)
        assert error == 0, f"window from {start} ended with error {error}"
        assert bench.model.first_of_window(start) == first
        bench.check_samples(samples, start, 50, f"window from 2^48 - {TICK_MODULUS - start}")


@cocotb.test()
@watchdog(40_000)
async def status_while_waiting_after_rearm(dut):
    """A window that ended with the no-data error with samples left, then capture re-armed in a gap of
    the stream and a new window requested before the first sample of the new session: the status reads
    BUSY and WAIT with the new length in REMAIN while the reader waits, and the window then streams the
    new session. The last error code stays. Both readers, reader 1 from the registers."""
    bench = Bench(dut)
    await bench.start()
    await bench.set_thresh(6)
    await bench.arm(stream=0)
    await bench.play(0, 2000, 800)
    await bench.stop()
    last = bench.model.last_tick
    await bench.reg_write(REG_RD1_CTRL, 1)

    t1 = 6000
    for reader in (1, 0):
        # a window past the end of stopped capture
        start, length = last - 19, 64
        held = bench.held(start, length)
        if reader:
            await bench.reg_window(start, length)
            await bench.reg_window_end()
            assert await bench.reg_read(REG_RD1_COUNT) == held
            assert await bench.reg_read(REG_RD1_SIG) == bench.signature(start, held)
        else:
            samples, error, _ = await bench.window(0, start, length)
            assert error == ERR_NO_DATA and len(samples) == held
            bench.check_samples(samples, start, held, "before the stop")
        await bench.check_status(reader, status_word(0, 0, ERR_NO_DATA, length - held), "after no data")

        # re-armed between bursts, a window of the coming session
        await bench.arm(stream=0)
        start, length = t1 + 37, 24
        if reader:
            await bench.reg_window(start, length)
        else:
            task = cocotb.start_soon(bench.window(0, start, length, timeout=4000))
            await bench.cycles(2)
        await bench.check_status(reader, status_word(1, 1, ERR_NO_DATA, length), "request after re-arm")
        await bench.cycles(200)
        await bench.check_status(reader, status_word(1, 1, ERR_NO_DATA, length), "waiting for the session")

        await bench.play(0, t1, 400)
        if reader:
            await bench.reg_window_end()
            assert await bench.reg_read(REG_RD1_COUNT) == length
            assert await bench.reg_read(REG_RD1_SIG) == bench.signature(start, length)
        else:
            samples, error, _ = await task
            assert error == 0, f"window after re-arm ended with error {error}"
            bench.check_samples(samples, start, length, "after re-arm")
        await bench.check_status(reader, status_word(0, 0, ERR_NO_DATA, 0), "after the window")
        await bench.stop()
        last = bench.model.last_tick
        t1 += 1000

    # a window of length 0 leaves nothing to deliver
    start, length = last + 50, 30
    samples, error, _ = await bench.window(0, start, length)
    assert samples == [] and error == ERR_NO_DATA
    await bench.check_status(0, status_word(0, 0, ERR_NO_DATA, length), "window after the end")
    dut.wipe_rd_tick.value = last - 40
    dut.wipe_rd_len.value = 0
    dut.wipe_rd_req.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_rd_req.value = 0
    await bench.check_status(0, status_word(0, 0, ERR_NO_DATA, 0), "window of length 0")


@cocotb.test()
@watchdog(20_000)
async def status_while_waiting_after_first_arming(dut):
    """Windows requested after the first arming and before the first sample read BUSY and WAIT with
    their length in REMAIN, then stream the session."""
    bench = Bench(dut)
    await bench.start()
    await bench.arm(stream=1)
    await bench.reg_write(REG_RD1_CTRL, 1)
    t0 = 31_000 + 5 * bench.rng.randrange(100)
    start0, length0 = t0 + 5 * 40 + 2, 150
    start1, length1 = t0 - 4, 24
    task = cocotb.start_soon(bench.window(0, start0, length0, timeout=6000))
    await bench.reg_window(start1, length1)
    await bench.check_status(0, status_word(1, 1, 0, length0), "reader 0 before the first sample")
    await bench.check_status(1, status_word(1, 1, 0, length1), "reader 1 before the first sample")
    await bench.cycles(100)
    await bench.check_status(0, status_word(1, 1, 0, length0), "reader 0 waiting")
    await bench.check_status(1, status_word(1, 1, 0, length1), "reader 1 waiting")

    await bench.play(1, t0, 600, rate=RATE_4M)
    samples, error, _ = await task
    assert error == 0, f"reader 0 ended with error {error}"
    bench.check_samples(samples, start0, length0, "reader 0")
    await bench.reg_window_end()
    assert await bench.reg_read(REG_RD1_COUNT) == length1
    assert await bench.reg_read(REG_RD1_SIG) == bench.signature(start1, length1)
    await bench.check_status(0, status_word(0, 0, 0, 0), "reader 0 after its window")
    await bench.check_status(1, status_word(0, 0, 0, 0), "reader 1 after its window")


@cocotb.test()
@watchdog(23_000)
async def reset_in_traffic(dut):
    """Core reset while capture runs and reader 0 streams, and an access in the first cycle after."""
    bench = Bench(dut)
    await bench.start()
    await bench.set_thresh(3)
    await bench.arm(stream=0)
    end = await bench.play(0, 500, 4000)
    bench.play_start(0, end, 30_000)
    await bench.play_pulse_end(0)
    dut.wipe_rd_tick.value = 600
    dut.wipe_rd_len.value = 20_000
    dut.wipe_rd_req.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_rd_req.value = 0
    dut.wipe_rd_ready.value = 1
    await bench.cycles(400)
    assert int(dut.snap_rd0_valid.value) == 1 or int(dut.snap_idle.value) == 0

    dut.core_rst_n.value = 0
    await bench.cycles(3)
    assert int(dut.snap_rd0_valid.value) == 0 and int(dut.snap_rb_ack.value) == 0
    assert int(dut.snap_idle.value) == 1 and int(dut.snap_evt.value) == 0
    dut.core_rst_n.value = 1
    data, err = await bench.reg_access(REG_STATUS, False)
    assert err == 0 and data == 0, f"status {data:#x} after reset"
    assert await bench.reg_read(REG_THRESH) == 0x10
    assert await bench.reg_read(REG_CTRL) == 0
    assert await bench.reg_read(REG_RD0_STATUS) == 0
    assert await bench.reg_read(REG_WR_PTR) == 0
    dut.wipe_rd_ready.value = 0

    # the unit works normally afterwards
    bench.model = SnapModel()
    await bench.arm(stream=0)
    await bench.play(0, 90_000, 800)
    samples, error, _ = await bench.window(0, 90_010, 500)
    assert error == 0
    bench.check_samples(samples, 90_010, 500, "after reset")

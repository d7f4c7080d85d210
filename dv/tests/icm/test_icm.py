"""mgn_icm bench: sweeps against icm_ref.py, tone tables, snapshot source, registers, excision ranges."""
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import icm_ref
from mgn_watchdog import watchdog
import regbus

CTRL = 0x000
STATUS = 0x004
IRQ_EN = 0x008
THRESH = 0x00C
TONE_CFG = 0x010
NOTCH_CFG = 0x014
EXC_CFG = 0x018
SNAP_TICK_LO = 0x01C
SNAP_TICK_HI = 0x020
CMD = 0x024
SWEEP_COUNT = 0x028
SWEEP_INFO = 0x02C
TONE_BASE = {0: 0x100, 1: 0x140}

NEW_A, LOST_A, NEW_B, LOST_B, SWEEP, SNAP_ERR, OVERRUN = (1 << n for n in range(7))
INPUTS = ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "snap_rd1_valid", "snap_rd1_i",
          "snap_rd1_q", "snap_rd1_last", "snap_rd1_err", "fe_a_tap_valid", "fe_a_tap_i", "fe_a_tap_q",
          "fe_a_tap_gap", "fe_a_tap_flush", "fe_b_tap_valid", "fe_b_tap_i", "fe_b_tap_q", "fe_b_tap_gap",
          "fe_b_tap_flush", "fe_notch_freq", "tb_tone_sel", "tb_tone_valid",
          "tb_tone_freq", "ctl_job_start", "ctl_job_desc", "exc_bin", "ctl_rpt_idx")
K = 1024
SWEEP_LEN = 1024 + 64 * (K + 16)


def ctrl_word(enable, source, snap_stream=0, log2k=10):
    return enable | source << 1 | snap_stream << 3 | log2k << 4


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.seeds = []
        self.sent = 0
        self.gap_request = {}
        self.gaps_sent = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, 16290, unit="ps").start())
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.core_rst_n.value = 0
        await Timer(100, unit="ns")
        await RisingEdge(dut.clk_core)
        await Timer(100, unit="ps")
        dut.core_rst_n.value = 1
        cocotb.start_soon(self.seed_monitor())

    async def seed_monitor(self):
        while True:
            await FallingEdge(self.dut.clk_core)
            seeds = int(self.dut.icm_notch_seed.value)
            if seeds:
                self.seeds.append((seeds, int(self.dut.icm_tone_freq.value)))

    async def access(self, addr, write=False, data=0):
        return await regbus.access_next_cycle(self.dut, "icm", addr, write, data)

    async def read(self, addr):
        data, err = await self.access(addr)
        assert not err, f"read of {addr:#x} refused"
        return data

    async def write(self, addr, data):
        _, err = await self.access(addr, True, data)
        assert not err, f"write of {addr:#x} refused"

    async def wait_sweeps(self, count, limit=400_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_core)
            if int(self.dut.u_icm.u_regs.sweep_count_q.value) >= count:
                return
        raise AssertionError(f"sweep {count} did not complete")

    async def wait_state(self, state, limit, message):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_core)
            if int(self.dut.u_icm.state_q.value) == state:
                return
        raise AssertionError(message)

    async def wait_sent(self, count):
        while self.sent <= count:
            await FallingEdge(self.dut.clk_core)

    async def send_gap(self, flush):
        """Flags the next tap sample of stream A as a gap and waits until the driver has sent it."""
        self.gap_request = {"a": flush}
        while self.gap_request:
            await FallingEdge(self.dut.clk_core)

    async def check_sweep_info(self, shift, count, source=None):
        info = await self.read(SWEEP_INFO)
        got = (info & 0x1F, (info >> 8) & 7) + (() if source is None else ((info >> 16) & 3,))
        expected = (shift, count) + (() if source is None else (source,))
        assert got == expected, f"SWEEP_INFO {info:#x}, model shift {shift}, {count} peaks"

    async def first_sweep(self, xi, xq, firsts, thresh, min_seeded=1):
        """Waits for the first sweep and checks the stream A table against the reference sweep of the samples
        from firsts[0] on, which the driver notes once the sweep has started."""
        await self.wait_sweeps(1)
        _, _, top = icm_ref.sweep(xi[firsts[0]:], xq[firsts[0]:], K, thresh)
        table = icm_ref.ToneTable()
        seeded, _, _ = table.update(top, 1, 2)
        assert len(seeded) >= min_seeded, f"the first sweep seeded {seeded}, model peaks {top}"
        await self.check_table(0, table)
        return table, seeded, top

    async def check_table(self, stream, table):
        base = TONE_BASE[stream]
        for t in range(4):
            freq = await self.read(base + 16 * t)
            power = await self.read(base + 16 * t + 4)
            info = await self.read(base + 16 * t + 8)
            got = (info & 1, (info >> 16) & 0x3FF, (info >> 8) & 0xFF)
            if table.valid[t]:
                assert got == (1, table.bin[t], table.age[t]), f"entry {t}: valid, bin, age {got}"
                assert power == table.power[t], f"entry {t}: power {power}, model {table.power[t]}"
                assert freq == table.bin[t] << 22, f"entry {t}: frequency {freq:#x}"
            else:
                assert got[0] == 0, f"entry {t} valid, model has it empty"


async def sweep_env(dut, thresh, writes=()):
    """A started bench with THRESH and then the given registers written."""
    env = Env(dut)
    await env.start()
    await env.write(THRESH, thresh)
    for addr, data in writes:
        await env.write(addr, data)
    return env


def tone_signal(rng, count, tones, noise, stop=None):
    """Complex 8-bit samples with tones (amplitude, cycles per sample); stop[k] ends tone k at that sample."""
    xi, xq = [], []
    for n in range(count):
        v = complex(rng.gauss(0, noise), rng.gauss(0, noise))
        for k, (amplitude, freq) in enumerate(tones):
            if stop is None or stop[k] is None or n < stop[k]:
                v += amplitude * complex(math.cos(2 * math.pi * freq * n), math.sin(2 * math.pi * freq * n))
        xi.append(max(-128, min(127, round(v.real))))
        xq.append(max(-128, min(127, round(v.imag))))
    return xi, xq


async def tap_driver(env, stream, xi, xq, spacing, firsts, gaps=None):
    """Offers one tap sample every spacing cycles and notes the sample index each sweep starts with.

    gaps maps a sample index to the streams whose tap carries a gap-flagged sample in that cycle,
    each with its flush flag, and env.gap_request does the same for the next sample. env.sent
    counts the samples offered.
    """
    dut = env.dut
    env.sent = 0
    for n in range(len(xi)):
        await FallingEdge(dut.clk_core)
        flagged = dict((gaps or {}).get(n, {}))
        flagged.update(env.gap_request)
        env.gap_request = {}
        if flagged:
            env.gaps_sent.append((n, sorted(flagged.items())))
        for name in {stream} | set(flagged):
            getattr(dut, f"fe_{name}_tap_valid").value = 1
            getattr(dut, f"fe_{name}_tap_gap").value = int(name in flagged)
            getattr(dut, f"fe_{name}_tap_flush").value = int(flagged.get(name, False))
            getattr(dut, f"fe_{name}_tap_i").value = xi[n] & 0xFF
            getattr(dut, f"fe_{name}_tap_q").value = xq[n] & 0xFF
        await RisingEdge(dut.clk_core)
        if int(dut.u_icm.fifo_push.value) and int(dut.u_icm.pushed_q.value) == 0:
            firsts.append(n)
        await FallingEdge(dut.clk_core)
        for name in ("a", "b"):
            getattr(dut, f"fe_{name}_tap_valid").value = 0
            getattr(dut, f"fe_{name}_tap_gap").value = 0
            getattr(dut, f"fe_{name}_tap_flush").value = 0
        env.sent = n + 1
        for _ in range(spacing - 2):
            await FallingEdge(dut.clk_core)


@cocotb.test()
@watchdog(1_200_000)
async def sweeps_and_tables(dut):
    """Two tap sweeps bit-exact to the reference; fill, seed, match, age-out, status and interrupt."""
    rng = random.Random(11 + cocotb.RANDOM_SEED)
    thresh = 1 << 20
    env = await sweep_env(dut, thresh, [(TONE_CFG, 0x0201), (NOTCH_CFG, 0xC6 | 1 << 16), (IRQ_EN, NEW_A | LOST_A)])
    tones = [(30, (75 + 0.3) / 1024), (12, -(200 + 0.1) / 1024)]
    total = 2 * SWEEP_LEN + 20000
    stop = [None, SWEEP_LEN + 2000]
    xi, xq = tone_signal(rng, total, tones, 20, stop)
    firsts = []
    cocotb.start_soon(tap_driver(env, "a", xi, xq, 2, firsts))
    await env.write(CTRL, ctrl_word(1, 0))

    # first sweep: both tones enter the table and their notches are seeded and engaged
    await env.wait_sweeps(1)
    assert firsts[0] + SWEEP_LEN <= stop[1], "first sweep ended after the tone stopped"
    table = icm_ref.ToneTable()
    s, count, top = icm_ref.sweep(xi[firsts[0]:], xq[firsts[0]:], K, thresh)
    seeded, new, lost = table.update(top, 1, 2)
    dut._log.info("sweep 1 from sample %d: shift %d, %d peaks %s", firsts[0], s, count, top)
    assert len(top) >= 2 and {b for _, b in top[:2]} == {75, 824}, f"model peaks {top}"
    await env.check_sweep_info(s, count, 0)
    await env.check_table(0, table)
    status = await env.read(STATUS)
    assert status & (NEW_A | SWEEP) == NEW_A | SWEEP and not status & (LOST_A | NEW_B | LOST_B), f"STATUS {status:#x}"
    assert int(dut.icm_irq.value) == 1
    seeded_mask = sum(1 << t for t in seeded)
    seen_mask = 0
    for mask, _ in env.seeds:
        assert not mask & seen_mask, f"entry seeded twice: {env.seeds}"
        seen_mask |= mask
    assert seen_mask == seeded_mask, f"seeds {env.seeds}, model entries {seeded}"
    for mask, freqs in env.seeds:
        for t in range(4):
            if mask >> t & 1:
                assert (freqs >> (32 * t)) & 0xFFFFFFFF == table.bin[t] << 22, "seed frequency"
    assert int(dut.icm_notch_engage.value) == seeded_mask, "engaged notches"
    await env.write(STATUS, 0x7F)
    assert int(dut.icm_irq.value) == 0
    env.seeds.clear()

    # second sweep: the second tone is gone; with AGE_MAX 0 its entry leaves at once
    await env.write(TONE_CFG, 0x0001)
    await env.wait_sweeps(2)
    assert firsts[1] >= stop[1], "second sweep started before the tone stopped"
    s, count, top = icm_ref.sweep(xi[firsts[1]:], xq[firsts[1]:], K, thresh)
    seeded, new, lost = table.update(top, 1, 0)
    dut._log.info("sweep 2 from sample %d: shift %d, %d peaks %s", firsts[1], s, count, top)
    await env.check_table(0, table)
    status = await env.read(STATUS)
    assert bool(status & NEW_A) == new and bool(status & LOST_A) == lost, f"STATUS {status:#x}, new {new}, lost {lost}"
    assert lost and int(dut.icm_irq.value) == 1
    assert sum(mask for mask, _ in env.seeds) == sum(1 << t for t in seeded), f"seeds {env.seeds}, model {seeded}"
    assert int(dut.icm_notch_engage.value) == sum(1 << t for t in range(4) if table.valid[t])
    count_reg = await env.read(SWEEP_COUNT)
    assert count_reg == 2
    await env.write(CTRL, 0)


async def snapshot_reader(env, xi, xq, error_at=None):
    """Answers one request of reader 1 with 2-bit samples, random stalls, and last or an error.

    A cancel ends the answer early; env.delivered counts the samples taken.
    """
    dut = env.dut
    rng = random.Random(5)
    while not int(dut.icm_rd_req.value):
        await RisingEdge(dut.clk_core)
    tick = int(dut.icm_rd_tick.value)
    length = int(dut.icm_rd_len.value)
    env.request = (tick, length)
    env.delivered = 0
    n = 0
    while n < length:
        await FallingEdge(dut.clk_core)
        if error_at is not None and n == error_at:
            dut.snap_rd1_valid.value = 0
            dut.snap_rd1_err.value = 1
            await FallingEdge(dut.clk_core)
            dut.snap_rd1_err.value = 0
            return
        offer = rng.random() < 0.8
        dut.snap_rd1_valid.value = int(offer)
        dut.snap_rd1_i.value = xi[n]
        dut.snap_rd1_q.value = xq[n]
        dut.snap_rd1_last.value = int(n == length - 1)
        await RisingEdge(dut.clk_core)
        if offer and int(dut.icm_rd_ready.value):
            n += 1
            env.delivered = n
        if int(dut.icm_rd_cancel.value):
            break
    await FallingEdge(dut.clk_core)
    dut.snap_rd1_valid.value = 0
    dut.snap_rd1_last.value = 0


def snap_code(value):
    return (2 if value < 0 else 0) | (1 if abs(value) >= 2 else 0)


def snapshot_codes(fi, fq):
    """Reader 1 codes of a signal, and the levels the monitor reads them as."""
    codes_i = [snap_code(v) for v in fi]
    codes_q = [snap_code(v) for v in fq]
    levels_i = [(-1 if c & 2 else 1) * (3 if c & 1 else 1) for c in codes_i]
    levels_q = [(-1 if c & 2 else 1) * (3 if c & 1 else 1) for c in codes_q]
    return codes_i, codes_q, levels_i, levels_q


@cocotb.test()
@watchdog(600_000)
async def snapshot_sweep(dut):
    """A snapshot sweep updates stream B's table and clears ENABLE; a reader error ends a sweep with no update."""
    rng = random.Random(23 + cocotb.RANDOM_SEED)
    thresh = 1 << 22
    env = await sweep_env(dut, thresh, [(SNAP_TICK_LO, 0x89ABCDEF), (SNAP_TICK_HI, 0x0123)])

    # reader error first
    cocotb.start_soon(snapshot_reader(env, [0] * SWEEP_LEN, [0] * SWEEP_LEN, error_at=300))
    await env.write(CTRL, ctrl_word(1, 2, snap_stream=1))
    for _ in range(2000):
        await RisingEdge(dut.clk_core)
    assert env.request == (0x0123_89ABCDEF, SWEEP_LEN), f"reader request {env.request}"
    status = await env.read(STATUS)
    assert status & SNAP_ERR and not status & SWEEP, f"STATUS {status:#x}"
    assert (await env.read(CTRL)) & 1 == 0, "ENABLE still set after the reader error"
    assert (await env.read(SWEEP_INFO)) >> 20 & 1 == 0, "sweep still busy"

    # a whole snapshot sweep
    fi, fq = tone_signal(rng, SWEEP_LEN, [(1.5, (-300 + 0.4) / 1024)], 1.0)
    codes_i, codes_q, levels_i, levels_q = snapshot_codes(fi, fq)
    cocotb.start_soon(snapshot_reader(env, codes_i, codes_q))
    await env.write(CTRL, ctrl_word(1, 2, snap_stream=1))
    await env.wait_sweeps(1)
    s, count, top = icm_ref.sweep(levels_i, levels_q, K, thresh)
    dut._log.info("snapshot sweep: shift %d, %d peaks %s", s, count, top)
    assert top and top[0][1] == 724, f"model peaks {top}"
    table = icm_ref.ToneTable()
    table.update(top, 1, 2)
    await env.check_table(1, table)
    await env.check_table(0, icm_ref.ToneTable())
    await env.check_sweep_info(s, count, 2)
    for _ in range(10):
        await RisingEdge(dut.clk_core)
    assert (await env.read(CTRL)) & 1 == 0, "ENABLE still set after the snapshot sweep"
    status = await env.read(STATUS)
    assert status & (NEW_B | SWEEP) == NEW_B | SWEEP and not status & NEW_A, f"STATUS {status:#x}"

    # firmware clear empties the table without events
    await env.write(STATUS, 0x7F)
    await env.write(CMD, 2)
    await env.check_table(1, icm_ref.ToneTable())
    assert await env.read(STATUS) == 0


@cocotb.test()
@watchdog(50_000)
async def overrun_and_ctrl(dut):
    """Taps in every cycle overrun the FIFO, which restarts the sweep; a CTRL write ends it."""
    env = Env(dut)
    await env.start()
    await env.write(CTRL, ctrl_word(1, 1))
    dut.fe_b_tap_valid.value = 1
    for _ in range(300):
        await RisingEdge(dut.clk_core)
    dut.fe_b_tap_valid.value = 0
    status = await env.read(STATUS)
    assert status & OVERRUN, f"STATUS {status:#x}"
    assert (await env.read(SWEEP_INFO)) >> 20 & 1, "no sweep running after the overrun"
    await env.write(CTRL, ctrl_word(0, 1))
    await RisingEdge(dut.clk_core)
    assert (await env.read(SWEEP_INFO)) >> 20 & 1 == 0, "sweep still running after CTRL cleared ENABLE"
    assert await env.read(SWEEP_COUNT) == 0


@cocotb.test()
@watchdog(20_000)
async def registers(dut):
    """Reset values, read-back masks, refused writes and holes, and an access in the first cycle after reset."""
    env = Env(dut)
    await env.start()
    resets = {CTRL: 0, STATUS: 0, IRQ_EN: 0, THRESH: 0x04000000, TONE_CFG: 0x0201, NOTCH_CFG: 0xC6,
              EXC_CFG: 0x00100180, SNAP_TICK_LO: 0, SNAP_TICK_HI: 0, CMD: 0, SWEEP_COUNT: 0, SWEEP_INFO: 0}
    for addr, value in resets.items():
        assert await env.read(addr) == value, f"{addr:#x} after reset"
    masks = {IRQ_EN: 0x7F, THRESH: 0xFFFFFFFF, TONE_CFG: 0xFF0F, NOTCH_CFG: 0xF01FF, EXC_CFG: 0x1FFFFFFF,
             SNAP_TICK_LO: 0xFFFFFFFF, SNAP_TICK_HI: 0xFFFF}
    for addr, mask in masks.items():
        await env.write(addr, 0xFFFFFFFF)
        assert await env.read(addr) == mask, f"{addr:#x} mask"
        await env.write(addr, 0)
    assert int(dut.icm_notch_shift.value) == 1, "SHIFT 0 acts as 1"
    await env.write(NOTCH_CFG, 0xF)
    assert int(dut.icm_notch_shift.value) == 8, "SHIFT 15 acts as 8"
    for addr in (SWEEP_COUNT, SWEEP_INFO, 0x100, 0x10C, 0x14C, 0x17C):
        _, err = await env.access(addr, True, 1)
        assert err, f"write to RO {addr:#x} not refused"
    for addr in (0x030, 0x0FC, 0x180, 0x101, 0x800, 0xFFC):
        for write in (False, True):
            data, err = await env.access(addr, write, 0xFFFFFFFF)
            assert (data, err) == (0, 1), f"hole {addr:#x}"
    for t in range(4):
        freq = 0x1000000 * (t + 1) + t
        dut.fe_notch_freq.value = freq << (32 * (4 + t))
        await RisingEdge(dut.clk_core)
        assert await env.read(0x14C + 16 * t) == freq, "notch frequency read-back"

    # core reset, then a request in the first cycle after it
    await FallingEdge(dut.clk_core)
    dut.core_rst_n.value = 0
    await RisingEdge(dut.clk_core)
    await Timer(100, unit="ps")
    dut.core_rst_n.value = 1
    data, err = await env.access(THRESH)
    assert (data, err) == (0x04000000, 0), "first access after the core reset"


@cocotb.test()
@watchdog(200_000)
async def excision_ranges(dut):
    """Report words and zeroed bins of random jobs and tones against the range rules, the review example first."""
    rng = random.Random(31 + cocotb.RANDOM_SEED)
    env = Env(dut)
    await env.start()
    dut.tb_tone_sel.value = 1

    def descriptor(f):
        words = [0] * 32
        words[0] = f["stream"] | f["excise"] << 9 | f["log2n"] << 12
        words[1] = f["nsub"] << 8 | f["planes"] << 16 | f["hoff"] << 24
        words[3] = f["passes"] | f["folds"] << 16
        words[7] = f["spp"] & 0xFFFFFFFF
        words[8] = f["spp"] >> 32
        words[10] = f["carr_freq"]
        words[11] = f["carr_rate"]
        words[13] = f["sub_freq"]
        return sum(w << (32 * n) for n, w in enumerate(words))

    khz = 2 ** 32 / 2.046e6 * 1e3
    review = dict(stream=0, excise=1, log2n=11, nsub=1, planes=1, hoff=0, passes=10, folds=1,
                  spp=2046 << 24, carr_freq=round(-3.2 * khz) & 0xFFFFFFFF, carr_rate=0, sub_freq=0)
    cases = [(review, [(1, 75 << 22), (0, 0), (0, 0), (0, 0)], 0x180, 16)]
    for _ in range(60):
        f = dict(stream=rng.randrange(2), excise=int(rng.random() < 0.85), log2n=rng.randint(8, 13),
                 nsub=rng.randint(1, 8), planes=rng.randint(1, 20), hoff=rng.randrange(256),
                 passes=rng.randint(1, 2000), folds=rng.randint(1, 20),
                 spp=rng.choice([2046, 4092, 20460, 10230, 255, 511]) << 24 | rng.randrange(1 << 24),
                 carr_freq=rng.randrange(1 << 32),
                 carr_rate=rng.choice([0, rng.randrange(1 << 32), rng.randrange(-40000, 40000) & 0xFFFFFFFF]),
                 sub_freq=rng.choice([0, rng.randrange(-3000000, 3000000) & 0xFFFFFFFF]))
        tones = [(int(rng.random() < 0.7), rng.choice([rng.randrange(1024) << 22, rng.randrange(1 << 32),
                                                      (f["carr_freq"] + rng.randrange(-500000, 500000)) & 0xFFFFFFFF]))
                 for _ in range(8)]
        cases.append((f, tones, rng.choice([0, 0x180, rng.randrange(1 << 16)]), rng.choice([0, 16, 3, 8191])))
    # more planes than push allows, so the span needs all seven bits of PLANES
    for planes in (40, 127):
        f = dict(review, planes=planes, hoff=3, carr_rate=2_000_000)
        tones = [(1, (f["carr_freq"] + round(150 * khz)) & 0xFFFFFFFF)] + [(0, 0)] * 3
        low_bits = icm_ref.excision_words(dict(f, planes=planes % 32), tones, 0x180, 8191)[0]
        assert icm_ref.excision_words(f, tones, 0x180, 8191)[0] != low_bits
        cases.append((f, tones, 0x180, 8191))
    for number, (f, tones, half, widest) in enumerate(cases):
        await env.write(EXC_CFG, widest << 16 | half)
        all_tones = tones if len(tones) == 8 else tones + [(0, 0)] * 4
        dut.tb_tone_valid.value = sum(v << n for n, (v, _) in enumerate(all_tones))
        dut.tb_tone_freq.value = sum(q << (32 * n) for n, (_, q) in enumerate(all_tones))
        dut.ctl_job_desc.value = descriptor(f)
        await FallingEdge(dut.clk_core)
        dut.ctl_job_start.value = 1
        await FallingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        for _ in range(80):
            await FallingEdge(dut.clk_core)
        own = all_tones[4 * f["stream"]:4 * f["stream"] + 4]
        words, ranges = icm_ref.excision_words(f, own, half, widest)
        for t in range(4):
            dut.ctl_rpt_idx.value = 24 + t
            await Timer(1, unit="ps")
            got = int(dut.fft_rpt_word.value)
            assert got == words[t], (f"case {number} word {24 + t}: {got:#018x}, expected {words[t]:#018x}, "
                                     f"job {f}, tones {own}, HALF {half:#x}, MAX {widest}")
        if number == 0:
            assert words[0] & 0xFFFFFFFF == 1 << 31 | 154 << 16 | 152, f"review case range {words[0]:#x}"
        n_points = 1 << f["log2n"]
        probes = [rng.randrange(n_points) for _ in range(12)]
        probes += [first % n_points for applied, first, _ in ranges if applied]
        probes += [(first + width) % n_points for applied, first, width in ranges if applied]
        probes += [(first - 1) % n_points for applied, first, _ in ranges if applied]
        for k in probes:
            dut.exc_bin.value = k
            await Timer(1, unit="ps")
            assert int(dut.exc_bin_zero.value) == icm_ref.zeroed(ranges, k, n_points), f"case {number} bin {k}"
    dut.ctl_rpt_idx.value = 23
    await Timer(1, unit="ps")
    assert int(dut.fft_rpt_word.value) == 0


@cocotb.test()
@watchdog(400_000)
async def ctrl_write_meets_table_update(dut):
    """A CTRL write that meets the table update lets it finish: the sweep counts and the table holds the tone."""
    rng = random.Random(41 + cocotb.RANDOM_SEED)
    thresh = 1 << 20
    env = await sweep_env(dut, thresh)
    xi, xq = tone_signal(rng, SWEEP_LEN + 20000, [(30, (-40 + 0.2) / 1024)], 20)
    firsts = []
    cocotb.start_soon(tap_driver(env, "a", xi, xq, 2, firsts))
    await env.write(CTRL, ctrl_word(1, 0))
    await env.wait_state(4, 300_000, "the sweep never reached its table update")
    # the request is taken at the next rising edge, inside the update
    dut.ctl_rb_req.value = 1
    dut.ctl_rb_write.value = 1
    dut.ctl_rb_addr.value = CTRL
    dut.ctl_rb_wdata.value = ctrl_word(0, 0)
    await FallingEdge(dut.clk_core)
    dut.ctl_rb_req.value = 0
    dut.ctl_rb_write.value = 0
    assert int(dut.u_icm.state_q.value) == 4, "the CTRL write did not meet the table update"
    for _ in range(20):
        await FallingEdge(dut.clk_core)
    s, count, top = icm_ref.sweep(xi[firsts[0]:], xq[firsts[0]:], K, thresh)
    table = icm_ref.ToneTable()
    table.update(top, 1, 2)
    assert await env.read(SWEEP_COUNT) == 1, "the sweep did not count"
    await env.check_table(0, table)
    assert (await env.read(SWEEP_INFO)) >> 20 & 1 == 0, "a sweep runs although ENABLE was cleared"
    assert (await env.read(STATUS)) & SWEEP


@cocotb.test()
@watchdog(1_600_000)
async def gap_clears_and_restarts(dut):
    """A flush gap on the swept stream empties its table and restarts the sweep at the gap-flagged sample;
    a flush gap on the other stream leaves the sweep alone; one in the spectrum phase discards the sweep."""
    rng = random.Random(61 + cocotb.RANDOM_SEED)
    thresh = 1 << 20
    env = await sweep_env(dut, thresh, [(TONE_CFG, 0x0201), (NOTCH_CFG, 0xC6 | 1 << 16)])
    gap_b = SWEEP_LEN + 25000
    gap_a = SWEEP_LEN + 35000
    total = gap_a + 2 * SWEEP_LEN + 30000
    xi, xq = tone_signal(rng, total, [(30, (75 + 0.3) / 1024)], 20)
    firsts = []
    cocotb.start_soon(tap_driver(env, "a", xi, xq, 2, firsts, gaps={gap_b: {"b": True}, gap_a: {"a": True}}))
    await env.write(CTRL, ctrl_word(1, 0))

    # first sweep fills the table
    table, seeded, _ = await env.first_sweep(xi, xq, firsts, thresh)
    assert int(dut.icm_notch_engage.value) & 0xF == sum(1 << t for t in seeded)
    await env.write(STATUS, 0x7F)

    # the second sweep is collecting when the gap on B and then the gap on A arrive
    await env.wait_sent(gap_a + 4)
    assert firsts[1] < gap_b, f"second sweep started at sample {firsts[1]}, after the gap on B"
    await env.check_table(0, icm_ref.ToneTable())
    status = await env.read(STATUS)
    assert status & LOST_A and not status & (LOST_B | SWEEP), f"STATUS {status:#x} after the gap"
    assert int(dut.icm_notch_engage.value) == 0, "notches still engaged after the gap"
    assert await env.read(SWEEP_COUNT) == 1

    # the restarted sweep takes exactly the samples from the gap-flagged one on
    await env.wait_sweeps(2)
    s, count, top = icm_ref.sweep(xi[gap_a:], xq[gap_a:], K, thresh)
    table = icm_ref.ToneTable()
    table.update(top, 1, 2)
    dut._log.info("sweep restarted at sample %d: shift %d, %d peaks %s", gap_a, s, count, top)
    await env.check_sweep_info(s, count)
    await env.check_table(0, table)
    assert await env.read(SWEEP_COUNT) == 2
    assert (await env.read(STATUS)) & NEW_A

    # a gap while the third sweep is in its spectrum phase discards it
    await env.wait_state(3, 400_000, "the third sweep never reached its spectrum phase")
    await env.write(STATUS, 0x7F)
    await env.send_gap(True)
    for _ in range(30_000):
        await FallingEdge(dut.clk_core)
    await env.check_table(0, icm_ref.ToneTable())
    status = await env.read(STATUS)
    assert status & LOST_A and not status & (SWEEP | NEW_A), f"STATUS {status:#x} after the discarded sweep"
    assert await env.read(SWEEP_COUNT) == 2, "the discarded sweep was counted"
    assert (await env.read(SWEEP_INFO)) >> 20 & 1, "no new sweep after the discarded one"
    await env.write(CTRL, 0)


@cocotb.test()
@watchdog(1_800_000)
async def plain_gap_keeps_table(dut):
    """A plain gap keeps the table and the engaged notches and restarts only a collecting sweep;
    a sweep with all its samples still updates the table; a flush gap then empties it."""
    rng = random.Random(71 + cocotb.RANDOM_SEED)
    thresh = 1 << 20
    env = await sweep_env(dut, thresh, [(TONE_CFG, 0x0201), (NOTCH_CFG, 0xC6 | 3 << 16)])
    gap_b = SWEEP_LEN + 25000
    gap_a = SWEEP_LEN + 35000
    total = gap_a + 2 * SWEEP_LEN + 60000
    xi, xq = tone_signal(rng, total, [(30, (75 + 0.3) / 1024), (20, -(310 + 0.2) / 1024)], 20)
    firsts = []
    cocotb.start_soon(tap_driver(env, "a", xi, xq, 2, firsts, gaps={gap_b: {"b": True}, gap_a: {"a": False}}))
    await env.write(CTRL, ctrl_word(1, 0))

    # first sweep fills the table
    table, seeded, _ = await env.first_sweep(xi, xq, firsts, thresh, min_seeded=2)
    engaged = sum(1 << t for t in seeded)
    assert int(dut.icm_notch_engage.value) == engaged
    await env.write(STATUS, 0x7F)
    env.seeds.clear()

    # a flush gap on B leaves stream A alone
    await env.wait_sent(gap_b + 4)
    await env.check_table(0, table)
    assert int(dut.icm_notch_engage.value) == engaged, "a gap on B changed the A notches"
    assert int(dut.u_icm.state_q.value) == 2 and int(dut.u_icm.pushed_q.value) > gap_b - firsts[1], \
        "a gap on B disturbed the A sweep"

    # a plain gap on A keeps the table, the notches and the status, and restarts the sweep
    await env.wait_sent(gap_a + 4)
    assert firsts[1] < gap_b, f"second sweep started at sample {firsts[1]}, after the gaps"
    assert int(dut.u_icm.pushed_q.value) < 16, "the sweep did not restart at the plain gap"
    await env.check_table(0, table)
    assert int(dut.icm_notch_engage.value) == engaged, "a plain gap disengaged notches"
    assert not env.seeds, f"seeds sent after a plain gap: {env.seeds}"
    assert await env.read(STATUS) == 0, "a plain gap set status"
    assert await env.read(SWEEP_COUNT) == 1

    # the restarted sweep takes the samples from the gap-flagged one on and updates the kept table
    await env.wait_sweeps(2)
    s, count, top = icm_ref.sweep(xi[gap_a:], xq[gap_a:], K, thresh)
    seeded, new, lost = table.update(top, 1, 2)
    dut._log.info("sweep restarted at sample %d: shift %d, %d peaks %s, seeded %s", gap_a, s, count, top, seeded)
    await env.check_sweep_info(s, count)
    await env.check_table(0, table)
    status = await env.read(STATUS)
    assert bool(status & NEW_A) == new and bool(status & LOST_A) == lost, f"STATUS {status:#x}, new {new}, lost {lost}"
    assert sum(mask for mask, _ in env.seeds) == sum(1 << t for t in seeded), f"seeds {env.seeds}, model {seeded}"
    await env.write(STATUS, 0x7F)

    # a plain gap while the third sweep is in its spectrum phase lets it finish
    await env.wait_state(3, 400_000, "the third sweep never reached its spectrum phase")
    third = firsts[2]
    await env.send_gap(False)
    await FallingEdge(dut.clk_core)
    assert int(dut.u_icm.state_q.value) == 3, "a plain gap ended the spectrum phase"
    await env.wait_sweeps(3)
    s, count, top = icm_ref.sweep(xi[third:], xq[third:], K, thresh)
    seeded, new, lost = table.update(top, 1, 2)
    dut._log.info("third sweep from sample %d: shift %d, %d peaks %s", third, s, count, top)
    await env.check_sweep_info(s, count)
    await env.check_table(0, table)
    assert await env.read(SWEEP_COUNT) == 3
    status = await env.read(STATUS)
    assert status & SWEEP and bool(status & LOST_A) == lost, f"STATUS {status:#x}"
    await env.write(STATUS, 0x7F)

    # a flush gap empties the table
    await env.send_gap(True)
    for _ in range(4):
        await FallingEdge(dut.clk_core)
    await env.check_table(0, icm_ref.ToneTable())
    assert int(dut.icm_notch_engage.value) == 0, "notches still engaged after a flush gap"
    status = await env.read(STATUS)
    assert status & LOST_A, f"STATUS {status:#x} after the flush gap"
    await env.write(CTRL, 0)


@cocotb.test()
@watchdog(900_000)
async def plain_gap_restarts_snapshot_sweep(dut):
    """A plain gap on the snapshot sweep's stream cancels and repeats the window request and keeps the table."""
    rng = random.Random(83 + cocotb.RANDOM_SEED)
    thresh = 1 << 22
    env = await sweep_env(dut, thresh, [(NOTCH_CFG, 0xC6 | 1 << 16)])
    fi, fq = tone_signal(rng, SWEEP_LEN, [(1.5, (140 + 0.3) / 1024)], 1.0)
    codes_i, codes_q, levels_i, levels_q = snapshot_codes(fi, fq)

    # a first snapshot sweep fills the A table
    cocotb.start_soon(snapshot_reader(env, codes_i, codes_q))
    await env.write(CTRL, ctrl_word(1, 2, snap_stream=0))
    table, seeded, top = await env.first_sweep(levels_i, levels_q, [0], thresh)
    engaged = sum(1 << t for t in seeded)
    assert int(dut.icm_notch_engage.value) == engaged
    await env.write(STATUS, 0x7F)
    env.seeds.clear()

    # a second sweep meets a plain gap on A while it reads its window
    env.delivered = 0
    reader = cocotb.start_soon(snapshot_reader(env, codes_i, codes_q))
    await env.write(CTRL, ctrl_word(1, 2, snap_stream=0))
    while env.delivered < 5000:
        await FallingEdge(dut.clk_core)
    dut.fe_a_tap_valid.value = 1
    dut.fe_a_tap_gap.value = 1
    await FallingEdge(dut.clk_core)
    dut.fe_a_tap_valid.value = 0
    dut.fe_a_tap_gap.value = 0
    await reader
    assert env.delivered < SWEEP_LEN, "the window was not cancelled at the gap"
    cocotb.start_soon(snapshot_reader(env, codes_i, codes_q))
    await env.check_table(0, table)
    assert int(dut.icm_notch_engage.value) == engaged, "a plain gap disengaged notches"
    status = await env.read(STATUS)
    assert status == 0, f"STATUS {status:#x} after a plain gap"
    assert (await env.read(CTRL)) & 1, "ENABLE cleared by the gap"

    # the repeated request reads the whole window and matches the kept entries
    await env.wait_sweeps(2)
    seeded, new, lost = table.update(top, 1, 2)
    await env.check_table(0, table)
    assert not seeded and not env.seeds, f"seeds after the repeated sweep: {env.seeds}"
    status = await env.read(STATUS)
    assert status & SWEEP and not status & (NEW_A | LOST_A), f"STATUS {status:#x}"
    assert (await env.read(CTRL)) & 1 == 0, "ENABLE still set after the snapshot sweep"

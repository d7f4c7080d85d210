"""Loop-assist unit bench: every NCO update, bit-sync decision, status and hand-off against the model."""
import math
import random
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from mgn_model import lpa as model
from mgn_watchdog import start_watchdog

MASK32 = 0xFFFFFFFF
DUMP_CYCLES = 128
CLOSE_CYCLES = 158
JUMP_CYCLES = 20
CHANNELS = 24
QUEUE_DEPTH = 32

# register offsets (doc/regs/lpa.rst)
IRQ_STATUS = 0x000
IRQ_ENABLE = 0x004
OVERRIDE = 0x008
PL_CFG = 0x00C
LOCK_CFG = 0x010
CN_CFG = 0x014
LOCK_EVT = 0x018
BITSYNC_EVT = 0x024
DROP_COUNT = 0x028
STALE_COUNT = 0x02C
GAP_COUNT = 0x030
DUMP_COUNT = 0x034
QUEUE = 0x038
CTRL = 0x03C
EPOCH_CTRL = 0x040
EPOCH_PERIOD = 0x044
EPOCH_START_LO = 0x048
EPOCH_START_HI = 0x04C
EPOCH_NEXT_LO = 0x050
EPOCH_NEXT_HI = 0x054
EPOCH_LAST_LO = 0x058
EPOCH_COUNT = 0x060
EPOCH_STATUS = 0x064
HO_CTRL = 0x080
HO_SEQ = 0x084
HO_MARGIN = 0x088
HO_RATIO = 0x08C
HO_STATUS = 0x090
HO_TICK_LO = 0x094
HO_TICK_HI = 0x098
HO_CHIP = 0x09C
HO_CODE_PHASE = 0x0A0
HO_CODE_FREQ = 0x0A4
HO_CARR_FREQ = 0x0A8
RPT_KEPT = 0x0AC
CARR_K = 0x100
CARR_F = 0x180
CODE_K = 0x200
CH_STATUS = 0x280
CH_LOCK = 0x300
SPM_CFG = 0x380
SPM_STATUS = 0x400

IRQ_BITSYNC = 3
IRQ_HO_DONE = 4
IRQ_HO_ERR = 5
IRQ_EPOCH = 6
IRQ_BROKEN = 7
IRQ_DROP = 8
IRQ_SIDE_PEAK = 9
MODE = 7
CH_CONFIG = 8

INPUTS = ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "fe_tick", "fe_evt_gap_a", "fe_evt_gap_b",
          "ctl_job_start", "ctl_job_desc", "ctl_job_seq", "ctl_rpt_tap_valid", "ctl_rpt_tap_idx",
          "ctl_rpt_tap_word", "trk_dump_valid", "trk_dump_ch", "trk_dump_gen", "trk_dump_tick", "trk_dump_ms",
          "trk_dump_flags", "trk_dump_epoch", "trk_dump_e_i", "trk_dump_e_q", "trk_dump_p_i", "trk_dump_p_q", "trk_dump_l_i",
          "trk_dump_l_q", "trk_dump_carr_freq", "trk_dump_code_freq", "trk_gen", "trk_ho_ack", "trk_ho_err",
          "trk_epoch_done", "trk_dump_boc", "trk_dump_ve_i", "trk_dump_ve_q", "trk_dump_vl_i", "trk_dump_vl_q")


class Env:
    """Drives mgn_lpa, keeps the generations that mgn_trk would hold and logs every output pulse."""

    def __init__(self, dut):
        self.dut = dut
        self.gens = [0] * CHANNELS
        self.updates = []
        self.bitsyncs = []
        self.bumps = []
        self.loads = []
        self.jumps = []
        self.jump_cycles = []
        self.jumping = [False] * CHANNELS
        self.cycle = 0
        self.pop_cycle = 0

    async def start(self, cycles=400000):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, 16, unit="ns").start())
        start_watchdog(dut.clk_core, cycles, "loop-assist test")
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.core_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_core)
        dut.core_rst_n.value = 1
        await RisingEdge(dut.clk_core)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.core_rst_n.value):
                continue
            if int(dut.head_pop.value):
                self.pop_cycle = self.cycle
            if int(dut.lpa_nco_valid.value):
                self.updates.append((int(dut.lpa_nco_ch.value), int(dut.lpa_nco_gen.value),
                                     int(dut.lpa_nco_carr_freq.value), int(dut.lpa_nco_code_freq.value)))
            if int(dut.lpa_bitsync_valid.value):
                self.bitsyncs.append((int(dut.lpa_bitsync_ch.value), int(dut.lpa_bitsync_ms.value)))
            if int(dut.lpa_jump_valid.value):
                self.jump_cycles.append(self.cycle - self.pop_cycle)
                request = (int(dut.lpa_jump_ch.value), int(dut.lpa_jump_gen.value), int(dut.lpa_jump_dir.value))
                self.jumps.append(request)
                # mgn_trk drops a request of a stale generation
                if request[1] == self.gens[request[0]]:
                    self.jumping[request[0]] = True
            if int(dut.lpa_gen_bump.value):
                ch = int(dut.lpa_gen_bump_ch.value)
                self.bumps.append(ch)
                self.gens[ch] = (self.gens[ch] + 1) % 16
                cocotb.start_soon(self.drive_gens_next())
            if int(dut.lpa_ho_valid.value):
                self.loads.append(dict(ch=int(dut.lpa_ho_ch.value), tick=int(dut.lpa_ho_tick.value),
                                       chip=int(dut.lpa_ho_chip.value),
                                       code_phase=int(dut.lpa_ho_code_phase.value),
                                       code_freq=int(dut.lpa_ho_code_freq.value),
                                       carr_freq=int(dut.lpa_ho_carr_freq.value),
                                       carr_phase=int(dut.lpa_ho_carr_phase.value)))

    async def drive_gens_next(self):
        await RisingEdge(self.dut.clk_core)
        self.drive_gens()

    def drive_gens(self):
        self.dut.trk_gen.value = sum(g << (4 * c) for c, g in enumerate(self.gens))

    async def access(self, addr, data=None):
        dut = self.dut
        dut.ctl_rb_req.value = 1
        dut.ctl_rb_addr.value = addr
        dut.ctl_rb_write.value = 0 if data is None else 1
        dut.ctl_rb_wdata.value = 0 if data is None else data & MASK32
        await RisingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 0
        await ReadOnly()
        assert int(dut.lpa_rb_ack.value) == 1, f"no answer at 0x{addr:03x}"
        value, err = int(dut.lpa_rb_rdata.value), int(dut.lpa_rb_err.value)
        await RisingEdge(dut.clk_core)
        return value, err

    async def write(self, addr, data):
        _, err = await self.access(addr, data)
        assert not err, f"write to 0x{addr:03x} refused"

    async def read(self, addr):
        value, err = await self.access(addr)
        assert not err, f"read of 0x{addr:03x} refused"
        return value

    async def dump(self, d):
        dut = self.dut
        dut.trk_dump_valid.value = 1
        dut.trk_dump_ch.value = d.ch
        dut.trk_dump_gen.value = d.gen
        dut.trk_dump_ms.value = d.ms
        dut.trk_dump_flags.value = d.flags
        dut.trk_dump_epoch.value = d.epoch
        for name in ("e_i", "e_q", "p_i", "p_q", "l_i", "l_q", "ve_i", "ve_q", "vl_i", "vl_q"):
            getattr(dut, "trk_dump_" + name).value = getattr(d, name, 0) & MASK32
        dut.trk_dump_boc.value = int(getattr(d, "boc", False))
        dut.trk_dump_carr_freq.value = d.carr_freq
        dut.trk_dump_code_freq.value = d.code_freq
        await RisingEdge(dut.clk_core)
        dut.trk_dump_valid.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_core)

    def follow_jump(self, d):
        """Sets the JUMP flag as mgn_trk would: the first dump of a channel sent after its jump began holds slewed samples."""
        if self.jumping[d.ch]:
            d.flags |= 0x10
            self.jumping[d.ch] = False
        return d


def clamp32(value):
    return max(-2**31, min(2**31 - 1, int(value)))


class Epochs:
    """Epoch numbers as mgn_trk gives them: 1 at the first dump of a channel, then + length modulo 20."""

    def __init__(self):
        self.next = [1] * CHANNELS

    def take(self, ch, ms):
        epoch = self.next[ch]
        self.next[ch] = (epoch + ms) % 20
        return epoch


def make_dump(rng, ch, gen, amplitude, sign, ms=1, flags=0, epoch=0):
    a = amplitude
    values = [rng.gauss(0.5 * a, a / 4), rng.gauss(0, a / 4), sign * a + rng.gauss(0, a / 5),
              rng.gauss(a / 3, a / 5), rng.gauss(0.4 * a, a / 4), rng.gauss(0, a / 4)]
    values = [clamp32(v) for v in values]
    if rng.random() < 0.02:
        values = [0] * 6
    names = ("e_i", "e_q", "p_i", "p_q", "l_i", "l_q")
    return SimpleNamespace(ch=ch, gen=gen, ms=ms, flags=flags, epoch=epoch, carr_freq=rng.getrandbits(32),
                           code_freq=rng.getrandbits(32), **dict(zip(names, values)))


async def program_coefficients(env, la, rng, channels):
    for ch in channels:
        k = model.Coefficients(ck1=rng.randrange(-30000, 30000), ck2=rng.randrange(-3000, 3000),
                               ckf=rng.randrange(-30000, 30000), cg=rng.randrange(12),
                               dk1=rng.randrange(-30000, 30000), dk2=rng.randrange(-3000, 3000),
                               dg=rng.randrange(12))
        la.coefficients[ch] = k
        carr_k, carr_f, code_k = k.words()
        await env.write(CARR_K + 4 * ch, carr_k)
        await env.write(CARR_F + 4 * ch, carr_f)
        await env.write(CODE_K + 4 * ch, code_k)


def expected_updates(outcomes):
    updates, bitsyncs = [], []
    for dump, out in outcomes:
        if out.update is not None:
            updates.append((dump.ch, dump.gen) + tuple(out.update))
        if out.bitsync is not None:
            bitsyncs.append((dump.ch, out.bitsync))
    return updates, bitsyncs


async def check_status(env, la, channels):
    for ch in channels:
        st = la.state[ch]
        status = await env.read(CH_STATUS + 4 * ch)
        assert status & 1 == int(st.plock), f"channel {ch} phase lock {status & 1} against {st.plock}"
        assert status >> 1 & 1 == int(st.clock), f"channel {ch} C/N0 lock"
        assert status >> 16 == st.cn0, f"channel {ch} CN0 {status >> 16} against {st.cn0}"
        lock = await env.read(CH_LOCK + 4 * ch)
        assert lock == st.lock_avg, f"channel {ch} lock average {lock} against {st.lock_avg}"


@cocotb.test()
async def random_dumps(dut):
    """Random dumps on six channels, with stale, gap and long dumps and one channel under override."""
    env = Env(dut)
    await env.start()
    rng = random.Random(5)
    la = model.LoopAssist()
    epochs = Epochs()
    channels = range(6)
    await program_coefficients(env, la, rng, channels)
    await env.write(LOCK_CFG, 0x00030202)
    la.settings.cn_log2w, la.settings.bs_min, la.settings.pl_shift = 2, 3, 2
    await env.write(OVERRIDE, 1 << 4)
    la.override = 1 << 4
    await env.idle(40)
    amplitude = [rng.choice([50, 3000, 200000, 5e7]) for _ in channels]
    outcomes = []
    for n in range(500):
        ch = rng.choice(channels)
        sign = -1 if (n // (7 + ch)) % 2 else 1
        ms = 1 if rng.random() < 0.9 else rng.choice([2, 5, 20])
        flags = 1 if rng.random() < 0.03 else 0
        gen = env.gens[ch] if rng.random() < 0.97 else (env.gens[ch] + 1) % 16
        d = make_dump(rng, ch, gen, amplitude[ch], sign, ms, flags, epochs.take(ch, ms))
        outcomes.append((d, la.handle(d, env.gens[ch])))
        await env.dump(d)
        await env.idle(rng.choice([1, 5, 300, 400]))
    await env.idle(2000)
    updates, bitsyncs = expected_updates(outcomes)
    assert len(env.updates) == len(updates), f"{len(env.updates)} NCO updates against {len(updates)}"
    for index, (got, want) in enumerate(zip(env.updates, updates)):
        assert got == want, f"update {index}: {got} against {want}"
    assert env.bitsyncs == bitsyncs
    assert not any(u[0] == 4 for u in env.updates), "NCO update under override"
    await check_status(env, la, channels)
    assert await env.read(STALE_COUNT) == la.counts["stale"]
    assert await env.read(GAP_COUNT) == la.counts["gap"]
    assert await env.read(DUMP_COUNT) == la.counts["dumps"]
    dut._log.info("%d dumps, %d updates, %d stale, %d gaps", len(outcomes), len(updates),
                  la.counts["stale"], la.counts["gap"])


@cocotb.test()
async def bit_sync(dut):
    """Data bits every 20 ms on one channel, random signs on another: one decision at the bit edge."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(9)
    la = model.LoopAssist()
    epochs = Epochs()
    await env.write(LOCK_CFG, 0x00050503)
    la.settings.bs_min = 5
    await env.write(IRQ_ENABLE, 1 << IRQ_BITSYNC)
    outcomes = []
    bit = 1
    for n in range(400):
        if (n + 7) % 20 == 0 and rng.random() < 0.7:
            bit = -bit
        for ch, sign in ((10, bit), (11, rng.choice((-1, 1)))):
            d = make_dump(rng, ch, 0, 5000, sign, epoch=epochs.take(ch, 1))
            d.p_i = sign * 5000 + rng.randrange(-300, 300)
            outcomes.append((d, la.handle(d, 0)))
            await env.dump(d)
            await env.idle(200)
    await env.idle(500)
    _, bitsyncs = expected_updates(outcomes)
    assert bitsyncs == [(10, 14)], f"reference decisions {bitsyncs}"
    assert env.bitsyncs == bitsyncs
    status = await env.read(CH_STATUS + 4 * 10)
    assert status >> 2 & 1 and (status >> 4) & 0x1F == bitsyncs[0][1]
    assert await env.read(BITSYNC_EVT) == 1 << 10
    assert await env.read(IRQ_STATUS) >> IRQ_BITSYNC & 1
    assert int(dut.lpa_irq.value) == 1
    await env.write(IRQ_STATUS, 1 << IRQ_BITSYNC)
    await env.idle(2)
    assert int(dut.lpa_irq.value) == 0


@cocotb.test()
async def override_release(dut):
    """Override for 200 dumps, then release: no update under override, no step on release."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(3)
    la = model.LoopAssist()
    epochs = Epochs()
    ch = 7
    await program_coefficients(env, la, rng, [ch])
    outcomes = []

    async def run(count):
        for _ in range(count):
            d = make_dump(rng, ch, env.gens[ch], 20000, 1, epoch=epochs.take(ch, 1))
            outcomes.append((d, la.handle(d, env.gens[ch])))
            await env.dump(d)
            await env.idle(250)

    await run(20)
    await env.write(OVERRIDE, 1 << ch)
    la.override = 1 << ch
    await env.idle(10)
    assert env.bumps == [ch]
    await run(200)
    await env.write(OVERRIDE, 0)
    la.override = 0
    await env.idle(10)
    assert env.bumps == [ch, ch]
    first = len(env.updates)
    await run(20)
    await env.idle(500)
    updates, _ = expected_updates(outcomes)
    assert env.updates == updates
    assert all(u[1] == env.gens[ch] for u in env.updates[first:])
    assert len(env.updates) == 40, f"{len(env.updates)} updates"


@cocotb.test()
async def override_keeps_bit_sync(dut):
    """An OVERRIDE set and release before the decision, with a stale dump in flight each time:
    the histogram carries over and the dumps keep their epoch numbers, so the decision lands on the
    true edge."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(21)
    la = model.LoopAssist()
    epochs = Epochs()
    await env.write(LOCK_CFG, 0x00050503)
    la.settings.bs_min = 5
    ch = 12
    outcomes = []
    bit = 1
    n = 0

    async def run(count, gen=None):
        nonlocal bit, n
        for _ in range(count):
            if (n + 3) % 20 == 0 and rng.random() < 0.7:
                bit = -bit
            n += 1
            d = make_dump(rng, ch, env.gens[ch] if gen is None else gen, 5000, bit, epoch=epochs.take(ch, 1))
            d.p_i = bit * 5000 + rng.randrange(-300, 300)
            outcomes.append((d, la.handle(d, env.gens[ch])))
            await env.dump(d)
            await env.idle(200)

    async def toggle(value):
        old = env.gens[ch]
        await env.write(OVERRIDE, value)
        la.override = value
        await env.idle(4)
        la.bump(ch, old)
        await run(1, gen=old)

    await run(50)
    await toggle(1 << ch)
    await run(30)
    await toggle(0)
    await run(300)
    await env.idle(500)
    updates, bitsyncs = expected_updates(outcomes)
    assert env.updates == updates
    assert len(bitsyncs) == 1 and bitsyncs[0][1] == 18, f"reference decisions {bitsyncs}"
    assert env.bitsyncs == bitsyncs


@cocotb.test()
async def queue_full(dut):
    """40 dumps in 40 cycles: the queue fills, the rest are dropped and counted, the kept ones handled in order."""
    env = Env(dut)
    await env.start()
    rng = random.Random(11)
    await env.write(IRQ_ENABLE, 1 << IRQ_DROP)
    la = model.LoopAssist()
    epochs = Epochs()
    dumps = [make_dump(rng, n % CHANNELS, 0, 4000, 1, epoch=epochs.take(n % CHANNELS, 1)) for n in range(40)]
    for d in dumps:
        await env.dump(d)
    level = await env.read(QUEUE)
    assert await env.read(DROP_COUNT) >= 7
    await env.idle(40 * 400)
    drops = await env.read(DROP_COUNT)
    handled = await env.read(DUMP_COUNT)
    assert drops + handled == 40 and handled >= QUEUE_DEPTH, f"{drops} dropped, {handled} handled"
    assert (await env.read(QUEUE)) >> 8 & 0x3F == QUEUE_DEPTH
    assert await env.read(IRQ_STATUS) >> IRQ_DROP & 1
    kept = dumps[:handled]
    outcomes = [(d, la.handle(d, 0)) for d in kept]
    updates, _ = expected_updates(outcomes)
    assert env.updates == updates
    dut._log.info("queue level after the burst %d, %d dropped", level & 0x3F, drops)


@cocotb.test()
async def lost_dumps_keep_bit_sync(dut):
    """HOLD fills the queue and eight dumps are lost; the dump after the loss has no FLL history, and
    bit sync still decides on the true edge because every dump carries its own epoch number."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(23)
    la = model.LoopAssist()
    queue = model.DumpQueue()
    epochs = Epochs()
    await env.write(LOCK_CFG, 0x00050503)
    la.settings.bs_min = 5
    await program_coefficients(env, la, rng, [3, 4])
    await env.write(IRQ_ENABLE, 1 << IRQ_DROP)
    outcomes = []
    bit = 1

    def next_dump(ch):
        nonlocal bit
        epoch = epochs.take(ch, 1)
        sign = 1
        if ch == 3:
            if epoch == 7 and rng.random() < 0.8:
                bit = -bit
            sign = bit
        d = make_dump(rng, ch, 0, 6000, sign, epoch=epoch)
        d.p_i = sign * 6000 + rng.randrange(-400, 400)
        return d

    async def steady(count):
        for n in range(count):
            d = next_dump(3 if n % 3 else 4)
            assert queue.push(d)
            outcomes.append((d, la.handle(queue.take(), 0)))
            await env.dump(d)
            await env.idle(200)

    await steady(90)
    await env.idle(400)
    handled = await env.read(DUMP_COUNT)
    await env.write(CTRL, 1)
    assert await env.read(CTRL) == 1
    held = []
    for n in range(40):
        d = next_dump(3 if n % 2 else 4)
        if queue.push(d):
            held.append(d)
        await env.dump(d)
        await env.idle(2)
    assert queue.dropped == 8 and queue.lost[3] and queue.lost[4]
    level = await env.read(QUEUE)
    assert level & 0x3F == QUEUE_DEPTH and level >> 8 & 0x3F == QUEUE_DEPTH, f"QUEUE {level:#x} under HOLD"
    assert await env.read(DUMP_COUNT) == handled, "the engine took a dump while HOLD was set"
    assert await env.read(DROP_COUNT) == 8
    assert await env.read(IRQ_STATUS) >> IRQ_DROP & 1
    await env.write(CTRL, 0)
    outcomes += [(d, la.handle(queue.take(), 0)) for d in held]
    await env.idle(QUEUE_DEPTH * 300)
    assert await env.read(QUEUE) & 0x3F == 0
    assert not any(d.lost for d in held), "a dump queued before the loss was marked"
    await steady(420)
    await env.idle(500)
    marked = [d for d, _ in outcomes if getattr(d, "lost", False)]
    assert [d.ch for d in marked] == [4, 3], f"lost marks on {[d.ch for d in marked]}"
    updates, bitsyncs = expected_updates(outcomes)
    assert bitsyncs == [(3, 7)], f"reference decisions {bitsyncs}"
    assert len(env.updates) == len(updates), f"{len(env.updates)} NCO updates against {len(updates)}"
    for index, (got, want) in enumerate(zip(env.updates, updates)):
        assert got == want, f"update {index}: {got} against {want}"
    assert env.bitsyncs == bitsyncs
    assert await env.read(DUMP_COUNT) == len(outcomes)
    assert await env.read(DROP_COUNT) == 8


async def engine_busy(env):
    """Cycles from a dump's arrival at an empty queue until the engine is idle again."""
    engine = env.dut.u_engine
    cycles, started = 1, False
    while True:
        await ReadOnly()
        state = int(engine.eng_state_q.value)
        if started and state == 0:
            await RisingEdge(env.dut.clk_core)
            return cycles
        started |= state != 0
        await RisingEdge(env.dut.clk_core)
        cycles += 1
        assert cycles < 1000, "engine still busy after 1,000 cycles"


def reference_shift(values):
    """Smallest s in 0 to 17 that brings every value into the 15-bit range."""
    for shift in range(18):
        if all(-16384 <= v >> shift <= 16383 for v in values):
            return shift
    return 17


def reference_window(prompts):
    """S1, S2 and S3 of one window of (p_i, p_q), with the first dump's shift."""
    shift = reference_shift(prompts[0])
    s1 = s2 = s3 = 0
    for p_i, p_q in prompts:
        i_w = min(max(p_i >> shift, -16384), 16383)
        q_w = min(max(p_q >> shift, -16384), 16383)
        s1 += abs(i_w)
        s2 += i_w * i_w + q_w * q_w
        s3 += q_w if i_w >= 0 else -q_w
    return s1, s2, s3


def reference_cn0(num, den, ms):
    """C/N0 in dB-Hz as unsigned Q8.8, written from the definition in the loop-assist document."""
    if den <= 0:
        return 65535
    if num == 0:
        return 0

    def log2_q12(x):
        e = x.bit_length() - 1
        m = x * 64 // 2**e - 64
        fraction = math.floor(4096 * math.log2((128 * m + 8192 + 64) / 8192) + 0.5)
        return 4096 * e + fraction

    length = ms if 1 <= ms <= 20 else 20
    term = math.floor(2560 * math.log10(1000 / length) + 0.5)
    r = math.floor((log2_q12(num) - log2_q12(den)) * 12330 / 65536 + 0.5)
    return min(max(r + term, 0), 65535)


@cocotb.test()
async def cn0_in_db_hz(dut):
    """Closed C/N0 windows against the definition: den <= 0, num = 0, the clamp at 0, short logarithms,
    1 and 20 ms dumps, MS fields outside 1 to 20, a 256-dump window near full scale and random windows."""
    env = Env(dut)
    await env.start(600000)
    rng = random.Random(29)
    cases = []

    def noisy(count, amplitude, sigma, ms):
        prompts = [(round(rng.choice((-1, 1)) * amplitude + rng.gauss(0, sigma)), round(rng.gauss(0, sigma)))
                   for _ in range(count)]
        return prompts, ms

    cases.append(([(1000, 0)] * 4, 1))
    cases.append(([(0, 100), (0, -50), (0, 30), (0, 7)], 1))
    cases.append(([(1, 10000), (1, -10000), (1, 10000), (1, -10000)], 1))
    cases.append(([(5, 0), (5, 0), (5, 0), (6, 0)], 5))
    cases.append(([(3, 1), (-2, 0), (1, 0), (2, -1)], 2))
    cases.append(noisy(4, 3000, 300, 1))
    cases.append(noisy(4, 3000, 300, 20))
    cases.append(noisy(4, 200, 150, 1))
    cases.append(noisy(4, 200, 150, 0))
    cases.append(noisy(4, 200, 150, 25))
    cases.append(noisy(4, 4e8, 3e6, 20))
    for _ in range(10):
        cases.append(noisy(4, rng.choice([10, 300, 5000, 16000, 2e6]), rng.choice([1, 50, 2000, 1e5]),
                           rng.randrange(1, 21)))

    busy = []

    async def run_window(ch, prompts, ms):
        for index, (p_i, p_q) in enumerate(prompts):
            d = make_dump(rng, ch, 0, 1000, 1, ms=ms)
            d.p_i, d.p_q = clamp32(p_i), clamp32(p_q)
            await env.dump(d)
            busy.append((await engine_busy(env), index == len(prompts) - 1))
            await env.idle(50)
        s1, s2, s3 = reference_window([(clamp32(i), clamp32(q)) for i, q in prompts])
        window = len(prompts)
        num, den = s1 * s1, s2 * window - s1 * s1 - s3 * s3
        want = reference_cn0(num, den, ms)
        status = await env.read(CH_STATUS + 4 * ch)
        assert status >> 16 == want, (f"channel {ch}, {ms} ms, num {num}, den {den}: CN0 {status >> 16} "
                                      f"against {want}")
        assert status >> 1 & 1 == int(want >= 0x2100), f"channel {ch}: CLOCK for CN0 {want}"
        return num, den, want

    await env.write(LOCK_CFG, 0x00080203)
    seen = []
    for ch, (prompts, ms) in enumerate(cases[:CHANNELS - 1]):
        seen.append(await run_window(ch, prompts, ms))
    assert any(den <= 0 for num, den, _ in seen) and any(num == 0 < den for num, den, _ in seen)
    assert any(want == 0 and num > 0 < den for num, den, want in seen), "no window clamped at 0"
    assert any(0 < num < 64 or 0 < den < 64 for num, den, _ in seen), "no logarithm with e < 6"

    # full-scale window: S1 near 2^22, so num near 2^44
    await env.write(LOCK_CFG, 0x00080803)
    num, den, want = await run_window(CHANNELS - 1, noisy(256, 16000, 60, 1)[0], 1)
    assert num >= 2**43 and 0 < want < 65535, f"num {num}, CN0 {want}"
    dut._log.info("%d windows, CN0 from %d to %d, engine busy for %s cycles per dump", len(seen) + 1,
                  min(w for _, _, w in seen), want, sorted(set(busy)))

    # the engine's time per dump does not depend on the data
    assert all(cycles == CLOSE_CYCLES for cycles, closes in busy if closes), "window close not in 158 cycles"
    assert all(cycles <= DUMP_CYCLES for cycles, closes in busy if not closes), "dump not done in 128 cycles"


async def send_job_and_report(env, rng, seq):
    dut = env.dut
    desc = [0] * 32
    rate = rng.choice([0, 1, 2])
    desc[0] = rate << 3
    start = rng.getrandbits(40)
    desc[5], desc[6] = start & MASK32, start >> 32
    desc[9] = rng.getrandbits(29)
    desc[10] = rng.getrandbits(32)
    desc[11] = rng.getrandbits(32)
    desc[17] = rng.choice([1022, 126, 10229, 2**20 - 1])
    desc[24] = rng.getrandbits(29)
    dut.ctl_job_desc.value = sum(w << (32 * i) for i, w in enumerate(desc))
    dut.ctl_job_seq.value = seq
    dut.ctl_job_start.value = 1
    await RisingEdge(dut.clk_core)
    dut.ctl_job_start.value = 0
    ref_tick = start + rng.randrange(10**7)
    words = [0] * 32
    words[0] = seq
    words[1] = ref_tick
    points = [rng.randrange(8192) for _ in range(8)]
    carriers = [rng.getrandbits(32) for _ in range(8)]
    valid = [1] * 7 + [0]
    for i in range(8):
        words[8 + i] = (valid[i] << 63) | (points[i] << 32)
        words[16 + i] = carriers[i]
    for _ in range(rng.randrange(3)):
        await RisingEdge(dut.clk_core)
    for i in range(32):
        dut.ctl_rpt_tap_valid.value = 1
        dut.ctl_rpt_tap_idx.value = i
        dut.ctl_rpt_tap_word.value = words[i]
        await RisingEdge(dut.clk_core)
    dut.ctl_rpt_tap_valid.value = 0
    job = model.JobFields(start_tick=start, rate=rate, carr_freq=desc[10], carr_rate=desc[11],
                          point_rate=desc[9], chip_rate=desc[24], gen_len=desc[17])
    return job, ref_tick, points, carriers


async def command(env, seq, ch, peak):
    await env.write(HO_SEQ, seq)
    await env.write(HO_CTRL, (1 << 31) | (peak << 8) | ch)


async def wait_load(env, count, limit=2000):
    for _ in range(limit):
        if len(env.loads) >= count:
            return env.loads[count - 1]
        await RisingEdge(env.dut.clk_core)
    raise AssertionError("no hand-off load")


async def answer(env, err):
    dut = env.dut
    dut.trk_ho_ack.value = 1
    dut.trk_ho_err.value = err
    await RisingEdge(dut.clk_core)
    dut.trk_ho_ack.value = 0
    await env.idle(4)


@cocotb.test()
async def handoff(dut):
    """Start words for random reports and peaks, the tick from the command, and every result code."""
    env = Env(dut)
    await env.start()
    rng = random.Random(7)
    await env.write(IRQ_ENABLE, (1 << IRQ_HO_DONE) | (1 << IRQ_HO_ERR))
    loads = 0
    for trial in range(8):
        seq = 100 + trial
        job, ref_tick, points, carriers = await send_job_and_report(env, rng, seq)
        now = ref_tick + rng.randrange(10**6)
        dut.fe_tick.value = now
        margin = rng.choice([1000, 1000, 20000])
        ratio = rng.choice([2788940, 3579139, 37347542])
        await env.write(HO_MARGIN, margin)
        await env.write(HO_RATIO, ratio)
        peak = rng.randrange(7)
        ch = rng.randrange(CHANNELS)
        await command(env, seq, ch, peak)
        loads += 1
        load = await wait_load(env, loads)
        want = model.handoff(job, ref_tick, points[peak], carriers[peak], model.start_tick(now, margin), ratio)
        assert want.result == model.TAKEN
        got = dict(load)
        assert got.pop("ch") == ch
        assert got == dict(tick=want.tick, chip=want.chip, code_phase=want.code_phase, code_freq=want.code_freq,
                           carr_freq=want.carr_freq, carr_phase=0), f"trial {trial}: {got} against {want}"
        assert await env.read(HO_TICK_LO) == want.tick & MASK32
        assert await env.read(HO_TICK_HI) == want.tick >> 32
        assert await env.read(HO_CHIP) == want.chip
        assert await env.read(HO_CODE_PHASE) == want.code_phase
        assert await env.read(HO_CODE_FREQ) == want.code_freq
        assert await env.read(HO_CARR_FREQ) == want.carr_freq
        assert (await env.read(HO_STATUS)) & 1 == 1
        bumps = len(env.bumps)
        err = [3, 1, 2, 0, 4, 3, 2, 0][trial]
        await env.write(IRQ_STATUS, (1 << IRQ_HO_DONE) | (1 << IRQ_HO_ERR))
        await answer(env, err)
        status = await env.read(HO_STATUS)
        assert status & 1 == 0
        assert status >> 4 & 0xF == [model.TAKEN, model.BUSY_CH, model.LATE, MODE, CH_CONFIG][err]
        irq = await env.read(IRQ_STATUS)
        assert irq >> (IRQ_HO_DONE if err == 0 else IRQ_HO_ERR) & 1
        assert not irq >> (IRQ_HO_ERR if err == 0 else IRQ_HO_DONE) & 1
        assert status >> 8 & 0x1F == ch
        assert len(env.bumps) == bumps, "a hand-off sends no generation bump of its own"
        assert want.tick - now <= margin + 9
    # unknown report and invalid peak
    await command(env, 9999, 3, 0)
    await env.idle(10)
    assert (await env.read(HO_STATUS)) >> 4 & 7 == model.NO_REPORT
    await command(env, 107, 3, 7)
    await env.idle(10)
    assert (await env.read(HO_STATUS)) >> 4 & 7 == model.NO_PEAK
    assert await env.read(IRQ_STATUS) >> IRQ_HO_ERR & 1
    assert await env.read(IRQ_STATUS) >> IRQ_HO_DONE & 1
    assert (await env.read(RPT_KEPT)) & 0xFF == 0xFF
    assert len(env.loads) == loads


HANDOFF_CYCLES = 492


async def send_window_report(env, rng, seq, fields, indices):
    """A job with the given CTRL and WINDOW fields and its report, whose eight valid peaks carry the indices."""
    dut = env.dut
    desc = [0] * 32
    desc[0] = ((fields["rate"] << 3) | (fields["segment"] << 10) | (fields["log2n"] << 12)
               | (fields["segments"] << 16))
    desc[4] = fields["win_start"] | (fields["win_len"] << 16)
    start = rng.getrandbits(40)
    desc[5], desc[6] = start & MASK32, start >> 32
    desc[9] = rng.getrandbits(29)
    desc[10] = rng.getrandbits(32)
    desc[11] = rng.getrandbits(32)
    desc[17] = fields["gen_len"]
    desc[24] = fields["chip_rate"]
    dut.ctl_job_desc.value = sum(w << (32 * i) for i, w in enumerate(desc))
    dut.ctl_job_seq.value = seq
    dut.ctl_job_start.value = 1
    await RisingEdge(dut.clk_core)
    dut.ctl_job_start.value = 0
    ref_tick = start + rng.randrange(10**7)
    carriers = [rng.getrandbits(32) for _ in indices]
    words = [0] * 32
    words[0] = seq
    words[1] = ref_tick
    for i, (index, carrier) in enumerate(zip(indices, carriers)):
        words[8 + i] = (1 << 63) | (index << 32)
        words[16 + i] = carrier
    for i in range(32):
        dut.ctl_rpt_tap_valid.value = 1
        dut.ctl_rpt_tap_idx.value = i
        dut.ctl_rpt_tap_word.value = words[i]
        await RisingEdge(dut.clk_core)
    dut.ctl_rpt_tap_valid.value = 0
    job = model.JobFields(start_tick=start, rate=fields["rate"], carr_freq=desc[10], carr_rate=desc[11],
                          point_rate=desc[9], chip_rate=desc[24], gen_len=desc[17], segment=fields["segment"],
                          segments=fields["segments"], log2n=fields["log2n"], win_start=fields["win_start"])
    return job, ref_tick, carriers


@cocotb.test()
async def handoff_segmented(dut):
    """Segmented reports hand off at (WIN_START + c) mod (S x H): E1 half-code windows from 0 and 8,192, windows
    that wrap past the period end, the widest period, and an ordinary job whose WINDOW and SEGMENTS are ignored."""
    env = Env(dut)
    await env.start()
    rng = random.Random(11)
    e1 = dict(rate=1, segment=1, segments=4, log2n=13, win_len=8192, gen_len=4091, chip_rate=2**26 - 2**14)
    cases = [
        ("E1 first half", dict(e1, win_start=0), [0, 1, 4095, 4096, 8191]),
        ("E1 second half", dict(e1, win_start=8192), [0, 1, 4095, 4096, 8191]),
        ("E1 last row and wrap", dict(e1, win_start=12288), [0, 4095, 4096, 4097, 8191]),
        ("255 rows of 256", dict(rate=2, segment=1, segments=255, log2n=9, win_start=65024, win_len=512,
                                 gen_len=10229, chip_rate=rng.getrandbits(32)), [0, 255, 256, 510, 511]),
        ("widest period", dict(rate=0, segment=1, segments=255, log2n=13, win_start=61440, win_len=8192,
                               gen_len=2**20 - 1, chip_rate=MASK32), [0, 4095, 8190, 8191, 1]),
        ("ordinary job", dict(rate=1, segment=0, segments=4, log2n=13, win_start=8192, win_len=8192,
                              gen_len=1022, chip_rate=rng.getrandbits(29)), [0, 1, 4096, 8190, 8191]),
    ]
    latencies = set()
    wrapped = 0
    loads = 0
    for number, (name, fields, chosen) in enumerate(cases):
        seq = 200 + number
        indices = chosen + [rng.randrange(fields["win_len"]) for _ in range(8 - len(chosen))]
        job, ref_tick, carriers = await send_window_report(env, rng, seq, fields, indices)
        period = fields["segments"] * 2 ** (fields["log2n"] - 1)
        for peak, index in enumerate(indices):
            now = ref_tick + rng.randrange(10**6)
            dut.fe_tick.value = now
            margin = 1000
            ratio = rng.choice([2788940, 3579139, 37347542])
            await env.write(HO_MARGIN, margin)
            await env.write(HO_RATIO, ratio)
            ch = rng.randrange(CHANNELS)
            await command(env, seq, ch, peak)
            issued = env.cycle
            loads += 1
            load = await wait_load(env, loads)
            latencies.add(env.cycle - issued)
            t_start = model.start_tick(now, margin)
            want = model.handoff(job, ref_tick, index, carriers[peak], t_start, ratio)
            # the same start from an ordinary job at the code point the interface document gives
            point = (fields["win_start"] + index) % period if fields["segment"] else index
            wrapped += fields["segment"] and fields["win_start"] + index >= period
            plain = model.handoff(model.JobFields(**dict(vars(job), segment=0)), ref_tick, point, carriers[peak],
                                  t_start, ratio)
            assert want == plain, f"{name}, peak {peak}: the model's code point is not {point}"
            got = dict(load)
            assert got.pop("ch") == ch
            assert got == dict(tick=want.tick, chip=want.chip, code_phase=want.code_phase, code_freq=want.code_freq,
                               carr_freq=want.carr_freq, carr_phase=0), \
                f"{name}, peak {peak}, index {index} (point {point}): {got} against {want}"
            assert await env.read(HO_CHIP) == want.chip
            assert await env.read(HO_CODE_PHASE) == want.code_phase
            await answer(env, 0)
            assert (await env.read(HO_STATUS)) >> 4 & 0xF == model.TAKEN
    assert wrapped >= 6, f"only {wrapped} peaks wrapped past the period end"
    assert latencies == {HANDOFF_CYCLES}, f"{sorted(latencies)} cycles from the command to the load"
    dut._log.info("%d hand-offs, %d wrapped past the period end", loads, wrapped)


@cocotb.test()
async def time_base(dut):
    """Epoch rounding and stepping, the count, the broken flag and register errors."""
    env = Env(dut)
    await env.start()
    rng = random.Random(13)
    start = rng.getrandbits(47)
    period = rng.randrange(1, 5000)
    await env.write(EPOCH_START_LO, start & MASK32)
    await env.write(EPOCH_START_HI, start >> 32)
    await env.write(EPOCH_PERIOD, period)
    await env.write(IRQ_ENABLE, (1 << IRQ_EPOCH) | (1 << IRQ_BROKEN))
    await env.write(EPOCH_CTRL, 1)
    await env.idle(60)
    ticks = model.epoch_ticks(start, period, 4)
    assert int(dut.lpa_epoch_arm.value) == 1
    for k in range(3):
        next_tick = (await env.read(EPOCH_NEXT_HI)) << 32 | await env.read(EPOCH_NEXT_LO)
        assert next_tick == ticks[k], f"epoch {k}: {next_tick} against {ticks[k]}"
        assert int(dut.lpa_epoch_tick.value) == ticks[k]
        dut.trk_epoch_done.value = 1
        await RisingEdge(dut.clk_core)
        dut.trk_epoch_done.value = 0
        await env.idle(2)
    assert await env.read(EPOCH_COUNT) == 3
    assert await env.read(EPOCH_LAST_LO) == ticks[2] & MASK32
    assert await env.read(EPOCH_STATUS) == 0b10
    dut.fe_evt_gap_a.value = 1
    await RisingEdge(dut.clk_core)
    dut.fe_evt_gap_a.value = 0
    await env.idle(2)
    assert await env.read(EPOCH_STATUS) == 0b11
    assert await env.read(IRQ_STATUS) >> IRQ_BROKEN & 1
    await env.write(EPOCH_STATUS, 1)
    assert await env.read(EPOCH_STATUS) == 0b10
    await env.write(EPOCH_CTRL, 0)
    await env.idle(2)
    assert int(dut.lpa_epoch_arm.value) == 0
    # holes and read-only registers
    for addr in (0x070, 0x0C0, 0x3E0, 0x460, 0x480, 0x160, 0xFFC):
        _, err = await env.access(addr)
        assert err, f"read of hole 0x{addr:03x} accepted"
    for addr in (DROP_COUNT, DUMP_COUNT, HO_STATUS, CH_STATUS, CH_LOCK + 4, SPM_STATUS + 4):
        _, err = await env.access(addr, 1)
        assert err, f"write to read-only 0x{addr:03x} accepted"
    assert await env.read(PL_CFG) == 0x10000800
    assert await env.read(CN_CFG) == 0x1E002100
    assert await env.read(HO_RATIO) == 2788940


@cocotb.test()
async def reset_in_traffic(dut):
    """Core reset with dumps queued and a hand-off running; the first access after reset is answered."""
    env = Env(dut)
    await env.start()
    rng = random.Random(17)
    for n in range(10):
        await env.dump(make_dump(rng, n, 0, 3000, 1))
    await env.idle(30)
    dut.core_rst_n.value = 0
    await env.idle(3)
    dut.core_rst_n.value = 1
    await RisingEdge(dut.clk_core)
    value, err = await env.access(QUEUE)
    assert not err and value == 0
    assert await env.read(DUMP_COUNT) == 0
    assert await env.read(PL_CFG) == 0x10000800
    for ch in range(10):
        assert (await env.read(CH_STATUS + 4 * ch)) >> 3 & 1 == 0
    la = model.LoopAssist()
    updates_before = len(env.updates)
    d = make_dump(rng, 2, 0, 3000, 1)
    out = la.handle(d, 0)
    await env.dump(d)
    await env.idle(400)
    assert env.updates[updates_before:] == [(2, 0) + tuple(out.update)]


def boc_dump(ch, gen, p, ve, vl, ms=1, flags=0, epoch=1, boc=True, rng=None):
    """A BOC dump with given prompt, very early and very late pairs and small early and late sums."""
    rng = rng or random.Random(ch)
    return SimpleNamespace(ch=ch, gen=gen, ms=ms, flags=flags, epoch=epoch, boc=boc,
                           p_i=p[0], p_q=p[1], ve_i=ve[0], ve_q=ve[1], vl_i=vl[0], vl_q=vl[1],
                           e_i=p[0] // 2, e_q=p[1] // 2, l_i=p[0] // 2, l_q=p[1] // 2,
                           carr_freq=rng.getrandbits(32), code_freq=rng.getrandbits(32))


def noisy_boc_dump(rng, ch, gen, amplitude, side, epoch):
    """Prompt of the given amplitude; side 0 puts the main peak on VE, 1 on VL, None on the prompt."""
    a = amplitude
    level = [0.5 * a, 0.5 * a, a]
    if side is not None:
        level = [a, 0.5 * a, 0.5 * a] if side == 0 else [0.5 * a, a, 0.5 * a]
    ve, vl, p = [(clamp32(rng.gauss(x, a / 6)), clamp32(rng.gauss(0, a / 6))) for x in level]
    return boc_dump(ch, gen, p, ve, vl, epoch=epoch, rng=rng)


async def configure_monitor(env, la, ch, on=True, window=1, margin=0):
    la.monitor.configure(ch, on, window, margin)
    await env.write(SPM_CFG + 4 * ch, la.monitor.cfg_word(ch))
    assert await env.read(SPM_CFG + 4 * ch) == la.monitor.cfg_word(ch)


# engine time per dump, with margin
ENGINE_CYCLES_PER_DUMP = 150


async def send_all(env, la, dumps, spacing=300):
    """Sends every dump and returns the model's outcomes. A burst queues its dumps, and the engine takes
    about 100 cycles a dump, so the wait at the end covers the whole burst."""
    outcomes = []
    for d in dumps:
        env.follow_jump(d)
        outcomes.append((d, la.handle(d, env.gens[d.ch])))
        await env.dump(d)
        await env.idle(spacing)
    await env.idle(400 + (ENGINE_CYCLES_PER_DUMP * len(dumps) if spacing < ENGINE_CYCLES_PER_DUMP else 0))
    return outcomes


def expected_side_peaks(outcomes):
    events = [(d.ch, out.side_peak) for d, out in outcomes if out.side_peak is not None]
    jumps = [out.side_peak.jump for _, out in outcomes if out.side_peak is not None and out.side_peak.jump]
    return events, jumps


async def check_monitor_status(env, la, channels):
    for ch in channels:
        got = await env.read(SPM_STATUS + 4 * ch)
        want = la.monitor.status[ch].word()
        assert got == want, f"SPM_STATUS{ch} 0x{got:03x} against 0x{want:03x}"


@cocotb.test()
async def side_peak_wins(dut):
    """Windows of eight noisy dumps where VE wins, where VL wins and where the prompt holds, on three channels.
    The dump after each jump carries the JUMP flag, so a channel that keeps winning closes a window every nine dumps."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(21)
    la = model.LoopAssist()
    epochs = Epochs()
    await env.write(IRQ_ENABLE, 1 << IRQ_SIDE_PEAK)
    for ch in (2, 3, 4):
        await configure_monitor(env, la, ch, window=8, margin=64)
    dumps = []
    for n in range(54):
        for ch, side in ((2, 0), (3, 1), (4, None)):
            amplitude = (3000, 250000, 40)[n % 3] if ch == 4 else 3000 + 100 * n
            dumps.append(noisy_boc_dump(rng, ch, 0, amplitude, side, epochs.take(ch, 1)))
    outcomes = await send_all(env, la, dumps)
    events, jumps = expected_side_peaks(outcomes)
    assert [j for j in jumps if j[0] == 2] == [(2, 0, 0)] * 6, f"reference VE jumps {jumps}"
    assert [j for j in jumps if j[0] == 3] == [(3, 0, 1)] * 6, f"reference VL jumps {jumps}"
    assert env.jumps == jumps, f"jumps {env.jumps} against {jumps}"
    await check_monitor_status(env, la, range(CHANNELS))
    assert await env.read(IRQ_STATUS) >> IRQ_SIDE_PEAK & 1
    assert int(dut.lpa_irq.value) == 1
    await env.write(IRQ_STATUS, 1 << IRQ_SIDE_PEAK)
    await env.idle(2)
    assert int(dut.lpa_irq.value) == 0
    dut._log.info("%d events, jumps %s", len(events), env.jumps)


@cocotb.test()
async def side_peak_under_override(dut):
    """A winning window under override raises the event and records it, and asks for no jump."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(22)
    la = model.LoopAssist()
    epochs = Epochs()
    ch = 6
    await configure_monitor(env, la, ch, window=4, margin=32)
    await env.write(OVERRIDE, 1 << ch)
    la.bump(ch, env.gens[ch])
    la.override = 1 << ch
    await env.idle(10)
    assert env.gens[ch] == 1
    dumps = [noisy_boc_dump(rng, ch, env.gens[ch], 5000, 1, epochs.take(ch, 1)) for _ in range(12)]
    outcomes = await send_all(env, la, dumps)
    events, jumps = expected_side_peaks(outcomes)
    assert len(events) == 3 and not jumps, f"reference events {events}, jumps {jumps}"
    assert env.jumps == []
    assert await env.read(SPM_STATUS + 4 * ch) == 3 | 1 << 8 | 1 << 9
    await check_monitor_status(env, la, [ch])
    assert await env.read(IRQ_STATUS) >> IRQ_SIDE_PEAK & 1
    # released: the next winning window asks for the jump, with the new generation
    await env.write(OVERRIDE, 0)
    la.bump(ch, env.gens[ch])
    la.override = 0
    await env.idle(10)
    dumps = [noisy_boc_dump(rng, ch, env.gens[ch], 5000, 0, epochs.take(ch, 1)) for _ in range(4)]
    outcomes = await send_all(env, la, dumps)
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 2, 0)], f"reference jumps {jumps}"
    assert env.jumps == jumps
    assert await env.read(SPM_STATUS + 4 * ch) == 4


@cocotb.test()
async def side_peak_margin_limit(dut):
    """Side sums exactly at the margin do not win, one unit more does; both sides winning takes the larger."""
    env = Env(dut)
    await env.start(1000000)
    la = model.LoopAssist()
    ch = 9
    # 256 x (256^2 + 512^2) = (256 + 64) x 512^2, with shift 0 since every value is below 4,096
    at_limit = ((512, 0), (256, 512), (0, 0))
    past_limit = ((512, 0), (256, 513), (0, 0))
    both = ((512, 0), (256, 520), (600, 0))
    cases = [(1, 64, at_limit, None), (1, 64, past_limit, 0), (1, 64, both, 1),
             (3, 64, at_limit, None), (3, 64, past_limit, 0), (1, 0, ((7, 0), (7, 0), (0, 7)), None)]
    epoch = 1
    for window, margin, (p, ve, vl), want in cases:
        await configure_monitor(env, la, ch, window=window, margin=margin)
        dumps = []
        for _ in range(window):
            dumps.append(boc_dump(ch, env.gens[ch], p, ve, vl, epoch=epoch))
            epoch = (epoch + 1) % 20
        jumps_before = len(env.jumps)
        outcomes = await send_all(env, la, dumps)
        _, jumps = expected_side_peaks(outcomes)
        reference = [(ch, 0, want)] if want is not None else []
        assert jumps == reference, f"window {window}, margin {margin}: reference {jumps}"
        assert env.jumps[jumps_before:] == jumps, f"window {window}, margin {margin}: {env.jumps[jumps_before:]}"
        if want is not None:
            # the jump's own dump ends the monitor's wait before the next case
            flagged = boc_dump(ch, env.gens[ch], p, ve, vl, epoch=epoch)
            epoch = (epoch + 1) % 20
            outcomes = await send_all(env, la, [flagged])
            assert flagged.flags & 0x10 and outcomes[0][1].side_peak is None
    await check_monitor_status(env, la, [ch])
    assert await env.read(SPM_STATUS + 4 * ch) == 3
    assert env.jump_cycles == [JUMP_CYCLES] * 3, f"request after {env.jump_cycles} cycles"


@cocotb.test()
async def side_peak_window_restarts(dut):
    """A generation change, a JUMP flag, a gap, a stale dump, a non-BOC dump and ON cleared each restart the window."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(23)
    la = model.LoopAssist()
    epochs = Epochs()
    ch = 12
    await configure_monitor(env, la, ch, window=4, margin=16)

    def strong(**kw):
        d = noisy_boc_dump(rng, ch, env.gens[ch], 8000, 0, epochs.take(ch, 1))
        for key, value in kw.items():
            setattr(d, key, value)
        return d

    # three dumps, then a start in mgn_trk (a new generation), then four more: one window closes
    outcomes = await send_all(env, la, [strong() for _ in range(3)])
    env.gens[ch] = (env.gens[ch] + 1) % 16
    env.drive_gens()
    await env.idle(5)
    outcomes += await send_all(env, la, [strong() for _ in range(3)])
    assert env.jumps == [], "a window closed across a generation change"
    outcomes += await send_all(env, la, [strong()])
    assert env.jumps == [(ch, 1, 0)]
    # after every jump the channel's next dump holds the slewed samples and carries the JUMP flag
    outcomes += await send_all(env, la, [strong()])
    # each interruption after three dumps leaves the next three without a window close, and the fourth closes it
    interruptions = [dict(flags=0x10), dict(flags=0x01), dict(gen=(env.gens[ch] + 15) % 16), dict(boc=False)]
    for kw in interruptions:
        before = len(env.jumps)
        outcomes += await send_all(env, la, [strong() for _ in range(3)] + [strong(**kw)] + [strong() for _ in range(3)])
        assert len(env.jumps) == before, f"window closed across {kw}"
        outcomes += await send_all(env, la, [strong()])
        assert len(env.jumps) == before + 1, f"no window close after {kw}"
        outcomes += await send_all(env, la, [strong()])
    before = len(env.jumps)
    outcomes += await send_all(env, la, [strong() for _ in range(2)])
    await configure_monitor(env, la, ch, on=False, window=4, margin=16)
    outcomes += await send_all(env, la, [strong() for _ in range(2)])
    await configure_monitor(env, la, ch, window=4, margin=16)
    outcomes += await send_all(env, la, [strong() for _ in range(3)])
    assert len(env.jumps) == before, "window closed across ON cleared"
    outcomes += await send_all(env, la, [strong()])
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 1, 0)] * 6, f"reference jumps {jumps}"
    assert env.jumps == jumps
    await check_monitor_status(env, la, [ch])


@cocotb.test()
async def side_peak_waits_for_jump(dut):
    """Dumps queued behind a request are ignored until one carries the JUMP flag or a new generation,
    and a channel under override does not wait."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(26)
    la = model.LoopAssist()
    epochs = Epochs()
    ch = 15
    await configure_monitor(env, la, ch, window=2, margin=0)

    def strong(gen=None, side=1):
        return noisy_boc_dump(rng, ch, env.gens[ch] if gen is None else gen, 6000, side, epochs.take(ch, 1))

    # a burst of six: the first two ask for the jump, the four queued behind them are ignored
    outcomes = await send_all(env, la, [strong() for _ in range(6)], spacing=1)
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 0, 1)], f"reference jumps {jumps}"
    assert env.jumps == jumps, f"jumps {env.jumps}"
    assert await env.read(SPM_STATUS + 4 * ch) == la.monitor.status[ch].word() == 1 | 1 << 8

    # the jump's dump ends the wait without being counted, and the next two close a window
    outcomes = await send_all(env, la, [strong() for _ in range(3)])
    assert outcomes[0][0].flags & 0x10, "the bench did not follow the jump"
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 0, 1)] and env.jumps[1:] == jumps, f"jumps {env.jumps}, reference {jumps}"

    # mgn_trk refuses the next request and the restart behind it ends the wait
    env.jumping[ch] = False
    outcomes = await send_all(env, la, [strong() for _ in range(3)])
    assert expected_side_peaks(outcomes) == ([], []), "a dump of the waiting generation was counted"
    env.gens[ch] = (env.gens[ch] + 1) % 16
    env.drive_gens()
    await env.idle(5)
    outcomes = await send_all(env, la, [strong(side=0) for _ in range(2)])
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 1, 0)] and env.jumps[2:] == jumps, f"jumps {env.jumps}, reference {jumps}"
    outcomes = await send_all(env, la, [strong(side=0)])
    assert outcomes[0][0].flags & 0x10 and outcomes[0][1].side_peak is None

    # under override every second dump closes a window, with no jump and no wait
    await env.write(OVERRIDE, 1 << ch)
    la.bump(ch, env.gens[ch])
    la.override = 1 << ch
    await env.idle(10)
    outcomes = await send_all(env, la, [strong() for _ in range(6)], spacing=1)
    events, jumps = expected_side_peaks(outcomes)
    assert len(events) == 3 and not jumps, f"reference events {events}, jumps {jumps}"
    assert env.jumps[3:] == []
    assert await env.read(SPM_STATUS + 4 * ch) == la.monitor.status[ch].word() == 6 | 1 << 8 | 1 << 9


@cocotb.test()
async def side_peak_jump_dump_dropped(dut):
    """Under HOLD the queue fills and drops the dump that holds the jump; the channel's next queued dump
    carries the JUMP flag and the lost mark, ends the monitor's wait, and the dump after it closes a window."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(27)
    la = model.LoopAssist()
    queue = model.DumpQueue()
    epochs = Epochs()
    ch = 9
    await configure_monitor(env, la, ch, window=1, margin=0)
    written = []

    async def watch_queue():
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if int(dut.u_queue.queue_push.value):
                word = int(dut.u_queue.queue_wr_data.value)
                if word & 0x1F == ch:
                    written.append(word)

    cocotb.start_soon(watch_queue())
    await env.idle(2)

    def strong():
        return noisy_boc_dump(rng, ch, env.gens[ch], 6000, 1, epochs.take(ch, 1))

    # a window of one dump asks for a jump toward VL
    outcomes = await send_all(env, la, [strong()])
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 0, 1)] and env.jumps == jumps, f"jumps {env.jumps}, reference {jumps}"

    # HOLD: 32 dumps of other channels fill the queue and the jump's dump is dropped
    await env.write(CTRL, 1)
    fillers = []
    for n in range(QUEUE_DEPTH):
        other = n % (CHANNELS - 1)
        other += other >= ch
        d = make_dump(rng, other, env.gens[other], 4000, 1, epoch=epochs.take(other, 1))
        await env.dump(d)
        assert queue.push(d)
        fillers.append(d)
    jump_dump = env.follow_jump(strong())
    assert jump_dump.flags & model.JUMP_FLAG, "the bench did not follow the jump"
    await env.dump(jump_dump)
    assert not queue.push(jump_dump) and queue.lost[ch] and queue.jump[ch]
    assert await env.read(DROP_COUNT) == 1

    # release; the next dump enters once the engine has made room, then one more
    await env.write(CTRL, 0)
    await env.idle(2000)
    outcomes = [(d, la.handle(queue.take(), env.gens[d.ch])) for d in fillers]
    later = [strong(), strong()]
    assert not any(d.flags & model.JUMP_FLAG for d in later)
    for d in later:
        await env.dump(d)
        assert queue.push(d)
        await env.idle(300)
    carried, after = queue.take(), queue.take()
    assert carried.flags & model.JUMP_FLAG and carried.lost, "reference: the flag was not carried"
    assert not after.flags & model.JUMP_FLAG and not after.lost
    outcomes += [(d, la.handle(d, env.gens[d.ch])) for d in (carried, after)]
    await env.idle(QUEUE_DEPTH * ENGINE_CYCLES_PER_DUMP + 1000)
    assert await env.read(QUEUE) & 0x3F == 0

    # the queued dumps of the channel as the reference has them
    jump_bit = 1 << (14 + 4)
    lost_bit = 1 << 409
    assert len(written) == 3, f"{len(written)} dumps of channel {ch} queued"
    assert [bool(w & jump_bit) for w in written[1:]] == [True, False], "JUMP flag of the queued dumps"
    assert [bool(w & lost_bit) for w in written[1:]] == [True, False], "lost mark of the queued dumps"

    # the carried flag ends the wait without a count, and the next dump closes a window
    assert outcomes[-2][1].side_peak is None
    _, jumps = expected_side_peaks(outcomes)
    assert jumps == [(ch, 0, 1)], f"reference jumps {jumps}"
    assert env.jumps[1:] == jumps, f"jumps {env.jumps}"
    want = la.monitor.status[ch].word()
    assert want == 2 | 1 << 8
    assert await env.read(SPM_STATUS + 4 * ch) == want
    assert await env.read(DROP_COUNT) == 1


@cocotb.test()
async def side_peak_random(dut):
    """Random BOC dumps on eight channels with random windows, margins, flags, stale dumps and an override.
    Bursts queue dumps behind a request, and the first dump sent after the request carries the JUMP flag."""
    env = Env(dut)
    await env.start(2000000)
    rng = random.Random(24)
    la = model.LoopAssist()
    epochs = Epochs()
    channels = range(8)
    for ch in channels:
        await configure_monitor(env, la, ch, on=rng.random() < 0.9, window=rng.choice([0, 1, 2, 5, 16]),
                                margin=rng.randrange(256))
    await env.write(OVERRIDE, 1 << 5)
    la.bump(5, env.gens[5])
    la.override = 1 << 5
    await env.idle(10)
    amplitude = [rng.choice([30, 3000, 200000, 5e7]) for _ in channels]
    outcomes = []
    for n in range(600):
        ch = rng.choice(channels)
        side = rng.choice([0, 1, None, None])
        gen = env.gens[ch] if rng.random() < 0.97 else (env.gens[ch] + 1) % 16
        d = noisy_boc_dump(rng, ch, gen, amplitude[ch] * rng.uniform(0.3, 3), side, epochs.take(ch, 1))
        d.flags = rng.choice([0] * 20 + [1, 2, 0x10])
        d.boc = rng.random() < 0.95
        env.follow_jump(d)
        outcomes.append((d, la.handle(d, env.gens[ch])))
        await env.dump(d)
        await env.idle(rng.choice([1, 5, 300, 400]))
    await env.idle(3000)
    events, jumps = expected_side_peaks(outcomes)
    assert env.jumps == jumps, f"{len(env.jumps)} jumps against {len(jumps)}"
    assert not any(j[0] == 5 for j in env.jumps), "jump under override"
    await check_monitor_status(env, la, channels)
    updates, _ = expected_updates(outcomes)
    assert env.updates == updates
    dut._log.info("%d events, %d jumps", len(events), len(jumps))


@cocotb.test()
async def symbol_length_dumps(dut):
    """4 and 10 ms aligned dumps: bit sync set at edge 0 without a decision pulse, C/N0 with T = 4 and 10."""
    env = Env(dut)
    await env.start(1000000)
    rng = random.Random(25)
    la = model.LoopAssist()
    await program_coefficients(env, la, rng, [14, 15])
    await env.write(LOCK_CFG, 0x00030202)
    la.settings.cn_log2w, la.settings.bs_min, la.settings.pl_shift = 2, 3, 2
    await env.write(IRQ_ENABLE, 1 << IRQ_BITSYNC)
    outcomes = []
    prompts = {14: [], 15: []}
    epoch = {14: 1, 15: 1}
    for n in range(12):
        for ch, ms in ((14, 4), (15, 10)):
            sign = rng.choice((-1, 1))
            d = make_dump(rng, ch, 0, 20000, sign, ms=ms, flags=0b0110, epoch=epoch[ch])
            epoch[ch] = (epoch[ch] + 1) % 20
            prompts[ch].append((d.p_i, d.p_q))
            outcomes.append((d, la.handle(d, 0)))
            await env.dump(d)
            await env.idle(300)
        if n == 0:
            for ch in (14, 15):
                status = await env.read(CH_STATUS + 4 * ch)
                assert status >> 2 & 1 and (status >> 4) & 0x1F == 0, f"channel {ch} status 0x{status:08x}"
            assert await env.read(BITSYNC_EVT) == (1 << 14) | (1 << 15)
            assert await env.read(IRQ_STATUS) >> IRQ_BITSYNC & 1
    await env.idle(500)
    updates, bitsyncs = expected_updates(outcomes)
    assert env.bitsyncs == [] and bitsyncs == [], "a symbol channel sent a bit-sync decision"
    assert env.updates == updates
    assert sum(1 for _, out in outcomes if "bitsync" in out.events) == 2
    await check_status(env, la, [14, 15])
    for ch, ms in ((14, 4), (15, 10)):
        s1, s2, s3 = reference_window(prompts[ch][8:12])
        want = reference_cn0(s1 * s1, s2 * 4 - s1 * s1 - s3 * s3, ms)
        status = await env.read(CH_STATUS + 4 * ch)
        assert status >> 16 == want, f"channel {ch}: CN0 {status >> 16} against {want} from the definition"
    # the C/N0 term of 4 and 10 ms against 1 ms: the same window reads 6.0 and 10.0 dB lower
    assert reference_cn0(10**6, 10**4, 4) == reference_cn0(10**6, 10**4, 1) - (7680 - 6139)
    assert reference_cn0(10**6, 10**4, 10) == reference_cn0(10**6, 10**4, 1) - (7680 - 5120)

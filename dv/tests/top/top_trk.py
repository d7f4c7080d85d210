"""Tracking and loop-assist helpers of the top bench: streams, channels, dump polling and the model chain."""
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import First, Lock, RisingEdge, Timer

import top_jobs
from top_env import CORE_PERIOD_PS
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import lpa, trk, trkloop, trksig
from mgn_model.tickorder import after, at_or_after, before, diff, wrap
from top_env import TopEnv
from top_fw import Firmware

TRK, LPA = 0xA000, 0xB000
PAGE = 128
TRK_REG = dict(CTRL=0x00, STATUS=0x04, CARR_FREQ=0x08, CODE_FREQ=0x0C, FREQ_TICK=0x3C, DUMP_SEQ=0x40,
               DUMP_TICK_LO=0x44, DUMP_TICK_HI=0x48, VE_I=0x4C)
TRK_IRQ_STATUS, TRK_IRQ_ENABLE = 0xC00, 0xC04
TRK_CMD, TRK_CMD_TICK_LO, TRK_CMD_TICK_HI, TRK_CMD_CHIP = 0xC08, 0xC0C, 0xC10, 0xC14
TRK_CMD_CODE_PHASE, TRK_CMD_CARR_PHASE, TRK_RUNNING, TRK_DUMP_READY = 0xC18, 0xC1C, 0xC20, 0xC24
TRK_LATCH_VALID, TRK_LATCH_CHIP, TRK_LATCH_CODE, TRK_LATCH_CYCLES, TRK_LATCH_CARR = 0xC30, 0xC80, 0xD00, 0xD80, 0xE00
TRK_PAGE_NAMES = ("GEN_CTRL", "GEN_LEN", "G1_TAPS", "G1_INIT", "G2_TAPS", "G2_INIT", "G1_RESET", "OVERLAY",
                  "EPOCH_STEPS", "SPACING", "DATA_BITS", "CTRL")
TRK_PAGE_OFFSETS = dict(GEN_CTRL=0x10, GEN_LEN=0x14, G1_TAPS=0x18, G1_INIT=0x1C, G2_TAPS=0x20, G2_INIT=0x24,
                        G1_RESET=0x28, OVERLAY=0x2C, EPOCH_STEPS=0x30, SPACING=0x34, DATA_BITS=0x38, CTRL=0x00)
LPA_REG = dict(IRQ_STATUS=0x000, IRQ_ENABLE=0x004, OVERRIDE=0x008, PL_CFG=0x00C, LOCK_CFG=0x010, CN_CFG=0x014,
               LOCK_EVT=0x018, LOSS_EVT=0x01C, CNLOSS_EVT=0x020, BITSYNC_EVT=0x024, DROP_COUNT=0x028,
               STALE_COUNT=0x02C, GAP_COUNT=0x030, DUMP_COUNT=0x034, QUEUE=0x038, EPOCH_CTRL=0x040,
               EPOCH_PERIOD=0x044, EPOCH_START_LO=0x048, EPOCH_START_HI=0x04C, EPOCH_NEXT_LO=0x050,
               EPOCH_LAST_LO=0x058, EPOCH_LAST_HI=0x05C, EPOCH_COUNT=0x060, EPOCH_STATUS=0x064, HO_CTRL=0x080,
               HO_SEQ=0x084, HO_MARGIN=0x088, HO_RATIO=0x08C, HO_STATUS=0x090, HO_TICK_LO=0x094,
               HO_TICK_HI=0x098, HO_CHIP=0x09C, HO_CODE_PHASE=0x0A0, HO_CODE_FREQ=0x0A4, HO_CARR_FREQ=0x0A8,
               RPT_KEPT=0x0AC, CTRL=0x03C)
LPA_CH_STATUS = 0x280
LPA_IRQ_LOCK, LPA_IRQ_HO_DONE, LPA_IRQ_HO_ERR, LPA_IRQ_DROP = 1 << 0, 1 << 4, 1 << 5, 1 << 8
TRK_IRQ_REFUSED = 1 << 3
SUM_COUNT = 10
IRQ_DUMP = 1 << 0
CTL_IRQ_TRK = 1 << 11
RATE_HZ = {trksig.RATE_20M: trksig.TICK_HZ, trksig.RATE_4M: trksig.TICK_HZ / 5, trksig.RATE_2M: trksig.TICK_HZ / 10}


@dataclass
class RtlDump:
    seq: int
    gen: int
    flags: int
    ms: int
    tick: int
    epoch: int
    sums: tuple
    jump: bool = False


@dataclass
class Watched:
    """One channel as the bench follows it: its plan and what it read back."""

    channel: int
    stream: int
    config: trk.ChannelConfig
    start: trk.Start
    dumps: list = field(default_factory=list)
    words: list = field(default_factory=list)
    gen: int = 1


class TrackingTop:
    def __init__(self, tb):
        self.tb = tb
        self.env = TopEnv(tb)
        self.fw = Firmware(self.env, ring_log2=5)
        self.setup = top_jobs.StreamSetup(self.env)
        self.t0 = None
        self.outputs = {}
        self.rates = {}
        self.watched = {}
        self.lock = Lock()
        self.waiting = {}
        self.irq_armed = False

    # registers
    async def trk_read(self, offset):
        return await self.env.apb.read(TRK + offset)

    async def trk_write(self, offset, value):
        await self.env.apb.write(TRK + offset, value & 0xFFFFFFFF)

    async def lpa_read(self, name):
        return await self.env.apb.read(LPA + (LPA_REG[name] if isinstance(name, str) else name))

    async def lpa_write(self, name, value):
        await self.env.apb.write(LPA + (LPA_REG[name] if isinstance(name, str) else name), value & 0xFFFFFFFF)

    async def lpa_reset_value(self, name):
        """The documented reset value of a loop-assist register the bench never writes, once the register
        is seen to hold it, so that a model is never fed a value read from the design."""
        reset = self.env.regs["lpa"][name].reset
        value = await self.lpa_read(name)
        assert value == reset, f"{name} reads {value:#x}, doc/regs/lpa.rst gives the reset value {reset:#x}"
        return reset

    # streams
    async def start(self, rate_b=trksig.RATE_4M, band_b=2, rate_a=trksig.RATE_20M):
        await self.env.start()
        await self.fw.setup_ring()
        await top_jobs.configure_front_end(self.env, 0, rate_a, 0)
        await top_jobs.configure_front_end(self.env, 1, rate_b, band_b)
        self.rates = {0: rate_a, 1: rate_b}

    async def play(self, signals_a, signals_b, samples, rng, bits=4, valid_b=True):
        """Play both streams from port samples and learn the tick of the first sample from the snapshot.
        With valid_b clear, fe_b_valid stays low for the whole play."""
        ports_a, _ = trksig.port_samples(signals_a, samples, rng, bits=bits)
        ports_b, _ = trksig.port_samples(signals_b, samples, rng, bits=bits)
        if not valid_b:
            ports_b = model_gen.idle(samples)
        self.ports = {0: ports_a, 1: ports_b}
        # A decimated stream's first output is not its first input, so the tick comes from a capture of
        # stream B at full rate, whose first sample is on the same line, and stream A is captured after it
        full_rate = 0 if self.rates[0] == trksig.RATE_20M else 1
        assert self.rates[full_rate] == trksig.RATE_20M, "one stream must run at 20.46 Msps"
        self.setup.stream = full_rate
        await self.setup.start_capture()
        await self.setup.play_samples(ports_a, ports_b, name="trk_samples.txt")
        await self.env.cycles(3 * (top_jobs.LEAD_IN + 64))
        self.t0 = await self.setup.session_tick()
        self.play_cycle = self.env.now_cycles() - 3 * 64
        self.capture_tick = self.t0
        if full_rate:
            tag = await self.env.read("snap", "STATUS") >> 16
            self.setup.stream = 0
            await self.setup.start_capture()
            waited = 0
            while await self.env.read("snap", "STATUS") >> 16 == tag:
                assert waited < 20_000, "no capture session on stream A"
                await self.env.cycles(30)
                waited += 30
            self.capture_tick = await self.setup.session_tick()
        for stream in (0, 1):
            p = self.ports[stream]
            self.outputs[stream] = model_fe.run_stream(p.i, p.q, p.mode, p.valid, self.rates[stream],
                                                       first_tick=self.t0)
        return self.t0

    def cycle_of(self, tick):
        return self.play_cycle + 3 * diff(tick, self.t0)

    async def wait_tick(self, tick):
        delay = self.cycle_of(tick) - self.env.now_cycles()
        if delay > 0:
            await self.env.cycles(delay)

    def full_tick(self, stream, low32, near):
        ticks = self.outputs[stream].tick
        hits = ticks[(ticks & 0xFFFFFFFF) == low32]
        assert len(hits), f"tick low bits {low32} match no sample of stream {stream}"
        return int(hits[np.argmin(np.abs(diff(hits, near)))])

    def now_tick(self):
        """The tick of the sample that enters now, as a 48-bit tick (ticks are compared in tick order)."""
        return wrap(self.t0 + (self.env.now_cycles() - self.play_cycle) // 3)

    # channels
    async def program(self, watched):
        for name, value in watched.config.register_writes(watched.stream):
            await self.trk_write(PAGE * watched.channel + TRK_PAGE_OFFSETS[name], value)
        await self.trk_write(PAGE * watched.channel + TRK_REG["CARR_FREQ"], watched.start.carr_freq)
        await self.trk_write(PAGE * watched.channel + TRK_REG["CODE_FREQ"], watched.start.code_freq)

    async def command(self, channel, op, s):
        await self.trk_write(TRK_CMD_TICK_LO, s.tick & 0xFFFFFFFF)
        await self.trk_write(TRK_CMD_TICK_HI, s.tick >> 32)
        await self.trk_write(TRK_CMD_CHIP, s.chip)
        await self.trk_write(TRK_CMD_CODE_PHASE, s.code_phase)
        await self.trk_write(TRK_CMD_CARR_PHASE, s.carr_phase)
        await self.trk_write(TRK_CMD, channel | op << 8)

    async def start_channel(self, watched):
        self.watched[watched.channel] = watched
        await self.program(watched)
        await self.command(watched.channel, 1, watched.start)
        watched.words = [(watched.start.tick, watched.start.carr_freq, watched.start.code_freq)]

    async def set_coefficients(self, channel, coefficients):
        carr_k, carr_f, code_k = coefficients.words()
        await self.lpa_write(0x100 + 4 * channel, carr_k)
        await self.lpa_write(0x180 + 4 * channel, carr_f)
        await self.lpa_write(0x200 + 4 * channel, code_k)

    async def read_dump(self, channel):
        base = PAGE * channel
        async with self.lock:
            seq = await self.trk_read(base + TRK_REG["DUMP_SEQ"])
            low = await self.trk_read(base + TRK_REG["DUMP_TICK_LO"])
            high = await self.trk_read(base + TRK_REG["DUMP_TICK_HI"])
            sums = [trk.signed32(await self.trk_read(base + TRK_REG["VE_I"] + 4 * k)) for k in range(SUM_COUNT)]
            again = await self.trk_read(base + TRK_REG["DUMP_SEQ"])
        if again != seq:
            return None
        return dump_from_page(seq, low, high, sums)

    async def read_words(self, channel, stream):
        """Both words and the tick they took effect from. FREQ_TICK is read before and after the words,
        so that an update landing between the reads is not paired with the other word's old value."""
        base = PAGE * channel
        async with self.lock:
            while True:
                low = await self.trk_read(base + TRK_REG["FREQ_TICK"])
                carr = await self.trk_read(base + TRK_REG["CARR_FREQ"])
                code = await self.trk_read(base + TRK_REG["CODE_FREQ"])
                if await self.trk_read(base + TRK_REG["FREQ_TICK"]) == low:
                    break
        return self.full_tick(stream, low, self.now_tick()), carr, code

    # hand-off
    async def handoff(self, channel):
        """Commands the hand-off of the report HO_SEQ names into a channel and waits while HO_STATUS is busy."""
        await self.lpa_write("HO_CTRL", channel | 0 << 8 | 1 << 31)
        waited = 0
        while (status := await self.lpa_read("HO_STATUS")) & 1:
            assert waited < 20_000, "hand-off still busy after 20,000 cycles"
            await self.env.cycles(50)
            waited += 50
        return status

    async def handoff_words(self):
        return dict(tick=await self.lpa_read("HO_TICK_LO") | (await self.lpa_read("HO_TICK_HI")) << 32,
                    chip=await self.lpa_read("HO_CHIP"), code_phase=await self.lpa_read("HO_CODE_PHASE"),
                    code_freq=await self.lpa_read("HO_CODE_FREQ"), carr_freq=await self.lpa_read("HO_CARR_FREQ"))

    async def check_handoff(self, desc, report, peak):
        """The words a taken hand-off loaded, checked against the model of the hand-off arithmetic."""
        got = await self.handoff_words()
        model = lpa.handoff(job_fields(desc), report.ref_tick, peak.point, peak.carrier, got["tick"],
                            await self.lpa_reset_value("HO_RATIO"))
        want = dict(tick=model.tick, chip=model.chip, code_phase=model.code_phase, code_freq=model.code_freq,
                    carr_freq=model.carr_freq)
        assert got == want, f"hand-off words {got}, model {want}"
        return got

    async def enable_dump_irq(self):
        """Raise irq on every closed dump: the tracking unit's DUMP enable and its summary bit in the control unit."""
        await self.trk_write(TRK_IRQ_ENABLE, await self.trk_read(TRK_IRQ_ENABLE) | IRQ_DUMP)
        await self.env.write("ctl", "IRQ_ENABLE", await self.env.read("ctl", "IRQ_ENABLE") | CTL_IRQ_TRK)
        self.irq_armed = True

    async def sleep_until(self, cycle):
        """Wait until irq is high or the given core cycle, whichever comes first."""
        delay = cycle - self.env.now_cycles()
        if int(self.tb.irq.value) or delay <= 0:
            return
        await First(RisingEdge(self.tb.irq), Timer(delay * CORE_PERIOD_PS, "ps"))

    async def follow(self, channels, until_tick, update_delay=350, loops=True):
        """Read every dump of the channels, and after each one the words the loop assist wrote.

        The bench sleeps until irq rises for a closed dump or a word read falls due,
        so the simulation does not stop for polls between dumps. The words are read
        once the update of the dump has had time to arrive and before the next dump
        closes. A FREQ_TICK that is not past the dump's last tick means the update
        is still on its way, so the read is repeated.
        """
        if not self.irq_armed:
            await self.enable_dump_irq()
        waiting = self.waiting
        idle_wakes = 0
        while before(self.now_tick(), until_tick):
            wake = self.cycle_of(until_tick)
            if loops and waiting:
                wake = min(wake, min(due for due, _ in waiting.values()))
            if idle_wakes:
                # irq held high by another enabled source, so fall back to a slow poll
                await self.env.cycles(max(1, min(wake - self.env.now_cycles(), 200)))
            else:
                await self.sleep_until(wake)
            for channel, (due, after_tick) in list(waiting.items()):
                if loops and self.env.now_cycles() >= due:
                    w = self.watched[channel]
                    words = await self.read_words(channel, w.stream)
                    if after(words[0], after_tick):
                        w.words.append(words)
                        del waiting[channel]
                    else:
                        waiting[channel] = (self.env.now_cycles() + 40, after_tick)
            if not int(self.tb.irq.value):
                idle_wakes = 0
                continue

            # clear the status before reading DUMP_READY, so a dump closing meanwhile raises irq again
            await self.trk_write(TRK_IRQ_STATUS, IRQ_DUMP)
            ready = await self.trk_read(TRK_DUMP_READY)
            now = self.env.now_cycles()
            taken = 0
            for channel in channels:
                if ready >> channel & 1:
                    dump = await self.read_dump(channel)
                    if dump is not None:
                        taken += 1
                        w = self.watched[channel]
                        if channel in waiting:
                            # a stale or overridden dump sends no update, so the wait ends here
                            words = await self.read_words(channel, w.stream)
                            if after(words[0], waiting[channel][1]) and at_or_after(dump.tick, words[0]):
                                w.words.append(words)
                            del waiting[channel]
                        w.dumps.append(dump)
                        if loops:
                            waiting[channel] = (now + update_delay, dump.tick)
            idle_wakes = 0 if taken or not int(self.tb.irq.value) else idle_wakes + 1

    # expectations
    def model_run(self, watched, epoch_ticks=(), gens=None):
        changes = [w for w in watched.words[1:]]
        channel = trk.Channel(watched.config, watched.start, freq_changes=changes,
                              gens=gens or [(watched.start.tick, watched.gen)])
        return channel.run(self.outputs[watched.stream], epoch_ticks)

    def check_closed_loops(self, watched, assist, min_dumps=20):
        """Dumps and loop words of channels in closed loops against the model chain."""
        problems = []
        for w in watched:
            expected = self.model_run(w).dumps
            problems += self.compare_dumps(w, expected)
            found, _ = self.check_loop_words(w, expected, assist)
            problems += found
            assert len(w.dumps) >= min_dumps, f"channel {w.channel}: only {len(w.dumps)} dumps read"
        self.check_problems(problems)
        self.env.log.info(f"{sum(len(w.dumps) for w in watched)} dumps and {sum(len(w.words) - 1 for w in watched)} "
                          "loop words equal the model")

    def check_problems(self, problems, kind="mismatches"):
        for text in problems[:12]:
            self.env.log.error(text)
        assert not problems, f"{len(problems)} {kind}, first: {problems[0]}"

    def compare_dumps(self, watched, expected, first_seq=1):
        """Design dumps against the model's, matched by their sequence numbers."""
        problems = []
        for dump in watched.dumps:
            k = dump.seq - first_seq
            if not 0 <= k < len(expected):
                problems.append(f"channel {watched.channel}: dump {dump.seq} outside the model's {len(expected)}")
                continue
            e = expected[k]
            seen = (dump.sums, dump.tick, dump.ms, dump.flags, dump.epoch, dump.gen, dump.jump)
            want = (e.sums, e.tick, e.ms, e.flags, e.epoch, e.gen, e.jump)
            if seen != want:
                problems.append(f"channel {watched.channel} dump {dump.seq}: design {seen}, model {want}")
        return problems

    def check_loop_words(self, watched, expected, assist):
        """The loop assist, fed the design's dumps, writes the words the design's channel got."""
        problems = []
        updates = []
        for k, dump in enumerate(watched.dumps):
            e = expected[k]
            bus = trkloop.BusDump.from_sums(watched.channel, dump, e.carr_freq, e.code_freq)
            out = assist.handle(bus, watched.gen)
            if out.update is not None:
                updates.append(out.update)
        seen = [(c, k) for _, c, k in watched.words[1:]]
        if seen != updates[:len(seen)]:
            first = next((k for k, (a, b) in enumerate(zip(seen, updates)) if a != b), min(len(seen), len(updates)))
            problems.append(f"channel {watched.channel}: loop word {first} design "
                            f"{seen[first] if first < len(seen) else None}, model "
                            f"{updates[first] if first < len(updates) else None}")
        if len(updates) - len(seen) > 1:
            problems.append(f"channel {watched.channel}: {len(seen)} words read back, model sent {len(updates)}")
        return problems, updates


def job_fields(desc):
    """The descriptor fields that the hand-off arithmetic takes."""
    names = ("start_tick", "rate", "carr_freq", "carr_rate", "point_rate", "chip_rate", "gen_len", "segment",
             "segments", "log2n", "win_start")
    return lpa.JobFields(**{name: model_fw.unpack(desc, name) for name in names})


def dump_from_page(seq, low, high, sums):
    """A dump from its DUMP_SEQ, DUMP_TICK_LO, DUMP_TICK_HI and the ten sums."""
    return RtlDump(seq=seq & 0xFFFF, gen=seq >> 16 & 0xF, flags=seq >> 20 & 0xF, ms=seq >> 24 & 0x1F,
                   tick=low | (high & 0xFFFF) << 32, epoch=high >> 16 & 0x1F,
                   sums=tuple(trk.signed32(v) for v in sums), jump=bool(seq >> 29 & 1))


def short_signal_and_start(rng, rate, start_tick, steps, cn0=62.0, length=127, overlay=None, data=None,
                           data_periods=20, freq_error=0.0):
    """A test-code signal on the carrier and a start aligned to it (with an optional frequency error)."""
    fields = top_jobs.model_cgen.test127_fields() if length == 127 else top_jobs.model_cgen.test255_fields()
    if overlay is not None:
        fields.update(ovl_en=1, ovl_len=len(overlay), overlay=sum(b << k for k, b in enumerate(overlay)))
    generator = top_jobs.model_cgen.Generator(fields)
    code = generator.chips(0, generator.chips_per_period)
    rate_hz = RATE_HZ[rate]
    signal = trksig.short_code(code, chip_rate=steps * rate_hz, cn0_dbhz=cn0, doppler=rng.uniform(-3000, 3000),
                               code_phase=rng.uniform(0, length), carrier_phase=rng.random(), overlay=overlay,
                               data=data, data_periods=data_periods)
    start = trk.start_for(signal, start_tick, rate_hz)
    start.carr_freq = trk.hz_to_word(signal.doppler_at(start_tick) + freq_error, rate_hz) & 0xFFFFFFFF
    return fields, signal, start


def first_sample_tick(tick, rate):
    decimation = trksig.RATE_DECIMATION[rate]
    return tick + (decimation - 1 - tick % decimation) % decimation

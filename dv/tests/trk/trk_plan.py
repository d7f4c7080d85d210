"""Channel plans for the tracking bench: register programming, starts and model expectations."""
from dataclasses import dataclass, field

import numpy as np

from mgn_model import cgen, codes, trk, trksig

PAGE = 128
REG = dict(CTRL=0x00, STATUS=0x04, CARR_FREQ=0x08, CODE_FREQ=0x0C, GEN_CTRL=0x10, GEN_LEN=0x14, G1_TAPS=0x18,
           G1_INIT=0x1C, G2_TAPS=0x20, G2_INIT=0x24, G1_RESET=0x28, OVERLAY=0x2C, EPOCH_STEPS=0x30,
           SPACING=0x34, DATA_BITS=0x38, FREQ_TICK=0x3C, DUMP_SEQ=0x40, DUMP_TICK_LO=0x44, DUMP_TICK_HI=0x48,
           VE_I=0x4C, VE_Q=0x50, E_I=0x54, E_Q=0x58, P_I=0x5C, P_Q=0x60, L_I=0x64, L_Q=0x68, VL_I=0x6C,
           VL_Q=0x70, REFUSE=0x74, JUMP_TICK=0x78)
IRQ_STATUS, IRQ_ENABLE, CMD = 0xC00, 0xC04, 0xC08
CMD_TICK_LO, CMD_TICK_HI, CMD_CHIP, CMD_CODE_PHASE, CMD_CARR_PHASE = 0xC0C, 0xC10, 0xC14, 0xC18, 0xC1C
RUNNING, DUMP_READY, EPOCH_TICK_LO, EPOCH_TICK_HI, LATCH_VALID = 0xC20, 0xC24, 0xC28, 0xC2C, 0xC30
LATCH_CHIP, LATCH_CODE, LATCH_CYCLES, LATCH_CARR, LATCH_PERIOD = 0xC80, 0xD00, 0xD80, 0xE00, 0xE80
OP_START, OP_STOP, OP_JUMP = 1, 2, 3
CMD_DIR = 12
RATE_HZ = {trksig.RATE_20M: trksig.TICK_HZ, trksig.RATE_4M: trksig.TICK_HZ / 5, trksig.RATE_2M: trksig.TICK_HZ / 10}
SUM_REGS = ("VE_I", "VE_Q", "E_I", "E_Q", "P_I", "P_Q", "L_I", "L_Q", "VL_I", "VL_Q")


def reg(channel, name):
    return PAGE * channel + REG[name]


@dataclass
class Plan:
    """One channel's run as the bench commands it."""

    channel: int
    stream: int
    config: trk.ChannelConfig
    start: trk.Start
    freq_changes: list = field(default_factory=list)
    stop_tick: int = None
    bitsync: list = field(default_factory=list)
    gens: list = field(default_factory=list)
    data_bits: list = None
    jumps: list = field(default_factory=list)

    def model(self):
        return trk.Channel(self.config, self.start, self.freq_changes, self.stop_tick, self.bitsync,
                           self.gens or [(0, 1)], self.data_bits, self.jumps)


async def program(env, plan):
    """Channel page from the plan, while the channel is idle."""
    for name, value in plan.config.register_writes(plan.stream):
        await env.write(reg(plan.channel, name), value)
    await env.write(reg(plan.channel, "CARR_FREQ"), plan.start.carr_freq)
    await env.write(reg(plan.channel, "CODE_FREQ"), plan.start.code_freq)


async def command(env, channel, op, tick, chip=0, code_phase=0, carr_phase=0):
    await env.write(CMD_TICK_LO, tick & 0xFFFFFFFF)
    await env.write(CMD_TICK_HI, tick >> 32)
    await env.write(CMD_CHIP, chip)
    await env.write(CMD_CODE_PHASE, code_phase)
    await env.write(CMD_CARR_PHASE, carr_phase)
    await env.write(CMD, channel | op << 8)


async def start(env, plan):
    s = plan.start
    await command(env, plan.channel, OP_START, s.tick, s.chip, s.code_phase, s.carr_phase)


async def read_dump(env, channel):
    """The channel's dump page, DUMP_SEQ read first and last; None while a dump closed in between."""
    seq = await env.read(reg(channel, "DUMP_SEQ"))
    low = await env.read(reg(channel, "DUMP_TICK_LO"))
    high = await env.read(reg(channel, "DUMP_TICK_HI"))
    sums = []
    for name in SUM_REGS:
        sums.append(trk.signed32(await env.read(reg(channel, name))))
    again = await env.read(reg(channel, "DUMP_SEQ"))
    if again != seq:
        return None
    return dict(seq=seq & 0xFFFF, gen=seq >> 16 & 0xF, flags=seq >> 20 & 0xF, ms=seq >> 24 & 0x1F,
                tick=low | (high & 0xFFFF) << 32, epoch=high >> 16 & 0x1F, sums=tuple(sums))


def short_fields(length, init=None, overlay=None):
    fields = cgen.test127_fields() if length == 127 else cgen.test255_fields()
    if init is not None:
        fields["g1_init"] = init
    if overlay is not None:
        fields.update(ovl_en=1, ovl_len=len(overlay), overlay=sum(b << k for k, b in enumerate(overlay)))
    return fields


def short_signal(fields, chip_rate, rng, cn0=55.0, doppler=None, overlay=None, data=None, data_periods=5):
    gen = cgen.Generator(fields)
    code = gen.chips(0, gen.chips_per_period)
    return trksig.short_code(code, chip_rate=chip_rate, cn0_dbhz=cn0,
                             doppler=rng.uniform(-4000, 4000) if doppler is None else doppler,
                             code_phase=rng.uniform(0, len(code)), carrier_phase=rng.random(), overlay=overlay,
                             data=data, data_periods=data_periods)


def compare_dumps(log, expected, channel, boc_k=0):
    """RTL dumps of one channel (bench log) against the model's, field by field."""
    got = [d for d in log if d.ch == channel]
    problems = []
    if len(got) != len(expected):
        problems.append(f"channel {channel}: {len(got)} dumps, model {len(expected)}")
    for k, (g, e) in enumerate(zip(got, expected)):
        boc = int(bool(boc_k))
        pairs = [("sums", g.all_sums(), tuple(e.sums)), ("tick", g.tick, e.tick), ("ms", g.ms, e.bus_ms),
                 ("flags", g.flags, e.bus_flags), ("boc", g.boc, boc), ("gen", g.gen, e.gen),
                 ("carr_freq", g.carr_freq, e.carr_freq),
                 ("code_freq", g.code_freq, e.code_freq), ("first epoch", g.epoch, (e.epoch - e.ms) % 20)]
        for name, seen, model in pairs:
            if seen != model:
                problems.append(f"channel {channel} dump {k}: {name} {seen}, model {model}")
    return problems


def code_rate_word(steps_per_sample):
    return int(round(steps_per_sample * 2**32)) & 0xFFFFFFFF


def standard_fields(kind, prn):
    if kind == "ca":
        return cgen.ca_fields(prn), cgen.L2C_BOTH
    if kind == "i5":
        return cgen.l5_fields(prn), cgen.L2C_BOTH
    if kind == "q5":
        return cgen.l5_fields(prn, quadrature=True), cgen.L2C_BOTH
    if kind == "l2c":
        return cgen.l2c_fields(prn), cgen.L2C_BOTH
    raise ValueError(kind)


def nh_bits(quadrature):
    return codes.NH20 if quadrature else codes.NH10

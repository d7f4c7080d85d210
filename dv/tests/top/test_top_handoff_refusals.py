"""Hand-offs refused by the memory and subcarrier start checks, through mgn_top."""
import cocotb
import numpy as np

import top_jobs
import top_memcode
from mgn_model import boc, codes, lpa, trk, trksig
from mgn_model import cgen as model_cgen
from mgn_model import firmware as model_fw
from mgn_watchdog import watchdog
from test_top_jobs import seed
from top_trk import (LPA_IRQ_HO_DONE, LPA_IRQ_HO_ERR, PAGE, TRK_DUMP_READY, TRK_IRQ_REFUSED, TRK_IRQ_STATUS,
                     TRK_PAGE_OFFSETS, TRK_REG, TRK_RUNNING, TrackingTop, Watched, job_fields)

REFUSE = 0x74
STATUS_REFUSED = 1 << 10
CH_CONFIG = 8
CARR_WORD = 0x01234567
LENGTH = 127
OVERLAY_BASE, CODE_BASE = 0x1FFB, 0x1FFC
LAST_WORD = boc.MEM_WORDS - 1


def cases():
    """(name, channel, generator fields, L2C_SEL, CODE_FREQ register) of the refused hand-offs.

    The BOC cases' register word sits at the limit of BOC_K 15, so a firmware start would pass and only the
    hand-off's own code word can refuse them.
    """
    memory = boc.memory_fields(LENGTH, CODE_BASE, boc_k=0)
    overlay = dict(memory, ovl_en=1, ovl_mem=1, g2_taps=OVERLAY_BASE, g1_reset=25)
    past = CODE_BASE + 1
    test127 = model_cgen.test127_fields()
    shift_register = dict(test127, ovl_en=1, ovl_mem=1, g2_taps=OVERLAY_BASE, g1_reset=25)
    both = dict(shift_register, gen_mode=2, g2_len=test127.get("g1_len", 7), g2_init=1)
    at_limit = boc.CHANNEL_BOC_RATE_MAX // 15
    return [
        ("BOTH_CODES ahead of MEM_OVL", 11, both, model_cgen.L2C_BOTH, 1 << 28),
        ("MEM_RANGE, code past word 8191", 5, dict(memory, g1_taps=past), 0, 1 << 28),
        ("MEM_RANGE ahead of BOC_RATE", 9, dict(memory, g1_taps=past, boc_k=15), 0, at_limit),
        ("MEM_OVL outside mode 3", 13, shift_register, 0, 1 << 28),
        ("MEM_OVL length 0", 17, dict(overlay, g1_reset=0), 0, 1 << 28),
        ("MEM_OVL length 2049", 21, dict(overlay, g1_reset=2049), 0, 1 << 28),
        ("MEM_OVL 2048 bits past word 8191", 23, dict(overlay, g2_taps=LAST_WORD + 1 - 2047 // 32, g1_reset=2048),
         0, 1 << 28),
        ("BOC_RATE, K 15", 2, dict(memory, boc_k=15), 0, at_limit),
    ]


async def program(top, channel, fields, code_freq, memory, l2c_sel=0):
    config = trk.ChannelConfig(fields=fields, l2c_sel=l2c_sel, dump_ms=1, epoch_steps=0, spacing_el=64, spacing_v=28,
                               memory=memory)
    base = PAGE * channel
    for name, value in config.register_writes(0):
        await top.trk_write(base + TRK_PAGE_OFFSETS[name], value)
    await top.trk_write(base + TRK_REG["CARR_FREQ"], CARR_WORD)
    await top.trk_write(base + TRK_REG["CODE_FREQ"], code_freq)
    return config


async def channel_state(top, channel):
    base = PAGE * channel
    words = (await top.trk_read(base + TRK_REG["CARR_FREQ"]), await top.trk_read(base + TRK_REG["CODE_FREQ"]))
    return dict(status=await top.trk_read(base + TRK_REG["STATUS"]), refuse=await top.trk_read(base + REFUSE),
                words=words, running=(await top.trk_read(TRK_RUNNING)) >> channel & 1)


async def clear_events(top, channel):
    await top.lpa_write("IRQ_STATUS", LPA_IRQ_HO_DONE | LPA_IRQ_HO_ERR)
    await top.trk_write(TRK_IRQ_STATUS, TRK_IRQ_REFUSED)
    await top.trk_write(PAGE * channel + TRK_REG["STATUS"], STATUS_REFUSED)


@cocotb.test()
@watchdog(400_000)
async def handoffs_refused_by_memory_and_subcarrier(tb):
    """A PCND job finds a test-code signal on stream A at 20.46 Msps. Hand-offs from its peak into channels
    whose memory or subcarrier settings fail the start checks end with RESULT CH_CONFIG and HO_ERR, leave
    the channel idle with its words and generation, and write the model's REFUSE reason and one more count.
    A channel set to both L2C codes is refused with MODE and reason BOTH_CODES ahead of its memory overlay.
    The next hand-off, into the last refused channel set up at the memory's top word with BOC_K 9 (which a
    firmware start with its CODE_FREQ register would refuse), is taken, and one more into it while it runs
    is refused as BUSY. The run's dumps equal the model throughout."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 7 + 71)

    # code and a 25-bit overlay in the last five words of the memory
    code = model_cgen.Generator(model_cgen.test127_fields()).chips(0, LENGTH)
    memory_codes = top_memcode.CodeSet(base=OVERLAY_BASE)
    memory_codes.place(boc.overlay_like(25, seed() + 71))
    assert memory_codes.place(code) == CODE_BASE and memory_codes.next == LAST_WORD + 1
    await top_memcode.load_memory(top.env, memory_codes.image)

    job = top_jobs.short_job_model(code=LENGTH, log2n=8, passes=2, detector=model_fw.DET_PCND, nrot=4, rot_first=-2,
                                   tag=0x61, thresh_db=6.0, rate=trksig.RATE_20M)
    bin_hz = job.rate_hz / job.spp_exact()
    signal = trksig.short_code(code, chip_rate=codes.CA_CHIP_RATE, cn0_dbhz=58.0, doppler=0.3 * bin_hz,
                               code_phase=rng.uniform(0, LENGTH), carrier_phase=rng.random())
    samples = 45_000
    await top.play([signal], [], samples, rng)
    job.start_tick = top.capture_tick + 200
    desc = job.descriptor()
    result = await top.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await top.fw.wait_reports(1, timeout_cycles=200_000, poll_cycles=1000)
    await top.fw.consume(1)
    assert report.status == 0 and report.peaks_valid > 0, f"job status {report.status}, {report.peaks_valid} peaks"
    peak = report.peaks[0]
    fields_job = job_fields(desc)
    ratio = await top.lpa_reset_value("HO_RATIO")
    await top.lpa_write("HO_SEQ", report.seq)

    problems = []
    refused = []
    for name, channel, fields, l2c_sel, register in cases():
        label = f"{name} (channel {channel})"
        config = await program(top, channel, fields, register, memory_codes.memory, l2c_sel)
        if name.startswith("BOC_RATE"):
            assert trk.refusal(config, register) == 0, f"{label}: a firmware start would be refused as well"
        before = await channel_state(top, channel)
        await clear_events(top, channel)
        status = await top.handoff(channel)
        words = await top.handoff_words()
        events = await top.lpa_read("IRQ_STATUS")
        model = lpa.handoff(fields_job, report.ref_tick, peak.point, peak.carrier, words["tick"], ratio)
        # a channel set to both L2C codes is refused ahead of the memory and subcarrier checks
        both = fields.get("gen_mode", 0) == 2 and l2c_sel == model_cgen.L2C_BOTH
        expected = boc.CHANNEL_BOTH_CODES if both else trk.refusal(config, model.code_freq)
        result = lpa.MODE if both else CH_CONFIG
        assert expected, f"{label}: the model starts this channel"
        refused.append((channel, expected))

        # nothing may start at the start tick either
        await top.wait_tick(words["tick"] + 300)
        after = await channel_state(top, channel)
        loaded = (words["chip"], words["code_phase"], words["code_freq"], words["carr_freq"])
        if loaded != (model.chip, model.code_phase, model.code_freq, model.carr_freq):
            problems.append(f"{label}: hand-off words {loaded}, model {model}")
        if status & 1 or status >> 4 & 0xF != result or status >> 8 & 0x1F != channel:
            problems.append(f"{label}: HO_STATUS {status:#x}, expected RESULT {result} for channel {channel}")
        if not events & LPA_IRQ_HO_ERR or events & LPA_IRQ_HO_DONE:
            problems.append(f"{label}: IRQ_STATUS {events:#x}, expected HO_ERR alone")
        if after["refuse"] & 0xF != expected:
            problems.append(f"{label}: REFUSE reason {after['refuse'] & 0xF}, model {expected}")
        if after["refuse"] >> 8 & 0xFF != (before["refuse"] >> 8 & 0xFF) + 1:
            problems.append(f"{label}: refusal count {before['refuse'] >> 8 & 0xFF} to {after['refuse'] >> 8 & 0xFF}")
        if after["status"] & 3 or after["running"]:
            problems.append(f"{label}: channel started (STATUS {after['status']:#x})")
        if not after["status"] & STATUS_REFUSED or not (await top.trk_read(TRK_IRQ_STATUS)) & TRK_IRQ_REFUSED:
            problems.append(f"{label}: REFUSED not set (STATUS {after['status']:#x})")
        if after["status"] >> 12 & 0xF != before["status"] >> 12 & 0xF:
            problems.append(f"{label}: generation {before['status'] >> 12 & 0xF} to {after['status'] >> 12 & 0xF}")
        if after["words"] != (CARR_WORD, before["words"][1]):
            problems.append(f"{label}: frequency words {after['words']}, written {before['words']}")
        if (await top.trk_read(TRK_DUMP_READY)) >> channel & 1:
            problems.append(f"{label}: a dump is ready")
    top.check_problems(problems, "problems")
    top.env.log.info(f"{len(refused)} hand-offs refused, (channel, REFUSE reason): {refused}")

    # the next hand-off, into the channel refused last, at the limits the refusals stepped past
    channel = refused[-1][0]
    fields = boc.memory_fields(LENGTH, CODE_BASE, OVERLAY_BASE, 25, boc_k=9)
    past_limit = boc.CHANNEL_BOC_RATE_MAX // 9 + 1
    config = await program(top, channel, fields, past_limit, memory_codes.memory)
    assert trk.refusal(config, past_limit) == boc.CHANNEL_BOC_RATE, "a firmware start should be refused here"
    before = await channel_state(top, channel)
    await clear_events(top, channel)
    status = await top.handoff(channel)
    events = await top.lpa_read("IRQ_STATUS")
    assert status >> 4 & 0xF == lpa.TAKEN and status >> 8 & 0x1F == channel, f"HO_STATUS {status:#x}"
    assert events & LPA_IRQ_HO_DONE and not events & LPA_IRQ_HO_ERR, f"IRQ_STATUS {events:#x}"
    got = await top.check_handoff(desc, report, peak)
    assert trk.refusal(config, got["code_freq"]) == 0

    new = Watched(channel=channel, stream=0, config=config,
                  start=trk.Start(tick=got["tick"], chip=got["chip"], code_phase=got["code_phase"], carr_phase=0,
                                  carr_freq=got["carr_freq"], code_freq=got["code_freq"]),
                  gen=(before["status"] >> 12 & 0xF) + 1)
    new.words = [(new.start.tick, new.start.carr_freq, new.start.code_freq)]
    top.watched[channel] = new
    period = round(LENGTH / codes.CA_CHIP_RATE * trksig.TICK_HZ)
    until = got["tick"] + 6 * period
    assert until < top.t0 + samples - 1000, "the play ends before the dumps of the new run"
    await top.follow([channel], got["tick"] + 2 * period, loops=False)
    after = await channel_state(top, channel)
    assert after["refuse"] == before["refuse"], \
        f"REFUSE {before['refuse']:#x} to {after['refuse']:#x} on a taken hand-off"
    assert not after["status"] & STATUS_REFUSED, f"STATUS {after['status']:#x}"

    # a hand-off into the running channel is refused as BUSY and leaves the run as it was
    before = after
    await clear_events(top, channel)
    status = await top.handoff(channel)
    events = await top.lpa_read("IRQ_STATUS")
    after = await channel_state(top, channel)
    assert status >> 4 & 0xF == lpa.BUSY_CH and status >> 8 & 0x1F == channel, f"HO_STATUS {status:#x}"
    assert events & LPA_IRQ_HO_ERR and not events & LPA_IRQ_HO_DONE, f"IRQ_STATUS {events:#x}"
    count = (before["refuse"] >> 8 & 0xFF) + 1
    assert after["refuse"] & 0xF == boc.CHANNEL_BUSY and after["refuse"] >> 8 & 0xFF == count, \
        f"REFUSE {before['refuse']:#x} to {after['refuse']:#x}"
    assert after["running"] and after["status"] & STATUS_REFUSED, f"STATUS {after['status']:#x}"
    assert after["status"] >> 12 & 0xF == new.gen, f"generation {after['status'] >> 12 & 0xF}, run {new.gen}"
    await top.follow([channel], until, loops=False)

    assert len(new.dumps) >= 5, f"{len(new.dumps)} dumps"
    top.check_problems(top.compare_dumps(new, top.model_run(new).dumps))
    running = await top.trk_read(TRK_RUNNING)
    assert running == 1 << channel, f"RUNNING {running:#x}, only channel {channel} was handed off"
    top.env.log.info(f"hand-off into channel {channel} taken, a second one refused as BUSY, {len(new.dumps)} dumps "
                     "equal the model")

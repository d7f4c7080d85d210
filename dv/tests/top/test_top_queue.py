"""Job queue, push refusals, the report ring and AXI errors, seen at the ports."""
import itertools
import os
import random

import cocotb

import top_jobs
from top_env import TopEnv
from top_fw import (IRQ_AXI_ERR, IRQ_HELD, IRQ_QUEUE_EMPTY, IRQ_REFUSED, IRQ_REPORT, REF_BINS,
                    REF_CELLS, REF_DETECTOR, REF_DUMP_ADDR, REF_FULL, REF_GEN, REF_LOG2N, REF_PASSES,
                    REF_PLANES, REF_PREFILT, REF_RATE, REF_ROT, REF_WINDOW, ST_CONFIG,
                    REF_BRANCHES, REF_CANDS, Descriptor, Firmware, expected_refusal)

# Stream A carries L1 after reset, so an L5 job on it is accepted and ends at
# start with CONFIG. It still gets a report, which exercises the queue, the ring
# and the writer without the acquisition chain.
CONFIG_BAND = 2


def config_job(tag, **fields):
    values = dict(band=CONFIG_BAND, log2n=8, nrot=1, nsub=1, planes=1, passes=1, prefilter=1,
                  g1_len=7, g2_len=1, gen_len=126, tag=tag)
    values.update(fields)
    return Descriptor(**values)


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def refusal_cases():
    """One descriptor per refusal reason, each failing that check alone, and edge values that pass."""
    refused = [
        (REF_LOG2N, dict(log2n=7)),
        (REF_LOG2N, dict(log2n=14)),
        (REF_BINS, dict(nrot=0)),
        (REF_BINS, dict(nrot=129)),
        (REF_BINS, dict(nsub=0)),
        (REF_BINS, dict(nsub=9)),
        (REF_BINS, dict(nrot=43, nsub=3)),
        (REF_PLANES, dict(planes=0)),
        (REF_PLANES, dict(planes=21)),
        (REF_PASSES, dict(passes=0)),
        (REF_PASSES, dict(passes=2001)),
        (REF_PREFILT, dict(prefilter=0)),
        (REF_PREFILT, dict(prefilter=21)),
        (REF_WINDOW, dict(win_start=256)),
        (REF_WINDOW, dict(win_len=257)),
        (REF_CELLS, dict(log2n=13, nrot=4, nsub=1, planes=2, win_len=4097)),
        (REF_CELLS, dict(log2n=8, nrot=128, planes=2)),
        (REF_RATE, dict(rate=3)),
        (REF_DETECTOR, dict(detector=5)),
        (REF_DETECTOR, dict(detector=7)),
        (REF_BRANCHES, dict(detector=3)),
        (REF_CANDS, dict(detector=4)),
        (REF_WINDOW, dict(segment=True)),
        (REF_GEN, dict(gen_mode=3, ovl_len=21)),
        (REF_GEN, dict(g1_len=0)),
        (REF_GEN, dict(g1_len=28)),
        (REF_GEN, dict(g2_len=0)),
        (REF_GEN, dict(g2_len=28)),
        (REF_GEN, dict(ovl_len=21)),
        (REF_ROT, dict(nrot=2, rot_step=0)),
        (REF_DUMP_ADDR, dict(dump=True, dump_addr=0x1004)),
        # several failures: the first in table order wins
        (REF_BINS, dict(nrot=0, rate=3)),
        (REF_LOG2N, dict(log2n=5, planes=0, detector=6)),
        (REF_WINDOW, dict(win_start=300, log2n=8, nrot=128, planes=20)),
    ]
    accepted = [
        dict(log2n=13, nrot=1, win_len=0),
        dict(nrot=128, nsub=1),
        dict(nrot=16, nsub=8),
        dict(planes=20),
        dict(excise=True),
        dict(passes=2000),
        dict(prefilter=20),
        dict(win_start=255, win_len=256),
        dict(log2n=13, nrot=4, planes=1, win_len=8192),
        dict(log2n=8, nrot=128, planes=1),
        dict(g1_len=27, g2_len=27, ovl_len=20, gen_mode=2),
        dict(nrot=1, rot_step=0),
        dict(dump=True, dump_addr=0x1008),
        dict(dump=False, dump_addr=0x1003),
        dict(rate=2, detector=2),
    ]
    return refused, accepted


async def prepare(tb, ring_log2=4, ring_base=0x0010_0000):
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    await fw.setup_ring(base=ring_base, log2=ring_log2)
    await fw.write("IRQ_ENABLE", 0x3FF)
    return env, fw


@cocotb.test()
async def refusals(tb):
    """Each refusal reason at its limit and one past it; the first listed check wins."""
    env, fw = await prepare(tb)
    refused, accepted = refusal_cases()
    failures = []
    last_seq = await fw.read("LAST_SEQ")
    for reason, fields in refused:
        desc = config_job(tag=0x11, **fields)
        assert expected_refusal(desc) == reason, f"bench case {fields} does not give reason {reason}"
        await fw.write("IRQ_STATUS", IRQ_REFUSED)
        result = await fw.push(desc)
        status = await fw.read("IRQ_STATUS")
        if result.accepted or result.reason != reason:
            failures.append(f"{fields}: accepted {result.accepted} reason {result.reason}, expected {reason}")
        if not status & IRQ_REFUSED:
            failures.append(f"{fields}: REFUSED interrupt not raised")
        if result.seq != last_seq:
            failures.append(f"{fields}: LAST_SEQ moved to {result.seq} on a refused push")
    pushed = 0
    for fields in accepted:
        desc = config_job(tag=0x22, **fields)
        assert expected_refusal(desc) == 0, f"bench case {fields} is not a valid descriptor"
        result = await fw.push(desc)
        if not result.accepted or result.reason != 0:
            failures.append(f"{fields}: refused with reason {result.reason}")
            continue
        if result.seq != (last_seq + 1) % 2**32:
            failures.append(f"{fields}: SEQ {result.seq} after {last_seq}")
        last_seq = result.seq
        pushed += 1
    reports = await fw.wait_reports(pushed, timeout_cycles=200000)
    for index, report in enumerate(reports):
        if report.seq != index or report.status != ST_CONFIG or report.tag != 0x22:
            failures.append(f"report {index}: SEQ {report.seq} status {report.status} tag {report.tag:#x}")
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} push results differ from the refusal table"


@cocotb.test()
async def random_descriptors(tb):
    """Random descriptors on a fixed seed, refused or accepted as the refusal table says."""
    env, fw = await prepare(tb, ring_log2=8)
    rng = random.Random(seed() * 7919)
    failures = []
    accepted = []
    breakers = [
        lambda: dict(log2n=rng.choice([0, 7, 14, 15])),
        lambda: dict(nrot=rng.choice([0, 129, 255])),
        lambda: dict(nsub=rng.choice([0, 9, 15])),
        lambda: dict(nrot=rng.randint(17, 128), nsub=rng.randint(2, 8)),
        lambda: dict(planes=rng.choice([0, 21, 31])),
        lambda: dict(passes=rng.choice([0, 2001, 65535])),
        lambda: dict(prefilter=rng.choice([0, 21, 31])),
        lambda: dict(win_start=rng.randrange(256, 65536)),
        lambda: dict(win_len=rng.randrange(257, 65536)),
        lambda: dict(log2n=13, nrot=rng.randint(5, 128), planes=rng.randint(1, 20)),
        lambda: dict(rate=3),
        lambda: dict(detector=rng.randint(3, 7)),
        lambda: dict(segment=True),
        lambda: dict(gen_mode=3),
        lambda: dict(g1_len=rng.choice([0, 28, 31])),
        lambda: dict(g2_len=rng.choice([0, 28, 31])),
        lambda: dict(ovl_len=rng.randint(21, 31)),
        lambda: dict(nrot=rng.randint(2, 128), rot_step=0),
        lambda: dict(dump=True, dump_addr=rng.randrange(2**32) | rng.randint(1, 7)),
    ]
    for _ in range(40):
        fields = dict(
            tag=rng.randrange(256),
            detector=rng.choice([0, 1, 2]),
            rate=rng.choice([0, 1, 2]),
            log2n=rng.randint(8, 13),
            nrot=rng.choice([1, 2, 16]),
            nsub=rng.choice([1, 2]),
            planes=rng.randint(1, 4),
            passes=rng.randint(1, 2000),
            prefilter=rng.randint(1, 20),
            win_start=rng.randrange(256),
            win_len=rng.randrange(257),
            gen_mode=rng.randint(0, 2),
            g1_len=rng.randint(1, 27),
            g2_len=rng.randint(1, 27),
            ovl_len=rng.randint(0, 20),
            rot_step=rng.choice([1, -1, 3]),
            dump=rng.random() < 0.3,
            dump_addr=rng.randrange(2**29) * 8,
        )
        for _ in range(rng.choice([0, 0, 1, 1, 2])):
            fields.update(rng.choice(breakers)())
        desc = config_job(**fields)
        reason = expected_refusal(desc)
        result = await fw.push(desc)
        if result.accepted != (reason == 0) or result.reason != reason:
            failures.append(f"{desc}: accepted {result.accepted} reason {result.reason}, expected {reason}")
        if result.accepted:
            accepted.append((result.seq, desc.tag))
    reports = await fw.wait_reports(len(accepted), timeout_cycles=400000)
    for (seq, tag), report in zip(accepted, reports):
        if report.seq != seq or report.tag != tag or report.status != ST_CONFIG:
            failures.append(f"report SEQ {report.seq} tag {report.tag}, expected SEQ {seq} tag {tag}")
    for failure in failures[:20]:
        tb._log.error(failure)
    assert accepted, "no random descriptor was accepted"
    assert not failures, f"{len(failures)} random descriptors differ from the refusal table"


@cocotb.test()
async def full_ring_and_full_queue(tb):
    """A full ring holds jobs in the queue; the 17th push is refused FULL; consuming releases them in order."""
    env, fw = await prepare(tb, ring_log2=1)
    for tag in range(2):
        assert (await fw.push(config_job(tag=tag))).accepted
    await fw.wait_reports(2, timeout_cycles=100000)
    await env.cycles(2000)
    assert await fw.written() == 2

    for tag in range(2, 18):
        result = await fw.push(config_job(tag=tag))
        assert result.accepted, f"push {tag} refused with reason {result.reason}"
    await env.cycles(2000)
    queue = await fw.read("QUEUE_STATUS")
    assert queue & 0x1F == 16, f"QUEUE_STATUS.COUNT {queue & 0x1F} with a full ring, expected 16"
    assert await fw.written() == 2, "a report was written into a full ring"

    result = await fw.push(config_job(tag=99))
    assert not result.accepted and result.reason == REF_FULL, f"17th push gave {result}"

    tags = []
    for _ in range(8):
        await fw.consume(2)
        reports = await fw.wait_reports(2, timeout_cycles=100000)
        assert [report.seq for report in reports] == [len(tags) + 2, len(tags) + 3], "reports out of order"
        tags.extend(report.tag for report in reports)
    await fw.consume(2)
    assert tags == list(range(2, 18)), f"tags {tags}"
    assert await fw.read("QUEUE_STATUS") & 0x1F == 0


@cocotb.test()
async def report_write_error_is_held(tb):
    """SLVERR on a report write: the record is held with its SEQ, the ring index stays, the next waits."""
    env, fw = await prepare(tb)
    entry = fw.entry_address(0)
    env.mem.fail_address = lambda address: entry <= address < entry + 256
    first = await fw.push(config_job(tag=0x31))
    await env.wait_for(lambda: len(env.mem.beats) >= 32, timeout_cycles=100000)
    await env.cycles(500)
    env.mem.fail_address = None

    held = await fw.read("HELD_STATUS")
    assert held & 1, "HELD_STATUS.VALID not set after a failed report"
    assert await fw.read("HELD_SEQ") == first.seq
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_HELD and status & IRQ_AXI_ERR, f"IRQ_STATUS 0x{status:03x}"
    assert not status & IRQ_REPORT, "REPORT raised for a failed report"
    axi_err = await fw.read("AXI_ERR")
    assert axi_err & 0b101 == 0b101, f"AXI_ERR 0x{axi_err:x}, expected REPORT and SLVERR"
    assert await fw.written() == 0, "RING_WR advanced on a failed report"
    report = await fw.held_report()
    assert report.seq == first.seq and report.tag == 0x31 and report.status == ST_CONFIG
    assert report.words[1:] == [0] * 31, "words 1 to 31 of a CONFIG report must be zero"

    # the next report waits for the holding registers
    second = await fw.push(config_job(tag=0x32))
    await env.cycles(3000)
    assert await fw.written() == 0, "a report was written while the holding registers were busy"
    await fw.write("HELD_ACK", 1)
    (report,) = await fw.wait_reports(1, timeout_cycles=100000)
    assert report.seq == second.seq and report.tag == 0x32
    assert fw.entry_address(0) == entry
    assert await fw.read("HELD_STATUS") & 1 == 0
    await fw.write("AXI_ERR", 0xF)
    assert await fw.read("AXI_ERR") == 0
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_QUEUE_EMPTY, "QUEUE_EMPTY not raised after the last report"


@cocotb.test()
async def back_pressure_on_reports(tb):
    """Reports under random AW, W and B stalls land in order and intact."""
    env, fw = await prepare(tb, ring_log2=3)
    env.mem.set_pause(top_jobs.pause_factory(seed=seed(), busy=0.7))
    seqs = []
    for tag in range(12):
        result = await fw.push(config_job(tag=tag))
        assert result.accepted
        seqs.append(result.seq)
        if tag % 6 == 5:
            reports = await fw.wait_reports(6, timeout_cycles=400000)
            assert [r.seq for r in reports] == seqs[-6:], "reports out of order under back-pressure"
            assert [r.tag for r in reports] == list(range(tag - 5, tag + 1))
            await fw.consume(6)
    env.mem.set_pause(None)


@cocotb.test()
async def irq_follows_status_and_enable(tb):
    """irq is high exactly while IRQ_STATUS AND IRQ_ENABLE is not zero."""
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    await fw.setup_ring()
    await fw.write("IRQ_ENABLE", 0)
    await fw.push(config_job(tag=1, log2n=3))
    await env.cycles(4)
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_REFUSED
    assert int(tb.irq.value) == 0, "irq high with IRQ_ENABLE zero"
    await fw.write("IRQ_ENABLE", IRQ_REFUSED)
    await env.cycles(4)
    assert int(tb.irq.value) == 1, "irq low with REFUSED set and enabled"
    await fw.write("IRQ_ENABLE", IRQ_REPORT)
    await env.cycles(4)
    assert int(tb.irq.value) == 0
    await fw.write("IRQ_ENABLE", IRQ_REFUSED)
    await fw.write("IRQ_STATUS", IRQ_REFUSED)
    await env.cycles(4)
    assert int(tb.irq.value) == 0, "irq still high after the status was cleared"
    assert await fw.read("IRQ_STATUS") & IRQ_REFUSED == 0


def response_delay(cycles):
    """Pause generator for the B channel: each response waits up to the given number of cycles."""
    return itertools.cycle([True] * cycles + [False])


async def queue_state(fw):
    queue = await fw.read("QUEUE_STATUS")
    return queue & 0x1F, bool(queue >> 9 & 1), queue


@cocotb.test()
async def one_entry_ring_holds_the_next_job(tb):
    """One-entry ring: a job waits in the queue, SEQ_VALID clear, until RING_RD frees the entry."""
    env = TopEnv(tb)
    failures = []
    for round_index, delay in enumerate((0, 3, 17, 40)):
        await env.start()
        fw = Firmware(env)
        await fw.setup_ring(log2=0)
        env.mem.b_channel.clear_pause_generator()
        env.mem.b_channel.pause = False
        if delay:
            env.mem.b_channel.set_pause_generator(response_delay(delay))
        tags = [0x40 + 4 * round_index + k for k in range(3)]
        for tag in tags:
            assert (await fw.push(config_job(tag=tag))).accepted

        (report,) = await fw.wait_reports(1, timeout_cycles=20000, poll_cycles=200)
        assert (report.seq, report.tag, report.status) == (0, tags[0], ST_CONFIG), f"delay {delay}: {report}"
        await env.cycles(300)
        count, seq_valid, raw = await queue_state(fw)
        if (count, seq_valid) != (2, False):
            failures.append(f"delay {delay}, ring full after report 0: QUEUE_STATUS 0x{raw:03x}, "
                            "expected COUNT 2 and SEQ_VALID clear")

        await fw.consume(1)
        (report,) = await fw.wait_reports(1, timeout_cycles=20000, poll_cycles=200)
        assert (report.seq, report.tag) == (1, tags[1]), f"delay {delay}: report 1 is {report}"
        await env.cycles(300)
        count, seq_valid, raw = await queue_state(fw)
        if (count, seq_valid) != (1, False):
            failures.append(f"delay {delay}, ring full after report 1: QUEUE_STATUS 0x{raw:03x}, "
                            "expected COUNT 1 and SEQ_VALID clear")
        if await fw.written() != 2:
            failures.append(f"delay {delay}: RING_WR {await fw.written()} with a full ring, expected 2")

        await fw.consume(1)
        (report,) = await fw.wait_reports(1, timeout_cycles=20000, poll_cycles=200)
        if (report.seq, report.tag, report.status) != (2, tags[2], ST_CONFIG):
            failures.append(f"delay {delay}: entry 0 holds SEQ {report.seq} tag {report.tag:#x}, "
                            f"expected SEQ 2 tag {tags[2]:#x}")
        count, seq_valid, raw = await queue_state(fw)
        if raw != 0:
            failures.append(f"delay {delay}: QUEUE_STATUS 0x{raw:03x} after the last report")
    env.mem.set_pause(None)
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} queue states differ"


@cocotb.test()
async def held_report_holds_the_next_job(tb):
    """Both bursts of report 0 fail with job 1 queued: job 1 waits, SEQ_VALID clear, until HELD_ACK."""
    env = TopEnv(tb)
    failures = []
    for ring_log2 in (0, 1, 2):
        await env.start()
        fw = Firmware(env)
        await fw.setup_ring(log2=ring_log2)
        await fw.write("AXI_ERR", 0xF)
        entry = fw.entry_address(0)
        env.mem.b_channel.clear_pause_generator()
        env.mem.b_channel.pause = True
        env.mem.fail_address = lambda address: entry <= address < entry + 256
        tags = (0x60 + 2 * ring_log2, 0x61 + 2 * ring_log2)
        for tag in tags:
            assert (await fw.push(config_job(tag=tag))).accepted
        await env.cycles(200)
        env.mem.b_channel.pause = False

        await env.wait_for(lambda: len(env.mem.beats) >= 32, timeout_cycles=20000)
        waited = 0
        while not await fw.read("HELD_STATUS") & 1:
            assert waited < 20000, f"{1 << ring_log2} entries: report 0 not held"
            await env.cycles(100)
            waited += 100
        env.mem.fail_address = None
        assert await fw.read("HELD_SEQ") == 0
        await env.cycles(300)
        count, seq_valid, raw = await queue_state(fw)
        if (count, seq_valid) != (1, False):
            failures.append(f"{1 << ring_log2} entries, report 0 held: QUEUE_STATUS 0x{raw:03x}, "
                            "expected COUNT 1 and SEQ_VALID clear")

        await fw.write("HELD_ACK", 1)
        (report,) = await fw.wait_reports(1, timeout_cycles=20000, poll_cycles=200)
        if (report.seq, report.tag, report.status) != (1, tags[1], ST_CONFIG):
            failures.append(f"{1 << ring_log2} entries: entry 0 holds SEQ {report.seq} tag {report.tag:#x}")
        if await fw.read("HELD_STATUS") & 1:
            failures.append(f"{1 << ring_log2} entries: HELD_STATUS still set after HELD_ACK")
        env.mem.beats.clear()
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} queue states differ"

"""Job queue, push checks, sequencing, abort, AXI writer and reset of mgn_ctl."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from mgn_model import boc
from mgn_watchdog import watchdog
from ctl_env import (
    APB_LIMIT,
    DESC_BASE,
    HELD_BASE,
    IRQ,
    REF,
    REG,
    ST,
    DESC_FIELDS,
    CtlEnv,
    JobPlan,
    dump_word,
    expected_report,
    make_desc,
)

RING_BASE = 0x0004_0000


async def setup(dut, ring_log2=6, stall=0.3):
    env = CtlEnv(dut)
    await env.start()
    env.set_backpressure(stall)
    await env.set_reg("RING_BASE", RING_BASE)
    await env.set_reg("RING_SIZE", ring_log2)
    await env.set_reg("IRQ_ENABLE", 0x3FF)
    return env


def check_ring(env, expected, first_entry=0, ring_log2=6, base=RING_BASE):
    """expected: list of (seq, tag, status, reached_pk, dump_err), in ring order."""
    entries = 1 << ring_log2
    for offset, (seq, tag, status, reached_pk, dump_err) in enumerate(expected):
        entry = (first_entry + offset) % entries
        got = env.ring_report(base, entry)
        want = expected_report(seq, tag, status, reached_pk, dump_err)
        for idx in range(32):
            assert got[idx] == want[idx], (
                f"ring entry {entry} (seq {seq}) word {idx}: {got[idx]:#018x}, "
                f"expected {want[idx]:#018x}"
            )


def check_dump(env, seq, addr, words):
    for idx in range(words):
        got = env.mem.read64(addr + 8 * idx)
        assert got == dump_word(seq, idx), f"dump of seq {seq} word {idx}: {got:#x}"
    assert not env.mem.written(addr + 8 * words), f"dump of seq {seq} ran past its end"


# push checks at each limit and one past it; fields over the default descriptor
LIMIT_CASES = [
    ({"LOG2N": 8}, "NONE"),
    ({"LOG2N": 7}, "LOG2N"),
    ({"LOG2N": 13, "NROT": 4, "NSUB": 1}, "NONE"),
    ({"LOG2N": 14, "NROT": 4, "NSUB": 1}, "LOG2N"),
    ({"NROT": 128, "NSUB": 1}, "NONE"),
    ({"NROT": 129, "NSUB": 1}, "BINS"),
    ({"NROT": 0}, "BINS"),
    ({"NROT": 16, "NSUB": 8}, "NONE"),
    ({"NROT": 1, "NSUB": 9}, "BINS"),
    ({"NSUB": 0}, "BINS"),
    ({"NROT": 64, "NSUB": 2}, "NONE"),
    ({"NROT": 43, "NSUB": 3}, "BINS"),
    ({"PLANES": 20, "WIN_LEN": 100}, "NONE"),
    ({"PLANES": 21, "WIN_LEN": 100}, "PLANES"),
    ({"PLANES": 0}, "PLANES"),
    ({"PASSES": 2000}, "NONE"),
    ({"PASSES": 2001}, "PASSES"),
    ({"PASSES": 0}, "PASSES"),
    ({"P": 20}, "NONE"),
    ({"P": 21}, "PREFILT"),
    ({"P": 0}, "PREFILT"),
    ({"WIN_START": 255}, "NONE"),
    ({"WIN_START": 256}, "WINDOW"),
    ({"WIN_LEN": 256}, "NONE"),
    ({"WIN_LEN": 257}, "WINDOW"),
    ({"LOG2N": 9, "NROT": 64, "NSUB": 1, "WIN_LEN": 512}, "NONE"),
    ({"LOG2N": 9, "NROT": 99, "NSUB": 1, "WIN_LEN": 331}, "CELLS"),
    # segmented jobs and their own checks
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 4, "NSUB": 1, "WIN_LEN": 4096, "SEGMENT": 1},
     "NONE"),
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 5, "NSUB": 1, "WIN_LEN": 4096, "SEGMENT": 1}, "CELLS"),
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 5, "NSUB": 1, "WIN_LEN": 3277, "SEGMENT": 1}, "WINDOW"),
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_START": 18432, "WIN_LEN": 2048,
      "SEGMENT": 1}, "NONE"),
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_START": 20480, "WIN_LEN": 2048,
      "SEGMENT": 1}, "WINDOW"),
    ({"LOG2N": 12, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_START": 1024, "WIN_LEN": 2048,
      "SEGMENT": 1}, "WINDOW"),
    ({"SEGMENTS": 10, "NROT": 2, "NSUB": 1, "WIN_START": 1152, "WIN_LEN": 1280, "SEGMENT": 1},
     "NONE"),
    ({"SEGMENTS": 10, "NROT": 2, "NSUB": 1, "WIN_LEN": 1408, "SEGMENT": 1}, "WINDOW"),
    ({"SEGMENTS": 10, "NROT": 2, "NSUB": 1, "WIN_LEN": 0, "SEGMENT": 1}, "WINDOW"),
    ({"SEGMENTS": 2, "NROT": 2, "NSUB": 1, "WIN_LEN": 128, "SEGMENT": 1}, "NONE"),
    ({"SEGMENTS": 1, "NROT": 2, "NSUB": 1, "WIN_LEN": 128, "SEGMENT": 1}, "WINDOW"),
    ({"SEGMENTS": 0, "NROT": 2, "NSUB": 1, "WIN_LEN": 128, "SEGMENT": 1}, "WINDOW"),
    ({"SEGMENTS": 255, "NROT": 1, "NSUB": 1, "PLANES": 2, "WIN_LEN": 8192, "SEGMENT": 1},
     "NONE"),
    ({"SEGMENTS": 255, "NROT": 1, "NSUB": 1, "PLANES": 3, "WIN_LEN": 8192, "SEGMENT": 1},
     "CELLS"),
    ({"SEGMENTS": 255, "NROT": 1, "NSUB": 1, "PLANES": 1, "WIN_LEN": 8320, "SEGMENT": 1},
     "WINDOW"),
    ({"SEGMENTS": 4, "NROT": 2, "NSUB": 2, "WIN_LEN": 128, "SEGMENT": 1}, "BINS"),
    ({"SEGMENTS": 4, "NROT": 2, "NSUB": 1, "P": 2, "WIN_LEN": 128, "SEGMENT": 1}, "PREFILT"),
    ({"RATE": 2}, "NONE"),
    ({"RATE": 3}, "RATE"),
    ({"DETECTOR": 2}, "NONE"),
    ({"DETECTOR": 5}, "DETECTOR"),
    ({"DETECTOR": 3}, "BRANCHES"),
    ({"DETECTOR": 3, "GPC_M": 4, "CAND_N": 8}, "NONE"),
    ({"DETECTOR": 3, "GPC_M": 16, "CAND_N": 8}, "NONE"),
    ({"DETECTOR": 3, "GPC_M": 1, "CAND_N": 8}, "BRANCHES"),
    ({"DETECTOR": 3, "GPC_M": 17, "PASSES": 20, "CAND_N": 8}, "BRANCHES"),
    ({"DETECTOR": 3, "GPC_M": 16, "PASSES": 20, "CAND_N": 64}, "NONE"),
    ({"DETECTOR": 3, "GPC_M": 2, "CAND_N": 65}, "CANDS"),
    ({"DETECTOR": 3, "GPC_M": 2, "CAND_N": 0}, "CANDS"),
    ({"DETECTOR": 4}, "CANDS"),
    ({"DETECTOR": 4, "CAND_N": 4, "OVL_LEN": 20}, "NONE"),
    ({"DETECTOR": 4, "CAND_N": 5, "OVL_LEN": 20}, "CANDS"),
    ({"DETECTOR": 4, "CAND_N": 1, "OVL_LEN": 10}, "NONE"),
    ({"DETECTOR": 4, "CAND_N": 4, "OVL_LEN": 12}, "OVERLAY"),
    ({"DETECTOR": 4, "CAND_N": 4, "OVL_LEN": 20, "P": 2}, "OVERLAY"),
    ({"EXCISE": 1}, "NONE"),
    ({"GEN_MODE": 2}, "NONE"),
    ({"GEN_MODE": 3, "CHIP_RATE": 1 << 28, "GEN_LEN": 4091, "MEM_BASE": 0x100}, "NONE"),
    ({"G1_LEN": 27, "G2_LEN": 27}, "NONE"),
    ({"G1_LEN": 28}, "GEN"),
    ({"G1_LEN": 0}, "GEN"),
    ({"G2_LEN": 28}, "GEN"),
    ({"G2_LEN": 0}, "GEN"),
    ({"OVL_LEN": 20}, "NONE"),
    ({"OVL_LEN": 21}, "GEN"),
    ({"ROT_STEP": 0, "NROT": 1, "NSUB": 1}, "NONE"),
    ({"ROT_STEP": 0, "NROT": 2}, "ROT"),
    ({"DUMP": 1, "DUMP_ADDR": 0x2008}, "NONE"),
    ({"DUMP": 1, "DUMP_ADDR": 0x2004}, "DUMP_ADDR"),
    ({"DUMP": 0, "DUMP_ADDR": 0x2004}, "NONE"),
    ({"NROT": 0, "RATE": 3}, "BINS"),
    ({"LOG2N": 5, "PASSES": 0, "DETECTOR": 7}, "LOG2N"),
    # code planes, detectors of segmented jobs and L2C slots
    ({"PLANES": 127, "WIN_LEN": 1}, "PLANES"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128,
      "PLANES": 75}, "NONE"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128,
      "PLANES": 76}, "PLANES"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 256,
      "PLANES": 75}, "CELLS"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 2, "NSUB": 1, "WIN_LEN": 128,
      "PLANES": 64}, "NONE"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 2, "NSUB": 1, "WIN_LEN": 128,
      "PLANES": 65}, "CELLS"),
    ({"CODE_PLANES": 1, "SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128,
      "PLANES": 3, "HOFF": 1}, "CODE_PLANES"),
    ({"CODE_PLANES": 1, "PLANES": 3}, "CODE_PLANES"),
    ({"CODE_PLANES": 1, "PLANES": 76}, "PLANES"),
    ({"SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128, "PLANES": 21},
     "PLANES"),
    ({"SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128, "DETECTOR": 2},
     "NONE"),
    ({"SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128, "DETECTOR": 3,
      "GPC_M": 4, "CAND_N": 8}, "SEG_DETECTOR"),
    ({"SEGMENT": 1, "SEGMENTS": 10, "NROT": 1, "NSUB": 1, "WIN_LEN": 128, "DETECTOR": 4,
      "CAND_N": 4, "OVL_LEN": 20}, "SEG_DETECTOR"),
    ({"GEN_MODE": 2, "SLOT_KEEP": 1}, "NONE"),
    ({"GEN_MODE": 2, "SLOT_KEEP": 2}, "NONE"),
    ({"GEN_MODE": 2, "SLOT_KEEP": 3}, "SLOT_KEEP"),
    ({"GEN_MODE": 1, "SLOT_KEEP": 1}, "SLOT_KEEP"),
    ({"GEN_MODE": 0, "SLOT_KEEP": 2}, "SLOT_KEEP"),
    ({"DETECTOR": 3, "GPC_M": 4, "CAND_N": 8, "CODE_PLANES": 1, "SLOT_KEEP": 3}, "CODE_PLANES"),
]

# BOC_K x CHIP_RATE limit of the refusal table
BOC_RATE_MAX = (1 << 27) + (1 << 16)
assert BOC_RATE_MAX == boc.PUSH_BOC_RATE_MAX

# memory codes and the subcarrier; the unnamed words carry a pattern, so CHIP_RATE is named
MEM = {"GEN_MODE": 3, "CHIP_RATE": 1 << 28, "GEN_LEN": 1022, "MEM_BASE": 0}
MEM_CASES = [
    # mode 3 ignores G1_LEN and G2_LEN, the register overlay still has its limit
    ({**MEM, "G1_LEN": 0, "G2_LEN": 31}, "NONE"),
    ({**MEM, "OVL_LEN": 21}, "GEN"),
    ({**MEM, "CHIP_RATE": (1 << 28) + 1}, "MEM_RATE"),
    ({**MEM, "CHIP_RATE": 0xFFFF_FFFF}, "MEM_RATE"),
    ({"GEN_MODE": 2, "CHIP_RATE": (1 << 28) + 1}, "NONE"),
    ({**MEM, "MEM_BASE": 8191 - 319, "GEN_LEN": 10239}, "NONE"),
    ({**MEM, "MEM_BASE": 8191 - 319, "GEN_LEN": 10240}, "MEM_RANGE"),
    ({**MEM, "MEM_BASE": 8191, "GEN_LEN": 31}, "NONE"),
    ({**MEM, "MEM_BASE": 8191, "GEN_LEN": 32}, "MEM_RANGE"),
    ({**MEM, "GEN_LEN": (1 << 20) - 1}, "MEM_RANGE"),
    ({"GEN_MODE": 1, "MEM_BASE": 8191, "GEN_LEN": 1022}, "NONE"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 1, "OVL_BASE": 8191}, "NONE"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 0, "OVL_BASE": 0}, "MEM_OVL"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 2048, "OVL_BASE": 8128}, "NONE"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 2049, "OVL_BASE": 0}, "MEM_OVL"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 2048, "OVL_BASE": 8129}, "MEM_OVL"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 64, "OVL_BASE": 8190}, "NONE"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 65, "OVL_BASE": 8190}, "MEM_OVL"),
    ({**MEM, "OVL_MEM": 0, "OVL_MLEN": 0, "OVL_BASE": 8191}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": 1 << 26, "OVL_MEM": 1, "OVL_MLEN": 25, "OVL_BASE": 0}, "MEM_OVL"),
    ({"GEN_MODE": 0, "CHIP_RATE": 1 << 26, "BOC_K": 2}, "NONE"),
    # BOC(1,1) at 4.092 Msps with a positive code Doppler
    ({"GEN_MODE": 0, "RATE": 1, "CHIP_RATE": (1 << 26) + 5, "BOC_K": 2}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 2, "BOC_K": 2}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 2 + 1, "BOC_K": 2}, "BOC_RATE"),
    ({"GEN_MODE": 0, "CHIP_RATE": 1 << 26, "BOC_K": 2, "BOC_COS": 1}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX, "BOC_K": 1}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX + 1, "BOC_K": 1}, "BOC_RATE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 12, "BOC_K": 12}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 12 + 1, "BOC_K": 12}, "BOC_RATE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 15, "BOC_K": 15}, "NONE"),
    ({"GEN_MODE": 0, "CHIP_RATE": BOC_RATE_MAX // 15 + 1, "BOC_K": 15}, "BOC_RATE"),
    ({"GEN_MODE": 0, "CHIP_RATE": 0xFFFF_FFFF, "BOC_K": 15}, "BOC_RATE"),
    ({"GEN_MODE": 0, "CHIP_RATE": 0xFFFF_FFFF, "BOC_K": 0}, "NONE"),
    ({**MEM, "CHIP_RATE": 1 << 26, "BOC_K": 2}, "NONE"),
    # several failures: the first in table order wins
    ({**MEM, "SLOT_KEEP": 1, "CHIP_RATE": (1 << 28) + 1}, "SLOT_KEEP"),
    ({**MEM, "CHIP_RATE": (1 << 28) + 1, "MEM_BASE": 8191, "GEN_LEN": 32}, "MEM_RATE"),
    ({**MEM, "MEM_BASE": 8191, "GEN_LEN": 32, "OVL_MEM": 1, "OVL_MLEN": 0}, "MEM_RANGE"),
    ({**MEM, "OVL_MEM": 1, "OVL_MLEN": 0, "BOC_K": 15}, "MEM_OVL"),
]


def field(words, name):
    word, lsb, width = DESC_FIELDS[name]
    return (words[word] >> lsb) & ((1 << width) - 1)


def memory_boc_reason(words):
    """Refusal of the memory-code and subcarrier rows of the refusal table, the earlier rows
    passing; written from the refusal table, not from the design."""
    memory = field(words, "GEN_MODE") == 3
    chip_rate = field(words, "CHIP_RATE")
    if memory and chip_rate > 1 << 28:
        return "MEM_RATE"
    if memory and field(words, "MEM_BASE") + field(words, "GEN_LEN") // 32 > 8191:
        return "MEM_RANGE"
    if field(words, "OVL_MEM"):
        length = field(words, "OVL_MLEN")
        if (not memory or length == 0 or length > 2048
                or field(words, "OVL_BASE") + (length - 1) // 32 > 8191):
            return "MEM_OVL"
    if field(words, "BOC_K") * chip_rate > BOC_RATE_MAX:
        return "BOC_RATE"
    return "NONE"


def check_memory_labels():
    """Every memory and subcarrier case is labelled as the refusal table decides it."""
    for fields, reason in MEM_CASES:
        if reason in ("GEN", "SLOT_KEEP"):
            continue
        got = memory_boc_reason(make_desc(TAG=1, **fields))
        assert got == reason, f"case {fields} is labelled {reason}, the table gives {got}"


LIMIT_CASES += MEM_CASES


@cocotb.test()
@watchdog(60_000)
async def push_limits(dut):
    check_memory_labels()
    env = await setup(dut, stall=0.0)
    expected = []
    next_seq = 0
    for case, (fields, reason) in enumerate(LIMIT_CASES):
        tag = case + 1
        accepted, got_reason, last_seq = await env.push(make_desc(TAG=tag, **fields))
        assert got_reason == REF[reason], f"case {fields}: reason {got_reason}, expected {reason}"
        assert accepted == (reason == "NONE"), f"case {fields}: accepted {accepted}"
        status = await env.reg("IRQ_STATUS")
        assert bool(status >> IRQ["REFUSED"] & 1) == (reason != "NONE"), f"case {fields}: REFUSED"
        await env.set_reg("IRQ_STATUS", 1 << IRQ["REFUSED"])
        if accepted:
            assert last_seq == next_seq, f"case {fields}: seq {last_seq}, expected {next_seq}"
            mismatch = fields.get("RATE", 0) != 0
            expected.append((next_seq, tag, ST["CONFIG"] if mismatch else ST["OK"], not mismatch, False))
            next_seq += 1
        else:
            assert last_seq == (next_seq - 1) & 0xFFFFFFFF, "refused push moved LAST_SEQ"
    await env.wait_reports(len(expected))
    await env.wait_queue_idle()
    check_ring(env, expected)
    started = [seq for seq, _ in env.started]
    assert started == [seq for seq, _, status, _, _ in expected if status == ST["OK"]]
    assert max(env.apb_cycles) <= APB_LIMIT


@cocotb.test()
@watchdog(21_000)
async def full_queue(dut):
    env = await setup(dut, stall=0.2)
    env.hold_busy = {"det"}
    for idx in range(16):
        accepted, reason, seq = await env.push(make_desc(TAG=0x40 + idx))
        assert accepted and reason == 0 and seq == idx
    status = await env.reg("QUEUE_STATUS")
    assert status & 0x1F == 16, f"QUEUE_STATUS {status:#x}"
    accepted, reason, seq = await env.push(make_desc(TAG=0x7F))
    assert not accepted and reason == REF["FULL"] and seq == 15
    assert await env.reg("QUEUE_STATUS") & 0x1F == 16

    # a refused push with a bad field on a full queue still reports FULL
    accepted, reason, _ = await env.push(make_desc(TAG=0x7E, LOG2N=3))
    assert not accepted and reason == REF["FULL"]

    env.hold_busy = set()
    await env.wait_reports(16)
    await env.wait_queue_idle()
    check_ring(env, [(idx, 0x40 + idx, ST["OK"], True, False) for idx in range(16)])
    status = await env.reg("IRQ_STATUS")
    assert status >> IRQ["QUEUE_EMPTY"] & 1 and status >> IRQ["REPORT"] & 1


@cocotb.test()
@watchdog(20_000)
async def dumps_and_reports_in_order(dut):
    env = await setup(dut, stall=0.4)
    jobs = [
        (0x11, 0x8000_0FC0, 40),
        (0x12, 0x0010_0000, 16),
        (0x13, 0x0020_0008, 1),
        (0x14, 0x0030_0F80, 77),
        (0x15, 0x0040_0000, 0),
        (0x16, 0x0050_0FF8, 33),
    ]
    for tag, _, words in jobs:
        env.plans[tag] = JobPlan(run=10 + words % 7, dump_words=words, valid_prob=0.6)
    for tag, addr, words in jobs:
        accepted, _, _ = await env.push(make_desc(TAG=tag, DUMP=int(words > 0), DUMP_ADDR=addr))
        assert accepted
    await env.wait_reports(len(jobs))
    await env.wait_queue_idle()
    for seq, (tag, addr, words) in enumerate(jobs):
        check_dump(env, seq, addr, words)
    check_ring(env, [(seq, tag, ST["OK"], True, False) for seq, (tag, _, _) in enumerate(jobs)])
    assert await env.reg("AXI_ERR") == 0
    assert await env.reg("QUEUE_STATUS") == 0


@cocotb.test()
@watchdog(20_000)
async def dump_ends_at_det_done(dut):
    """A dump without a last word ends at det_done, so its tail is written before a late pk_done."""
    env = await setup(dut, stall=0.0)
    tag, addr, words = 0x21, 0x0060_0000, 21
    env.plans[tag] = JobPlan(run=10, dump_words=words, last_word=False, pk_delay=600)
    accepted, _, _ = await env.push(make_desc(TAG=tag, DUMP=1, DUMP_ADDR=addr))
    assert accepted

    # 16 words leave as a full burst, the other 5 only once the stream has ended
    await env.wait_for(lambda: env.det_done_cycles, "det_done", 2000)
    await env.wait_for(lambda: env.mem.written(addr + 8 * (words - 1)), "the dump tail after det_done", 300)
    assert not env.pk_done_cycles, "pk_done came before the dump tail was written"

    await env.wait_reports(1)
    check_dump(env, 0, addr, words)
    check_ring(env, [(0, tag, ST["OK"], True, False)])


@cocotb.test()
@watchdog(20_000)
async def config_mismatch(dut):
    env = await setup(dut)
    dut.fe_b_rate.value = 1
    dut.fe_b_band.value = 2
    dut.fe_a_rate.value = 2
    dut.fe_a_band.value = 1
    cases = [
        (0x21, {"STREAM": 1, "RATE": 1, "BAND": 2}, ST["OK"]),
        (0x22, {"STREAM": 1, "RATE": 1, "BAND": 1}, ST["CONFIG"]),
        (0x23, {"STREAM": 1, "RATE": 0, "BAND": 2}, ST["CONFIG"]),
        (0x24, {"STREAM": 0, "RATE": 1, "BAND": 2}, ST["CONFIG"]),
        (0x25, {"STREAM": 0, "RATE": 2, "BAND": 1}, ST["OK"]),
        (0x26, {"STREAM": 0, "RATE": 2, "BAND": 0}, ST["CONFIG"]),
    ]
    for tag, fields, _ in cases:
        assert (await env.push(make_desc(TAG=tag, **fields)))[0]
    await env.wait_reports(len(cases))
    check_ring(
        env,
        [(seq, tag, status, status == ST["OK"], False) for seq, (tag, _, status) in enumerate(cases)],
    )
    assert [seq for seq, _ in env.started] == [0, 4], "a CONFIG job reached the units"
    _, words = env.started[0]
    assert words == make_desc(TAG=0x21, **cases[0][1]), "ctl_job_desc differs from the push"


async def abort_when(env, seq, flush=False):
    await env.set_reg("ABORT_FLUSH" if flush else "ABORT", seq)


@cocotb.test()
@watchdog(20_000)
async def abort_and_race(dut):
    env = await setup(dut, stall=0.2)
    env.plans[0x31] = JobPlan(hang=True)
    env.plans[0x32] = JobPlan(run=300, dump_words=50, valid_prob=0.5)
    env.plans[0x33] = JobPlan(hang=True)
    env.plans[0x34] = JobPlan(run=60)
    for tag in (0x31, 0x32, 0x33, 0x34):
        assert (await env.push(make_desc(TAG=tag, DUMP=1, DUMP_ADDR=0x0060_0000 + (tag << 12))))[0]

    # wrong number, then the right one, on a job that never ends
    await env.wait_started(1)
    await abort_when(env, 1)
    await ClockCycles(dut.clk_core, 30)
    assert env.aborts_seen == 0, "abort of a queued job reached the running one"
    assert await env.reg("QUEUE_STATUS") == (1 << 9) | (1 << 8) | 3
    assert await env.reg("RUNNING_SEQ") == 0
    await abort_when(env, 0)
    await env.wait_reports(1)
    assert env.aborts_seen == 1

    # abort in mid-dump
    await env.wait_started(2)
    await ClockCycles(dut.clk_core, 320)
    await abort_when(env, 1)
    await env.wait_reports(2)

    # abort written in the very cycle of pk_done, and after it
    await env.wait_started(3)
    await ClockCycles(dut.clk_core, 20)
    await abort_with_pk_done(env, 2)
    await env.wait_reports(3)
    await env.wait_started(4)
    for _ in range(5000):
        if len(env.pk_done_cycles) >= 2:
            break
        await RisingEdge(dut.clk_core)
    assert len(env.pk_done_cycles) == 2, "job 3 never reached pk_done"
    await abort_when(env, 3)
    await env.wait_reports(4)
    await env.wait_queue_idle()

    assert env.aborts_seen == 2, f"{env.aborts_seen} aborts reached the units"
    check_ring(
        env,
        [
            (0, 0x31, ST["ABORTED"], False, False),
            (1, 0x32, ST["ABORTED"], False, False),
            (2, 0x33, ST["OK"], True, False),
            (3, 0x34, ST["OK"], True, False),
        ],
    )
    # the aborted dump holds only words the unit delivered, at their own addresses
    base = 0x0060_0000 + (0x32 << 12)
    count = 0
    while env.mem.written(base + 8 * count):
        assert env.mem.read64(base + 8 * count) == dump_word(1, count)
        count += 1
    assert 0 < count < 50, f"aborted dump wrote {count} words"


async def abort_with_pk_done(env, seq):
    """Pulse pk_done in the cycle where the ABORT write reaches the registers.

    The local request strobe is used only to find that cycle.
    """
    dut = env.dut
    write = cocotb.start_soon(abort_when(env, seq))
    for _ in range(200):
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        if int(dut.ctl_loc_req.value):
            break
    assert int(dut.ctl_loc_req.value), "the ABORT write never reached the registers"
    await Timer(1, unit="ps")
    dut.pk_done.value = 1
    await RisingEdge(dut.clk_core)
    dut.pk_done.value = 0
    env.pk_done_cycles.append(env.cycle)
    env._job_idle()
    await write


@cocotb.test()
@watchdog(20_000)
async def abort_with_flush(dut):
    env = await setup(dut, stall=0.3)
    env.plans[0x41] = JobPlan(hang=True)
    tags = [0x41, 0x42, 0x43, 0x44]
    for tag in tags:
        assert (await env.push(make_desc(TAG=tag)))[0]
    await env.wait_started(1)
    await abort_when(env, 0, flush=True)
    assert (await env.push(make_desc(TAG=0x45)))[0]
    await env.wait_reports(5)
    await env.wait_queue_idle()
    check_ring(
        env,
        [(seq, tag, ST["ABORTED"], False, False) for seq, tag in enumerate(tags)]
        + [(4, 0x45, ST["OK"], True, False)],
    )
    assert [seq for seq, _ in env.started] == [0, 4], "a flushed job was started"


@cocotb.test()
@watchdog(20_000)
async def snapshot_errors(dut):
    env = await setup(dut)
    cases = [(0x51, 1, ST["LAPPED"]), (0x52, 2, ST["NODATA"]), (0x53, 3, ST["GAP"])]
    for tag, code, _ in cases:
        env.plans[tag] = JobPlan(run=200, err=(30, code))
        assert (await env.push(make_desc(TAG=tag)))[0]
    assert (await env.push(make_desc(TAG=0x54)))[0]
    await env.wait_reports(4)
    check_ring(
        env,
        [(seq, tag, status, False, False) for seq, (tag, _, status) in enumerate(cases)]
        + [(3, 0x54, ST["OK"], True, False)],
    )
    assert env.aborts_seen == 3


@cocotb.test()
@watchdog(20_000)
async def report_errors_held(dut):
    env = await setup(dut, ring_log2=3, stall=0.3)
    entry0 = RING_BASE
    env.mem.error_ranges = [(entry0 + 128, entry0 + 136)]
    assert (await env.push(make_desc(TAG=0x61)))[0]
    assert (await env.push(make_desc(TAG=0x62)))[0]

    # first report fails and is held
    for _ in range(200):
        if await env.reg("HELD_STATUS"):
            break
        await ClockCycles(dut.clk_core, 20)
    assert await env.reg("HELD_SEQ") == 0
    assert await env.reg("RING_WR") == 0
    status = await env.reg("IRQ_STATUS")
    assert status >> IRQ["HELD"] & 1 and status >> IRQ["AXI_ERR"] & 1
    assert not status >> IRQ["REPORT"] & 1
    assert await env.reg("AXI_ERR") == 0b0101
    want = expected_report(0, 0x61, ST["OK"], True)
    for word in range(64):
        got = await env.read(HELD_BASE + 4 * word)
        assert got == (want[word // 2] >> (32 * (word % 2))) & 0xFFFFFFFF, f"HELD_WORD{word}"
    await ClockCycles(dut.clk_core, 2)
    env.wait_states.clear()
    await env.read(HELD_BASE + 4 * 7)
    await ClockCycles(dut.clk_core, 2)
    assert env.wait_states == [4], f"held word read took {env.wait_states} wait states"

    # the second job waits for the holding registers
    await ClockCycles(dut.clk_core, 400)
    assert [seq for seq, _ in env.started] == [0], "second job started with the holding registers full"
    assert await env.reg("HELD_SEQ") == 0

    # second report fails into the same entry after HELD_ACK
    await env.set_reg("IRQ_STATUS", 0x3FF)
    await env.set_reg("AXI_ERR", 0xF)
    await env.set_reg("HELD_ACK", 1)
    for _ in range(200):
        if await env.reg("HELD_SEQ") == 1:
            break
        await ClockCycles(dut.clk_core, 20)
    assert await env.reg("HELD_STATUS") == 1
    assert await env.reg("RING_WR") == 0
    want = expected_report(1, 0x62, ST["OK"], True)
    for word in range(64):
        got = await env.read(HELD_BASE + 4 * word)
        assert got == (want[word // 2] >> (32 * (word % 2))) & 0xFFFFFFFF, f"HELD_WORD{word}"

    # with the fault gone, the next report lands in entry 0
    env.mem.error_ranges = []
    assert (await env.push(make_desc(TAG=0x63)))[0]
    await ClockCycles(dut.clk_core, 200)
    assert await env.reg("RING_WR") == 0, "report written while the holding registers were full"
    await env.set_reg("HELD_ACK", 1)
    assert await env.reg("HELD_STATUS") == 0 and await env.reg("HELD_SEQ") == 0
    await env.wait_reports(1)
    check_ring(env, [(2, 0x63, ST["OK"], True, False)], ring_log2=3)


@cocotb.test()
@watchdog(20_000)
async def dump_error(dut):
    env = await setup(dut, stall=0.3)
    addr = 0x0070_0000
    env.plans[0x71] = JobPlan(dump_words=40)
    env.plans[0x72] = JobPlan(dump_words=8)
    env.mem.error_ranges = [(addr + 8 * 20, addr + 8 * 21)]
    env.decerr = True
    assert (await env.push(make_desc(TAG=0x71, DUMP=1, DUMP_ADDR=addr)))[0]
    assert (await env.push(make_desc(TAG=0x72, DUMP=1, DUMP_ADDR=addr + 0x1000)))[0]
    await env.wait_reports(2)
    check_ring(env, [(0, 0x71, ST["OK"], True, True), (1, 0x72, ST["OK"], True, False)])
    check_dump(env, 1, addr + 0x1000, 8)
    assert await env.reg("AXI_ERR") == 0b1010
    assert await env.reg("HELD_STATUS") == 0
    assert await env.reg("IRQ_STATUS") >> IRQ["AXI_ERR"] & 1


@cocotb.test()
@watchdog(20_000)
async def ring_full(dut):
    env = await setup(dut, ring_log2=1, stall=0.2)
    for idx in range(5):
        assert (await env.push(make_desc(TAG=0x80 + idx)))[0]
    await env.wait_reports(2)
    await ClockCycles(dut.clk_core, 300)
    assert await env.reg("RING_WR") == 2, "report written into a full ring"
    assert await env.reg("QUEUE_STATUS") & 0x1F == 3
    check_ring(env, [(0, 0x80, ST["OK"], True, False), (1, 0x81, ST["OK"], True, False)], ring_log2=1)

    await env.set_reg("RING_RD", 1)
    await env.wait_reports(3)
    await ClockCycles(dut.clk_core, 300)
    assert await env.reg("RING_WR") == 3
    check_ring(env, [(2, 0x82, ST["OK"], True, False)], first_entry=0, ring_log2=1)

    await env.set_reg("RING_RD", 3)
    await env.wait_reports(5)
    check_ring(env, [(3, 0x83, ST["OK"], True, False), (4, 0x84, ST["OK"], True, False)], first_entry=1, ring_log2=1)


@cocotb.test()
@watchdog(20_000)
async def core_reset_mid_traffic(dut):
    env = await setup(dut, stall=0.6)
    env.plans[0x91] = JobPlan(run=5, dump_words=200, valid_prob=1.0)
    assert (await env.push(make_desc(TAG=0x91, DUMP=1, DUMP_ADDR=0x0090_0000)))[0]
    assert (await env.push(make_desc(TAG=0x92)))[0]

    # wait for bursts in flight, then reset the core domain and its peers
    in_flight = 0
    for _ in range(5000):
        await RisingEdge(dut.clk_core)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            in_flight += 1
        if in_flight >= 3 and int(dut.m_axi_wvalid.value):
            break
    assert in_flight >= 3
    await env.core_reset()

    # an access queued during reset is taken in the first cycle after it
    env.apb.read_nowait(0x000)
    await ClockCycles(dut.clk_core, 3)
    assert int(dut.pready.value) == 0 and int(dut.m_axi_awvalid.value) == 0
    assert int(dut.m_axi_wvalid.value) == 0 and int(dut.m_axi_bready.value) == 0
    await Timer(5000, unit="ps")
    dut.core_rst_n.value = 1
    await RisingEdge(dut.clk_core)
    await ReadOnly()
    wait = 0
    while not int(dut.pready.value) and wait < 10:
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        wait += 1
    assert int(dut.prdata.value) == 0x4D474E31
    assert wait == 1, f"first access after reset ended {wait} cycles late"
    await RisingEdge(dut.clk_core)
    await env.apb.wait()

    # everything is back at reset, sequence numbers start again at zero
    assert await env.reg("QUEUE_STATUS") == 0
    assert await env.reg("LAST_SEQ") == 0xFFFFFFFF
    assert await env.reg("RING_WR") == 0
    env.mem.clear()
    env.started.clear()
    await env.set_reg("RING_BASE", RING_BASE)
    await env.set_reg("RING_SIZE", 6)
    env.plans[0x93] = JobPlan(run=5, dump_words=50)
    assert (await env.push(make_desc(TAG=0x93, DUMP=1, DUMP_ADDR=0x0090_0000)))[0]
    await env.wait_reports(1)
    check_dump(env, 0, 0x0090_0000, 50)
    check_ring(env, [(0, 0x93, ST["OK"], True, False)])
    assert [seq for seq, _ in env.started] == [0]


class RingRule:
    """Firmware's view of the report ring and the holding registers.

    A report counts as written once the slave has answered both of its
    bursts OKAY, and as held once either answer was an error. RING_RD and
    HELD_ACK count from the moment firmware starts the write. Every time the
    sequencer takes a job, the ring must have room and nothing may be held.
    """

    def __init__(self, env, ring_log2):
        self.env = env
        self.entries = 1 << ring_log2
        self.written = 0
        self.read = 0
        self.held = False
        self.first_ok = True
        self.violations = []
        env.on_response = self._response
        cocotb.start_soon(self._watch())

    def _response(self, last_beat, resp):
        offset = last_beat - RING_BASE
        if not 0 <= offset < 256 * self.entries:
            return
        if offset % 256 < 128:
            self.first_ok = resp == 0
        elif self.first_ok and resp == 0:
            self.written += 1
        else:
            self.held = True

    def room(self):
        return self.written - self.read < self.entries and not self.held

    async def _watch(self):
        dut = self.env.dut
        was_taken = 0
        while True:
            await RisingEdge(dut.clk_core)
            taken = int(dut.ctl_seq_valid.value)
            if taken and not was_taken and not self.room():
                self.violations.append(
                    f"cycle {self.env.cycle}: job taken with {self.written} reports written, "
                    f"RING_RD {self.read}, {self.entries} entries, held {self.held}"
                )
            was_taken = taken

    async def set_ring_size(self, ring_log2):
        self.entries = 1 << ring_log2
        await self.env.set_reg("RING_SIZE", ring_log2)

    async def set_ring_rd(self, value):
        self.read = value
        await self.env.set_reg("RING_RD", value)

    async def ack_held(self):
        self.held = False
        await self.env.set_reg("HELD_ACK", 1)


def response_delays(env):
    """Write response delays of 0 and 40 cycles, then random ones in between."""
    return [lambda: 0, lambda: 40] + [lambda: env.rng.randint(0, 40)] * 4


async def push_quickly(env, descs):
    """Stage the first descriptor in full and only word 0 of the others, so the pushes follow closely."""
    seqs = []
    for idx, words in enumerate(descs):
        if idx == 0:
            accepted, _, seq = await env.push(words)
        else:
            await env.write(DESC_BASE, words[0])
            await env.write(REG["PUSH"], 1)
            accepted = bool(await env.reg("PUSH_RESULT") >> 8 & 1)
            seq = await env.reg("LAST_SEQ")
        assert accepted
        seqs.append(seq)
    return seqs


async def wait_held(env, limit=4000):
    for _ in range(limit // 20):
        if await env.reg("HELD_STATUS"):
            return
        await ClockCycles(env.dut.clk_core, 20)
    raise AssertionError("no report was held")


@cocotb.test()
@watchdog(20_000)
async def queue_waits_for_ring_room(dut):
    # One-entry ring, three jobs that end with CONFIG. Each report fills the
    # ring, so the next job stays queued until firmware moves RING_RD.
    env = await setup(dut, ring_log2=0, stall=0.2)
    rule = RingRule(env, 0)
    dut.fe_a_rate.value = 1
    seq = 0
    for round_idx, delay in enumerate(response_delays(env)):
        env.b_delay = delay
        await rule.set_ring_rd(seq)
        tags = [0xA0 + 3 * round_idx + idx for idx in range(3)]
        seqs = await push_quickly(env, [make_desc(TAG=tag) for tag in tags])
        assert seqs == [seq, seq + 1, seq + 2]
        for step in range(3):
            if step:
                await rule.set_ring_rd(seq + step)
            await env.wait_reports(seq + step + 1)
            await ClockCycles(dut.clk_core, 300)
            status = await env.reg("QUEUE_STATUS")
            assert status == 2 - step, (
                f"round {round_idx}, {seq + step + 1} reports written and RING_RD {seq + step}: "
                f"QUEUE_STATUS {status:#x}, expected {2 - step:#x}"
            )
            assert await env.reg("RING_WR") == seq + step + 1
            check_ring(env, [(seq + step, tags[step], ST["CONFIG"], False, False)], ring_log2=0)
        seq += 3
    assert not rule.violations, rule.violations[:4]
    assert env.started == [], "a CONFIG job reached the units"


@cocotb.test()
@watchdog(32_000)
async def queue_waits_for_held_report(dut):
    # Both bursts of the first job's report fail while a second job is
    # queued. The second job stays queued until HELD_ACK, then reports into
    # the same entry. Rings of one, two and four entries, the first job
    # either running or ending with CONFIG.
    env = await setup(dut, ring_log2=0, stall=0.2)
    rule = RingRule(env, 0)
    dut.fe_a_rate.value = 0
    written = 0
    round_idx = 0
    for ring_log2 in (0, 1, 2):
        await rule.set_ring_size(ring_log2)
        for delay in response_delays(env):
            env.b_delay = delay
            await rule.set_ring_rd(written)
            entry = RING_BASE + 256 * (written % (1 << ring_log2))
            env.mem.error_ranges = [(entry, entry + 256)]
            first_rate = round_idx % 2
            first_tag, second_tag = 0xC0 + 2 * round_idx, 0xC1 + 2 * round_idx
            seqs = await push_quickly(env, [make_desc(TAG=first_tag, RATE=first_rate), make_desc(TAG=second_tag)])

            await wait_held(env)
            assert await env.reg("HELD_SEQ") == seqs[0]
            await ClockCycles(dut.clk_core, 300)
            status = await env.reg("QUEUE_STATUS")
            assert status == 1, (
                f"round {round_idx}, report of job {seqs[0]} held: QUEUE_STATUS {status:#x}, expected 0x1"
            )
            assert await env.reg("RING_WR") == written
            assert await env.reg("HELD_STATUS") == 1 and await env.reg("HELD_SEQ") == seqs[0]
            held = [await env.read(HELD_BASE + 4 * word) for word in range(2)]
            want = expected_report(seqs[0], first_tag, ST["CONFIG"] if first_rate else ST["OK"], not first_rate)
            assert held[0] | held[1] << 32 == want[0], f"round {round_idx}: held word 0 {held}"

            env.mem.error_ranges = []
            await rule.ack_held()
            await env.wait_reports(written + 1)
            await env.wait_queue_idle()
            assert await env.reg("HELD_STATUS") == 0
            check_ring(env, [(seqs[1], second_tag, ST["OK"], True, False)], first_entry=written, ring_log2=ring_log2)
            written += 1
            round_idx += 1
    assert not rule.violations, rule.violations[:4]

"""Random job traffic through mgn_ctl with a firmware-like report consumer."""

import cocotb
from cocotb.triggers import ClockCycles

from mgn_watchdog import watchdog
from ctl_env import HELD_BASE, MASK32, ST, CtlEnv, JobPlan, dump_word, expected_report, make_desc

RING_BASE = 0x0010_0000
RING_LOG2 = 2
JOBS = 24


@cocotb.test()
@watchdog(32_000)
async def random_traffic(dut):
    env = CtlEnv(dut)
    await env.start()
    rng = env.rng
    env.set_backpressure(0.35)
    await env.set_reg("RING_BASE", RING_BASE)
    await env.set_reg("RING_SIZE", RING_LOG2)
    entries = 1 << RING_LOG2
    dut.fe_a_rate.value = 1

    # job mix
    jobs = []
    for seq in range(JOBS):
        tag = 0x20 + seq
        kind = rng.choice(["ok", "ok", "ok", "dump", "dump", "abort", "snap", "config", "dump_err"])
        words = rng.randint(1, 70) if kind in ("dump", "dump_err", "abort") else 0
        addr = (0x0200_0000 + seq * 0x10000 + rng.choice([0, 0xF80, 0xFF8, 0x7C0])) & ~7
        plan = JobPlan(run=rng.randint(5, 120), dump_words=words, valid_prob=rng.uniform(0.3, 1.0))
        status, reached = ST["OK"], True
        if kind == "abort":
            plan.hang = True
            status, reached = ST["ABORTED"], False
        elif kind == "snap":
            code = rng.randint(1, 3)
            plan.err = (rng.randint(2, 40), code)
            plan.run = 200
            status, reached = ST["LAPPED"] + code - 1, False
        elif kind == "config":
            status, reached = ST["CONFIG"], False
        env.plans[tag] = plan
        jobs.append(
            {
                "tag": tag,
                "kind": kind,
                "words": words,
                "addr": addr,
                "status": status,
                "reached": reached,
                "dump_err": kind == "dump_err",
                "report_err": rng.random() < 0.15,
                "desc": make_desc(TAG=tag, RATE=0 if kind == "config" else 1, DUMP=int(words > 0), DUMP_ADDR=addr),
            }
        )
    kinds = sorted({job["kind"] for job in jobs})
    dut._log.info("job mix: %s, failed reports %d", {k: sum(j["kind"] == k for j in jobs) for k in kinds},
                  sum(j["report_err"] for j in jobs))
    dump_fail = {job["addr"] + 8 * (job["words"] // 2) for job in jobs if job["dump_err"]}
    report_fail = {seq for seq, job in enumerate(jobs) if job["report_err"]}

    def refuse(address, data):
        if address in dump_fail:
            return True
        in_ring = RING_BASE <= address < RING_BASE + 256 * entries and address % 256 == 0
        return in_ring and int.from_bytes(data, "little") & MASK32 in report_fail

    env.mem.refuse = refuse

    pushed = 0
    checked = 0
    ring_rd = 0
    for _ in range(4000):
        # firmware pushes while there is room
        status = await env.reg("QUEUE_STATUS")
        if pushed < JOBS and status & 0x1F < 16 and rng.random() < 0.6:
            accepted, reason, seq = await env.push(jobs[pushed]["desc"])
            assert accepted and seq == pushed, f"push {pushed}: reason {reason}, seq {seq}"
            pushed += 1

        # abort the running job when its plan says so
        if status >> 8 & 1:
            running = await env.reg("RUNNING_SEQ")
            if jobs[running]["kind"] == "abort" and rng.random() < 0.3:
                await env.set_reg("ABORT", running)

        # consume reports in the ring
        ring_wr = await env.reg("RING_WR")
        while ring_rd != ring_wr:
            job = jobs[checked]
            got = env.ring_report(RING_BASE, ring_rd % entries)
            want = expected_report(checked, job["tag"], job["status"], job["reached"], job["dump_err"])
            assert not job["report_err"], f"seq {checked}: report with a failed write in the ring"
            assert got == want, f"seq {checked}: ring entry {ring_rd % entries} differs"
            checked += 1
            ring_rd = (ring_rd + 1) & 0xFFFF
            await env.set_reg("RING_RD", ring_rd)

        # a held report
        if await env.reg("HELD_STATUS"):
            job = jobs[checked]
            assert job["report_err"], f"seq {checked} held without a failed write"
            assert await env.reg("HELD_SEQ") == checked
            want = expected_report(checked, job["tag"], job["status"], job["reached"], job["dump_err"])
            for word in range(64):
                got = await env.read(HELD_BASE + 4 * word)
                assert got == (want[word // 2] >> (32 * (word % 2))) & MASK32, f"seq {checked} HELD_WORD{word}"
            checked += 1
            await env.set_reg("HELD_ACK", 1)

        if checked == JOBS:
            break
        await ClockCycles(dut.clk_core, rng.randint(1, 30))

    assert checked == JOBS, f"{checked} of {JOBS} reports seen"
    for seq, job in enumerate(jobs):
        if job["kind"] in ("dump", "dump_err"):
            for idx in range(job["words"]):
                if job["addr"] + 8 * idx in dump_fail:
                    continue
                assert env.mem.read64(job["addr"] + 8 * idx) == dump_word(seq, idx), f"seq {seq} dump word {idx}"
    started = [seq for seq, _ in env.started]
    assert started == [seq for seq, job in enumerate(jobs) if job["kind"] != "config"]
    assert await env.reg("QUEUE_STATUS") == 0

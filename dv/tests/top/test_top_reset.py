"""Resets of each clock domain alone, in mid-traffic, and accesses right after them."""
import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import regmap
import top_jobs
from mgn_model import gen as model_gen
from top_env import TopEnv
from top_fw import IRQ_GAP_A, IRQ_GAP_B, ST_GAP, ST_OK, Firmware

# rst_core_n is released through a two-flop synchronizer
SYNC_CYCLES = 2


async def release_core(env):
    """Pulse rst_core_n with the front end running; return after the falling edge that releases it."""
    env.tb.rst_core_n.value = 0
    env.apb.idle()
    await env.cycles(6)
    await FallingEdge(env.clk)
    env.tb.rst_core_n.value = 1


@cocotb.test()
async def apb_held_until_core_reset_ends(tb):
    """An access started while the core is in reset is held with pready low and then completes."""
    env = TopEnv(tb)
    await env.start()
    ident = env.regs["ctl"]["ID"]

    env.tb.rst_core_n.value = 0
    await env.cycles(4)
    await FallingEdge(env.clk)
    release_cycle = env.now_cycles()
    env.tb.rst_core_n.value = 1

    # setup phase in the cycle after the release, access phase right behind it
    rdata, error, waits = await env.apb.access(ident.address, False, aligned=False)
    done_cycle = env.now_cycles()
    assert not error and rdata == ident.reset, f"ID read 0x{rdata:08x}, pslverr {error}"
    assert done_cycle - release_cycle > SYNC_CYCLES, (
        f"access completed {done_cycle - release_cycle} cycles after the release of rst_core_n, "
        f"before its synchronizer")


@cocotb.test()
async def apb_in_first_cycle_after_core_reset(tb):
    """The first cycle after the reset synchronizer releases takes an access at once, in every window."""
    env = TopEnv(tb)
    await env.start()
    missing = sorted(set(regmap.WINDOW_BASES) - set(env.regs))
    assert not missing, f"no register table for windows {missing}"
    failures = []
    for window, registers in env.regs.items():
        reg = next(reg for reg in registers.values() if reg.access in ("RO", "RW"))
        await release_core(env)
        for _ in range(SYNC_CYCLES):
            await RisingEdge(env.clk)
        rdata, error, waits = await env.apb.access(reg.address, False, aligned=True)
        normal = await env.apb.access(reg.address, False)
        tb._log.info("%s: first access %d wait states, normal %d", reg, waits, normal[2])
        if error or rdata != reg.reset:
            failures.append(f"{reg}: first access read 0x{rdata:08x}, pslverr {error}")
        if waits > normal[2]:
            failures.append(f"{reg}: first access took {waits} wait states, normal {normal[2]}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def apb_across_front_end_reset(tb):
    """rst_fe_n alone leaves APB working; an access in the first cycle after it ends completes."""
    env = TopEnv(tb)
    await env.start()
    ident = env.regs["ctl"]["ID"]
    env.tb.rst_fe_n.value = 0
    for _ in range(5):
        assert await env.apb.read(ident.address) == ident.reset
    await FallingEdge(env.clk)
    env.tb.rst_fe_n.value = 1
    await RisingEdge(env.clk)
    rdata, error, _ = await env.apb.access(ident.address, False, aligned=True)
    assert not error and rdata == ident.reset
    assert "fe" in env.regs, "no register table for the front-end window"
    reg = next(reg for reg in env.regs["fe"].values() if reg.access in ("RO", "RW"))
    rdata, error, _ = await env.apb.access(reg.address, False)
    assert not error, f"{reg}: pslverr right after the front-end reset"


@cocotb.test()
async def quiet_ports_in_core_reset(tb):
    """While rst_core_n is low, pready, pslverr, prdata, awvalid, wvalid and bready stay low."""
    env = TopEnv(tb)
    await env.start()
    env.tb.rst_core_n.value = 0
    env.apb.idle()
    env.tb.psel.value = 1
    env.tb.penable.value = 0
    env.tb.paddr.value = env.address("ctl", "ID")
    await RisingEdge(env.clk)
    env.tb.penable.value = 1
    for _ in range(20):
        await RisingEdge(env.clk)
        await ReadOnly()
        for name in ("pready", "pslverr", "prdata", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"):
            assert int(getattr(tb, name).value) == 0, f"{name} not low during core reset"
    await RisingEdge(env.clk)
    env.apb.idle()
    await env.reset(core=True, fe=False)


@cocotb.test()
async def front_end_reset_mid_stream(tb):
    """A front-end reset in mid-stream raises the gap flag of both streams and restarts capture."""
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M, both=True)
    await stream.play_noise(cycles=40000, both=True)
    await stream.start_capture()
    await env.cycles(6000)
    await fw.write("IRQ_STATUS", 0xFFFFFFFF)
    tag_before = await stream.session_tag()
    tick_before = await stream.last_tick()

    env.tb.rst_fe_n.value = 0
    await env.cycles(300)
    tick_during = await stream.last_tick()
    await env.cycles(300)
    tick_still = await stream.last_tick()
    await FallingEdge(env.clk)
    env.tb.rst_fe_n.value = 1
    await env.cycles(3000)

    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_GAP_A, f"GAP_A not set after a front-end reset (IRQ_STATUS 0x{status:03x})"
    assert status & IRQ_GAP_B, f"GAP_B not set after a front-end reset (IRQ_STATUS 0x{status:03x})"
    assert tick_still == tick_during, "capture tick moved while the front end was in reset"
    assert tick_during >= tick_before
    tag_after = await stream.session_tag()
    assert tag_after == (tag_before + 1) % 65536, f"session TAG {tag_before} -> {tag_after}"
    await stream.gap_status_check(expect_a=True, expect_b=True)


async def capturing_noise(tb, noise_cycles):
    """A started bench with the report ring set up and stream A at 20.46 Msps capturing noise."""
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    await fw.setup_ring()
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.play_noise(cycles=noise_cycles)
    await stream.start_capture()
    await env.cycles(3000)
    return env, fw, stream


@cocotb.test()
async def front_end_reset_mid_job(tb):
    """A job whose replay window crosses a front-end reset ends with status GAP."""
    env, fw, stream = await capturing_noise(tb, 200000)
    job = await top_jobs.short_job(stream, passes=40, tag=0x5A, live=True)
    result = await fw.push(job)
    assert result.accepted, f"job refused with reason {result.reason}"
    await env.cycles(20000)
    env.tb.rst_fe_n.value = 0
    await env.cycles(200)
    env.tb.rst_fe_n.value = 1
    (report,) = await fw.wait_reports(1, timeout_cycles=600000)
    assert report.seq == result.seq and report.tag == 0x5A
    assert report.status == ST_GAP, f"status {report.status}, expected GAP ({ST_GAP})"


@cocotb.test()
async def core_reset_with_bursts_in_flight(tb):
    """rst_core_n alone while dump bursts are in flight; the next job's dump and report land correctly."""
    env, fw, stream = await capturing_noise(tb, 400000)
    env.mem.set_pause(top_jobs.pause_factory(seed=3, busy=0.6))
    job = await top_jobs.short_job(stream, passes=2, tag=1, dump=True, dump_addr=0x0200_0000)
    result = await fw.push(job)
    assert result.accepted

    # reset when the dump has started and bursts are owed
    await env.wait_for(lambda: len(env.mem.beats) > 40, timeout_cycles=400000)
    env.tb.rst_core_n.value = 0
    env.apb.idle()
    await env.cycles(5)
    await FallingEdge(env.clk)
    env.tb.rst_core_n.value = 1
    await env.cycles(4)
    env.mem.set_pause(None)

    assert await fw.read("LAST_SEQ") == 0xFFFFFFFF
    assert await fw.read("RING_WR") == 0
    assert await fw.read("QUEUE_STATUS") == 0

    # the core reset also returned the front end to its reset settings
    await fw.setup_ring(base=0x0030_0000)
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.start_capture()
    await env.cycles(3000)
    env.mem.beats.clear()
    job = await top_jobs.short_job(stream, passes=2, tag=2, dump=True, dump_addr=0x0400_0000)
    result = await fw.push(job)
    assert result.accepted and result.seq == 0, f"first push after reset got SEQ {result.seq}"
    (report,) = await fw.wait_reports(1, timeout_cycles=600000)
    assert report.seq == 0 and report.tag == 2 and report.status == ST_OK, report
    dump_words = top_jobs.dump_words_expected(job)
    written = [address for address, _ in env.mem.beats if address >= 0x0400_0000]
    assert written == [0x0400_0000 + 8 * k for k in range(dump_words)], "dump addresses not in order"


@cocotb.test()
async def missing_sample_gap(tb):
    """A missing input sample (valid low for three cycles) raises GAP_A and restarts capture."""
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.start_capture()
    rng = np.random.default_rng(7)
    source = model_gen.Stream(rate=model_gen.FS_FE)
    samples = model_gen.front_end(source, 12000, rng, bits=2, gaps=[(6000, 3)])
    await stream.play_samples(samples)
    await env.cycles(3 * 3000)
    tag_before = await stream.session_tag()
    await fw.write("IRQ_STATUS", 0x3FF)
    await env.write("fe", "STATUS", 0x1F)
    await env.cycles(3 * 6000)
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_GAP_A, f"GAP_A not set after a missing sample (IRQ_STATUS 0x{status:03x})"
    assert not status & IRQ_GAP_B, "GAP_B set, but stream B had no sample at all"
    assert await stream.session_tag() == (tag_before + 1) % 65536, "capture did not restart at the gap"
    assert await env.read("fe", "A_MISS_COUNT") >= 3 + top_jobs.LEAD_IN
    await stream.gap_status_check(expect_a=True, expect_b=False)

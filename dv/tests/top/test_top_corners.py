"""Corner cases at the top: data-bit edges, aborts, snapshot errors and AXI errors on dumps."""
import os

import cocotb
from cocotb.triggers import RisingEdge

import top_jobs
from mgn_model import firmware as model_fw
from mgn_model import job as model_job
from test_top_jobs import JobBench, job, satellite, seed
from top_env import TopEnv
from top_fw import (IRQ_AXI_ERR, IRQ_REPORT, ST_ABORTED, ST_LAPPED, ST_NODATA, ST_OK, Descriptor,
                    Firmware)

SNAPSHOT_SAMPLES = 262144


async def wait_running(fw, seq, timeout_cycles=400000):
    waited = 0
    while True:
        status = await fw.read("QUEUE_STATUS")
        if status >> 8 & 1 and await fw.read("RUNNING_SEQ") == seq:
            return
        assert waited < timeout_cycles, f"job {seq} did not start"
        await fw.env.cycles(200)
        waited += 200


async def wait_frames(env, count, timeout_cycles=400000):
    """Wait until the grid has taken count frames of the running job."""
    waited = 0
    while await env.read("det", "FRAMES") < count:
        assert waited < timeout_cycles, f"fewer than {count} frames accumulated"
        await env.cycles(100)
        waited += 100


@cocotb.test()
async def data_bit_edge_in_coherent_block(tb):
    """A data-bit transition inside a folded coherent block: grid and report match the model."""
    bench = JobBench(tb)
    bits = [0, 1, 1, 0, 1, 0, 0, 1]
    await bench.capture([satellite(code=127, cn0=52.0, doppler=400.0, data=bits, data_periods=3)],
                        samples=32000, rng_seed=seed() + 11)
    for detector in (model_fw.DET_COH, model_fw.DET_PCDD):
        await bench.run(job(code=127, log2n=8, detector=detector, nrot=4, rot_first=-2, p=4, passes=3,
                            dump=True, det_scale=model_fw.det_scale(ref_exp=0, prev_exp=-6, stat_shift=8)),
                        offset=1270)


@cocotb.test()
async def no_data_and_lapped(tb):
    """A job with capture off ends NODATA; with MGN_LONG=1, a job whose window capture has overwritten
    ends LAPPED."""
    env = TopEnv(tb)
    await env.start()
    fw = Firmware(env)
    await fw.setup_ring()
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    desc = top_jobs.short_job_model(passes=1, tag=0x61, start_tick=100).descriptor()
    result = await fw.push(desc)
    (report,) = await fw.wait_reports(1, timeout_cycles=200000)
    await fw.consume(1)
    assert report.seq == result.seq and report.tag == 0x61
    assert report.status == ST_NODATA, f"status {report.status}, expected NODATA"

    if os.environ.get("MGN_LONG") != "1":
        tb._log.info("LAPPED case not run: it needs a full snapshot lap, which only MGN_LONG=1 plays")
        return
    # lapped: wait for a full lap, then ask for the session's first samples
    await stream.play_noise(cycles=SNAPSHOT_SAMPLES + 20000)
    await stream.start_capture()
    await env.cycles(3 * 200)
    t0 = await stream.session_tick()
    await stream.wait_captured(t0 + SNAPSHOT_SAMPLES + 5000, timeout_cycles=4 * SNAPSHOT_SAMPLES)
    desc = top_jobs.short_job_model(passes=1, tag=0x62, start_tick=t0).descriptor()
    result = await fw.push(desc)
    (report,) = await fw.wait_reports(1, timeout_cycles=200000)
    assert report.status == ST_LAPPED, f"status {report.status}, expected LAPPED"


@cocotb.test()
async def abort_mid_fft(tb):
    """An abort while the engine runs a frame ends the job ABORTED; a wrong SEQ is ignored; the
    next job is bit-exact. Under MGN_LONG=1 the capture also wraps during the job."""
    long_run = os.environ.get("MGN_LONG") == "1"
    bench = JobBench(tb)
    samples = SNAPSHOT_SAMPLES + 60000 if long_run else 40000
    await bench.capture([satellite(cn0=50.0, doppler=-700.0)], samples=samples, rng_seed=seed() + 12)
    env, fw = bench.env, bench.fw

    # a live job that reaches past the newest sample, so it is still running at the abort
    live = job(log2n=9, detector=model_fw.DET_PCND, nrot=16, rot_first=-8, passes=60, tag=0x71)
    offset = samples - 30000 if not long_run else SNAPSHOT_SAMPLES - 20000
    result = await fw.push(bench.place(live, offset))
    await wait_running(fw, result.seq)
    await wait_frames(env, 20)

    await fw.write("ABORT", result.seq + 1)
    await env.cycles(2000)
    assert (await fw.read("QUEUE_STATUS")) >> 8 & 1, "an ABORT naming another SEQ stopped the job"

    await fw.write("ABORT", result.seq)
    (report,) = await fw.wait_reports(1, timeout_cycles=200000)
    await fw.consume(1)
    assert report.seq == result.seq and report.tag == 0x71
    assert report.status == ST_ABORTED, f"status {report.status}, expected ABORTED"
    assert report.words[1:] == [0] * 31, "an aborted job's report words 1 to 31 must be zero"

    await bench.run(job(log2n=8, detector=model_fw.DET_PCND, nrot=4, rot_first=-2, passes=2, dump=True,
                        det_scale=model_fw.det_scale(ref_exp=2)), offset=5000)


async def dump_addresses_taken(env, tb, count, timeout_cycles=2000):
    """The addresses of the next count AW handshakes."""
    await env.wait_signal(tb.m_axi_awvalid, 1, timeout_cycles=400000)
    taken = []
    for _ in range(timeout_cycles):
        await RisingEdge(env.clk)
        if int(tb.m_axi_awvalid.value) and int(tb.m_axi_awready.value):
            taken.append(int(tb.m_axi_awaddr.value))
            if len(taken) == count:
                return taken
    raise AssertionError(f"{len(taken)} of {count} write addresses taken in {timeout_cycles} cycles")


@cocotb.test()
async def abort_in_stalled_dump(tb):
    """An abort while the grid dump waits on a stalled W channel with the writer's word FIFO full: the
    words written are a prefix of the model's dump, the report says ABORTED, and the next job is bit-exact."""
    bench = JobBench(tb)
    await bench.capture([satellite(cn0=50.0, doppler=600.0)], samples=24000, rng_seed=seed() + 16)
    env, fw = bench.env, bench.fw

    aborted = job(log2n=8, detector=model_fw.DET_PCND, nrot=4, rot_first=-2, passes=2, dump=True, tag=0x75,
                  det_scale=model_fw.det_scale(ref_exp=2))
    offset = 1000
    desc = bench.place(aborted, offset)
    expected = model_job.run(desc, bench.codes_i[offset:], bench.codes_q[offset:]).dump
    dump_addr = model_fw.unpack(desc, "dump_addr")
    env.mem.w_channel.pause = True
    result = await fw.push(desc)

    # The writer plans a burst for every 16 words, so its second address comes with 32 words held, which
    # fills its word FIFO behind the stalled W channel while the grid offers the next word.
    taken = await dump_addresses_taken(env, tb, 2)
    assert taken == [dump_addr, dump_addr + 128], f"write addresses {[hex(a) for a in taken]}"
    await env.cycles(4)
    await fw.write("ABORT", result.seq)
    await env.cycles(50)
    env.mem.w_channel.pause = False

    (report,) = await fw.wait_reports(1, timeout_cycles=200000)
    await fw.consume(1)
    assert report.seq == result.seq and report.tag == 0x75
    assert report.status == ST_ABORTED, f"status {report.status}, expected ABORTED"
    assert report.words[1:] == [0] * 31, "an aborted job's report words 1 to 31 must be zero"
    written = sorted({address for address, _ in env.mem.beats
                      if dump_addr <= address < dump_addr + 8 * len(expected)})
    count = len(written)
    assert written == [dump_addr + 8 * k for k in range(count)], "the aborted dump is not a prefix"
    assert count == 32, f"aborted dump wrote {count} words, the writer held 32"
    words = env.mem.qwords(dump_addr, count)
    mismatches = [k for k in range(count) if words[k] != int(expected[k]) & (2**64 - 1)]
    assert not mismatches, f"{len(mismatches)} of {count} dump words differ, first at {mismatches[0]}"

    await bench.run(job(log2n=8, detector=model_fw.DET_PCND, nrot=4, rot_first=-2, passes=2, dump=True, tag=0x76,
                        det_scale=model_fw.det_scale(ref_exp=2)), offset=3000)

@cocotb.test()
async def abort_flush_and_late_abort(tb):
    """ABORT_FLUSH reports every queued job as ABORTED in order; an abort after the job ended is ignored."""
    bench = JobBench(tb)
    await bench.capture([satellite(cn0=50.0)], samples=24000, rng_seed=seed() + 13)
    env, fw = bench.env, bench.fw

    first = await fw.push(bench.place(job(log2n=9, nrot=16, rot_first=-8, passes=8, tag=0x80), 0))
    queued = [await fw.push(bench.place(job(log2n=8, passes=1, tag=0x81 + k), 0)) for k in range(3)]
    await wait_running(fw, first.seq)
    await wait_frames(env, 5)
    await fw.write("ABORT_FLUSH", first.seq)
    reports = await fw.wait_reports(4, timeout_cycles=400000)
    await fw.consume(4)
    assert [r.seq for r in reports] == [first.seq] + [q.seq for q in queued]
    assert [r.tag for r in reports] == [0x80, 0x81, 0x82, 0x83]
    assert all(r.status == ST_ABORTED for r in reports), [r.status for r in reports]

    # an abort naming a job that has already finished changes nothing for the next one
    done, _ = await bench.run(job(log2n=8, passes=1, tag=0x90, dump=True,
                                  det_scale=model_fw.det_scale(ref_exp=2)), offset=300)
    await fw.write("ABORT", done.seq)
    await bench.run(job(log2n=8, passes=2, tag=0x91, dump=True, det_scale=model_fw.det_scale(ref_exp=2)),
                    offset=600)


@cocotb.test()
async def dump_write_errors_and_back_pressure(tb):
    """SLVERR on dump writes under back-pressure: DUMP_ERR in the report, AXI_ERR.DUMP, ring advances."""
    bench = JobBench(tb)
    await bench.capture([satellite(cn0=50.0, doppler=900.0)], samples=24000, rng_seed=seed() + 14)
    env, fw = bench.env, bench.fw
    env.mem.set_pause(top_jobs.pause_factory(seed=seed() + 14, busy=0.5))
    await fw.write("IRQ_STATUS", 0x3FF)

    failing = job(log2n=9, detector=model_fw.DET_PCND, nrot=4, rot_first=-2, passes=2, dump=True, tag=0xA0,
                  det_scale=model_fw.det_scale(ref_exp=2))
    desc = bench.place(failing, 0)
    dump_addr = model_fw.unpack(desc, "dump_addr")
    env.mem.fail_address = lambda address: dump_addr + 0x400 <= address < dump_addr + 0x480
    result = await fw.push(desc)
    (report,) = await fw.wait_reports(1, timeout_cycles=600000)
    await fw.consume(1)
    env.mem.fail_address = None
    assert report.seq == result.seq and report.status == ST_OK
    assert report.dump_err, "DUMP_ERR not set after an error response on a dump burst"
    axi_err = await fw.read("AXI_ERR")
    assert axi_err & 0b110 == 0b110, f"AXI_ERR 0x{axi_err:x}, expected DUMP and SLVERR"
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_AXI_ERR and status & IRQ_REPORT, f"IRQ_STATUS 0x{status:03x}"
    await fw.write("AXI_ERR", 0xF)

    # the next job under the same back-pressure is clean and bit-exact
    report, _ = await bench.run(job(log2n=9, detector=model_fw.DET_PCDD, nrot=4, rot_first=-2, passes=3,
                                    dump=True, tag=0xA1,
                                    det_scale=model_fw.det_scale(ref_exp=0, prev_exp=-6)), offset=2000)
    assert not report.dump_err
    env.mem.set_pause(None)


@cocotb.test()
async def config_mismatch_with_running_chain(tb):
    """A job whose rate differs from the stream's ends at start with CONFIG between two normal jobs."""
    bench = JobBench(tb)
    await bench.capture([satellite(cn0=50.0)], samples=12000, rng_seed=seed() + 15)
    fw = bench.fw
    mismatch = Descriptor(rate=top_jobs.RATE_2M, log2n=8, g1_len=7, g2_len=1, gen_len=126, tag=0xC5)
    result = await fw.push(mismatch)
    (report,) = await fw.wait_reports(1, timeout_cycles=100000)
    await fw.consume(1)
    assert report.seq == result.seq and report.status == 5, f"status {report.status}, expected CONFIG"
    await bench.run(job(log2n=8, passes=1, tag=0xC6, dump=True, det_scale=model_fw.det_scale(ref_exp=2)))

"""DECERR write responses at the top level: on a grid dump and on a report."""
import cocotb

from mgn_model import firmware as model_fw
from mgn_model import job as model_job
from test_top_jobs import JobBench, satellite, seed
from test_top_jobs import job as short_job
from top_fw import IRQ_AXI_ERR, IRQ_HELD, IRQ_REPORT, ST_OK, Report

AXI_ERR_REPORT = 1 << 0
AXI_ERR_DUMP = 1 << 1
AXI_ERR_SLVERR = 1 << 2
AXI_ERR_DECERR = 1 << 3
DUMP_ERR_BIT = 1 << 51
RESP_SLVERR = 2
RESP_DECERR = 3


def answer_decerr(memory):
    """Turn the memory's error responses into DECERR."""
    send = memory.b_channel.send

    async def send_response(response):
        if int(response.bresp) == RESP_SLVERR:
            response.bresp = RESP_DECERR
        await send(response)

    memory.b_channel.send = send_response


def model_words(expected, desc, seq):
    words = list(expected.report)
    words[0] |= seq | model_fw.unpack(desc, "tag") << 32 | ST_OK << 40
    return words


async def bench_with_capture(tb):
    bench = JobBench(tb)
    await bench.capture([satellite(code=127, doppler=600.0)], samples=16000, rng_seed=seed() + 60)
    await bench.fw.write("IRQ_ENABLE", 0x3FF)
    answer_decerr(bench.env.mem)
    return bench


def pcnd_job(tag):
    return short_job(code=127, log2n=8, detector=model_fw.DET_PCND, nrot=2, rot_first=-1, passes=2, tag=tag,
                     dump=True)


async def wait_held(fw, timeout_cycles):
    waited = 0
    while not await fw.read("HELD_STATUS") & 1:
        assert waited < timeout_cycles, "no report held"
        await fw.env.cycles(1000)
        waited += 1000


@cocotb.test()
async def dump_decerr(tb):
    """DECERR on one dump burst: the report lands with DUMP_ERR, AXI_ERR shows DUMP and DECERR."""
    bench = await bench_with_capture(tb)
    env, fw = bench.env, bench.fw
    desc = bench.place(pcnd_job(0x61))
    dump_addr = model_fw.unpack(desc, "dump_addr")
    failing = dump_addr + 200 * 8
    env.mem.fail_address = lambda address: address == failing
    expected = model_job.run(desc, bench.codes_i, bench.codes_q)
    result = await fw.push(desc)
    assert result.accepted
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    await fw.consume(1)
    env.mem.fail_address = None

    words = model_words(expected, desc, result.seq)
    assert report.dump_err, "DUMP_ERR clear after a DECERR on the dump"
    assert report.words[0] == words[0] | DUMP_ERR_BIT, f"report word 0 0x{report.words[0]:016x}"
    assert report.words[1:] == words[1:], "report fields other than DUMP_ERR differ from the model"
    axi_err = await fw.read("AXI_ERR")
    assert axi_err == AXI_ERR_DUMP | AXI_ERR_DECERR, f"AXI_ERR 0x{axi_err:x}, expected DUMP and DECERR"
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_AXI_ERR and status & IRQ_REPORT and not status & IRQ_HELD, f"IRQ_STATUS 0x{status:03x}"
    assert int(env.tb.irq.value) == 1

    # every dump word but the failed beat reached memory
    got = env.mem.qwords(dump_addr, len(expected.dump))
    wrong = [k for k, (a, b) in enumerate(zip(got, expected.dump))
             if dump_addr + 8 * k != failing and a != int(b) & (2**64 - 1)]
    assert not wrong, f"dump words {wrong[:8]} differ from the model"
    await fw.write("AXI_ERR", 0xF)
    assert await fw.read("AXI_ERR") == 0


@cocotb.test()
async def report_decerr_held(tb):
    """DECERR on a report write: the model's record is held with its SEQ, and the next report lands."""
    bench = await bench_with_capture(tb)
    env, fw = bench.env, bench.fw
    entry = fw.entry_address(fw.consumed)
    env.mem.fail_address = lambda address: entry + 128 <= address < entry + 256
    desc = bench.place(pcnd_job(0x62))
    expected = model_job.run(desc, bench.codes_i, bench.codes_q)
    first = await fw.push(desc)
    assert first.accepted
    await wait_held(fw, timeout_cycles=400000)
    env.mem.fail_address = None

    assert await fw.read("HELD_SEQ") == first.seq
    axi_err = await fw.read("AXI_ERR")
    assert axi_err == AXI_ERR_REPORT | AXI_ERR_DECERR, f"AXI_ERR 0x{axi_err:x}, expected REPORT and DECERR"
    status = await fw.read("IRQ_STATUS")
    assert status & IRQ_HELD and status & IRQ_AXI_ERR and not status & IRQ_REPORT, f"IRQ_STATUS 0x{status:03x}"
    assert await fw.written() == fw.consumed, "RING_WR advanced on a failed report"
    held = await fw.held_report()
    words = model_words(expected, desc, first.seq)
    assert held.words == words, "held report differs from the model's record"

    # the ring entry is reused by the next report once the holding registers are free
    second_desc = bench.place(pcnd_job(0x63))
    second = await fw.push(second_desc)
    await fw.write("HELD_ACK", 1)
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    assert report.seq == second.seq and report.tag == 0x63 and not report.dump_err
    assert fw.entry_address(fw.consumed) == entry
    await fw.consume(1)

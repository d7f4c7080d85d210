"""Memory-code acquisition jobs with a BOC subcarrier, bit-exact against the model, and the push refusals
of memory codes and subcarriers at their limits."""
import cocotb

import top_memcode
from mgn_model import boc
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import segment as model_segment
from mgn_watchdog import watchdog
from test_top_jobs import DUMP_BASE, JobBench, check_report, compare_dump, seed
from top_env import TopEnv
from top_fw import Firmware

BIN_HZ = 125.0


async def run_checked(env, fw, desc, codes_i, codes_q, memory, segmented=False, timeout_cycles=2_000_000):
    """Push a job and compare its report and grid dump with the model."""
    if segmented:
        assert model_segment.samples_needed(desc) <= len(codes_i), "capture too short for the job"
        expected = model_segment.run(desc, codes_i, codes_q, model_job.generator(desc, memory=memory))
    else:
        assert model_job.wipe.samples_needed(desc) <= len(codes_i), "capture too short for the job"
        expected = model_job.run(desc, codes_i, codes_q, memory=memory)
    result = await fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await fw.wait_reports(1, timeout_cycles=timeout_cycles)
    await fw.consume(1)
    try:
        check_report(report, expected, desc, result.seq)
    except AssertionError as error:
        raise AssertionError(f"{error} ({diagnose(report, desc, codes_i, codes_q, memory, segmented)})") from None
    words = env.mem.qwords(model_fw.unpack(desc, "dump_addr"), len(expected.dump))
    compare_dump(words, expected.dump, desc)
    env.log.info("report and %d dump words equal the model, peak point %d bin %d", len(words),
                 report.peaks[0].point, report.peaks[0].bin)
    return report, expected


def diagnose(report, desc, codes_i, codes_q, memory, segmented):
    """Which simpler replica the design's report matches, to help read a mismatch."""
    variants = {"no subcarrier": top_memcode.set_field(desc, "boc_k", 0),
                "the other phasing": top_memcode.set_field(desc, "boc_cos", 1 - model_fw.unpack(desc, "boc_cos"))}
    for name, words in variants.items():
        if segmented:
            model = model_segment.run(words, codes_i, codes_q, model_job.generator(words, memory=memory))
        else:
            model = model_job.run(words, codes_i, codes_q, memory=memory)
        if report.words[2:] == list(model.report)[2:]:
            return f"the report equals the model with {name}"
    return "no simpler replica explains the report"


def memory_job(length, base, rate, log2n, boc_k=2, boc_cos=False, **values):
    fields = dict(code_length=length, rate=rate, log2n=log2n, detector=model_fw.DET_PCND, passes=1, nrot=1,
                  generator=boc.memory_fields(length, base, boc_k=boc_k, boc_cos=boc_cos), dump=True,
                  dump_addr=DUMP_BASE, excl_points=4, excl_bins=1, tag=0xB0, thresh_db=6.0)
    fields.update(values)
    return model_fw.Job(**fields)


@cocotb.test()
@watchdog(400_000)
async def boc11_memory_code_4m(tb):
    """BOC(1,1) on a 1,023-chip memory code at 4.092 Msps: one unsegmented 4,096-point job, two bins."""
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    await env.start()
    await fw.setup_ring()
    codes = top_memcode.CodeSet(base=0x0400)
    chips, base = codes.code(1023, seed() + 300)
    await top_memcode.load_memory(env, codes.image)
    sat = model_gen.Satellite(code=chips, cn0_dbhz=52.0, doppler=300.0, code_phase=700.4, boc_k=2)
    t0, codes_i, codes_q, _, _ = await top_memcode.capture_decimated(env, 0, model_fw.RATE_4M, [sat], 5 * 4600,
                                                                 seed() + 301)
    job = memory_job(1023, base, model_fw.RATE_4M, 12, nrot=2, rot_first=0, carrier=0.0, start_tick=t0)
    report, _ = await run_checked(env, fw, job.descriptor(), codes_i, codes_q, codes.memory)
    assert report.peaks[0].valid, "no valid peak on a 52 dB-Hz BOC(1,1) signal"


@cocotb.test()
@watchdog(200_000)
async def cosine_boc_memory_code(tb):
    """Cosine-phased BOC(1,1) on a 255-chip memory code at 20.46 Msps, 1,024 points, two passes."""
    bench = JobBench(tb)
    codes = top_memcode.CodeSet(base=0x1F00)
    chips, base = codes.code(255, seed() + 310)
    sat = model_gen.Satellite(code=chips, cn0_dbhz=52.0, doppler=-400.0, code_phase=31.6, boc_k=2, boc_cos=True)
    await bench.capture([sat], samples=12_000, rng_seed=seed() + 311)
    await top_memcode.load_memory(bench.env, codes.image)
    job = memory_job(255, base, model_fw.RATE_20M, 10, boc_cos=True, passes=2, nrot=3, rot_first=-1,
                     carrier=0.0, start_tick=bench.t0 + 50)
    await run_checked(bench.env, bench.fw, job.descriptor(), bench.codes_i[50:], bench.codes_q[50:], codes.memory)


async def e1_like_segmented(tb, stream, seed_offset):
    """A 4,092-chip BOC(1,1) memory code at 4.092 Msps in one segmented pass: S = 32 segments of 512
    points (four points per chip), one bin and the one row that holds the signal."""
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    await env.start()
    await fw.setup_ring()
    codes = top_memcode.CodeSet(base=0x0100)
    chips, base = codes.code(boc.E1_LENGTH, seed() + seed_offset)
    await top_memcode.load_memory(env, codes.image)
    log2n, segments = 10, 32
    half = 1 << (log2n - 1)
    period = segments * half
    row = 1
    code_phase = boc.E1_LENGTH * (1.0 - (row + 0.3) * half / period)
    sat = model_gen.Satellite(code=chips, cn0_dbhz=50.0, doppler=60.0, code_phase=code_phase, boc_k=2)
    job = memory_job(boc.E1_LENGTH, base, model_fw.RATE_4M, log2n, stream=stream, win_start=row * half,
                     win_len=half, tag=0xB8 + stream)
    needed = model_segment.samples_needed(model_segment.descriptor(job, segments, BIN_HZ))
    t0, codes_i, codes_q, _, _ = await top_memcode.capture_decimated(env, stream, model_fw.RATE_4M, [sat],
                                                                 5 * (needed + 100), seed() + seed_offset + 1)
    job.start_tick = t0
    desc = model_segment.descriptor(job, segments, BIN_HZ)
    report, _ = await run_checked(env, fw, desc, codes_i, codes_q, codes.memory, segmented=True,
                                  timeout_cycles=3_000_000)
    # capture starts a little after the first played sample, so the peak sits somewhat below 0.3 H
    peak = report.peaks[0]
    assert peak.valid and 0.2 * half <= peak.point <= 0.35 * half, f"peak at window index {peak.point}"


@cocotb.test()
@watchdog(900_000)
async def e1_like_segmented_stream_a(tb):
    """E1-like segmented job on stream A."""
    await e1_like_segmented(tb, 0, 320)


@cocotb.test()
@watchdog(900_000)
async def e1_like_segmented_stream_b(tb):
    """The same kind of job on stream B."""
    await e1_like_segmented(tb, 1, 330)


def limit_cases():
    """(name, descriptor) at each limit of codes 21 to 24 and one step past it."""
    band_l5 = dict(band=model_fw.BAND_L5)
    base = dict(log2n=10, nrot=1, nsub=1, planes=1, passes=1, p=1, rate=model_fw.RATE_20M, rot_step=1,
                g1_len=1, g2_len=1, gen_len=1022, tag=0x7C, **band_l5)
    mem = dict(base, gen_mode=3, chip_rate=1 << 26)
    ovl = dict(mem, ovl_en=1, ovl_mem=1, g1_reset=2048)
    limit = boc.PUSH_BOC_RATE_MAX
    cases = [
        ("MEM_RATE at 2^28", dict(mem, chip_rate=1 << 28)),
        ("MEM_RATE past 2^28", dict(mem, chip_rate=(1 << 28) + 1)),
        ("MEM_RANGE at word 8191", dict(mem, g1_taps=8191 - 1022 // 32)),
        ("MEM_RANGE past word 8191", dict(mem, g1_taps=8192 - 1022 // 32)),
        ("MEM_OVL length 2048 at word 8191", dict(ovl, g2_taps=8191 - 2047 // 32)),
        ("MEM_OVL length 2048 past word 8191", dict(ovl, g2_taps=8192 - 2047 // 32)),
        ("MEM_OVL length 1", dict(ovl, g1_reset=1)),
        ("MEM_OVL length 0", dict(ovl, g1_reset=0)),
        ("MEM_OVL length 2049", dict(ovl, g1_reset=2049)),
        ("MEM_OVL outside mode 3", dict(base, chip_rate=1 << 26, ovl_mem=1, g1_reset=4)),
        ("BOC_RATE K=2 at 2^26", dict(base, chip_rate=1 << 26, boc_k=2)),
        ("BOC(1,1) at 4.092 Msps with code Doppler", dict(base, rate=model_fw.RATE_4M, chip_rate=(1 << 26) + 5,
                                                          boc_k=2)),
        ("BOC_RATE K=2 at the limit", dict(base, chip_rate=limit // 2, boc_k=2)),
        ("BOC_RATE K=2 past the limit", dict(base, chip_rate=limit // 2 + 1, boc_k=2)),
        ("BOC_RATE K=15 at the limit", dict(base, chip_rate=limit // 15, boc_k=15)),
        ("BOC_RATE K=15 past the limit", dict(base, chip_rate=limit // 15 + 1, boc_k=15)),
        ("mode 3 with zero register lengths", dict(mem, g1_len=0, g2_len=0)),
        ("MEM_RATE before BOC_RATE", dict(mem, chip_rate=(1 << 28) + 1, boc_k=2)),
    ]
    return [(name, model_fw.pack(values)) for name, values in cases]


@cocotb.test()
@watchdog(200_000)
async def memory_push_refusals(tb):
    """Push codes 21 to 24 at each limit and one step past it. Accepted descriptors ask for band L5 on
    the L1 stream, so each ends at start with CONFIG."""
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=5)
    await env.start()
    await fw.setup_ring()
    failures = []
    accepted = 0
    expected_codes = set()
    for name, words in limit_cases():
        expected = model_fw.refusal(words)
        expected_codes.add(expected)
        result = await fw.push(words)
        got = 0 if result.accepted else result.reason
        if got != expected:
            failures.append(f"{name}: push result {got}, model {expected}")
        accepted += int(result.accepted)
    assert expected_codes >= {0, 21, 22, 23, 24}
    if accepted:
        await fw.wait_reports(accepted, timeout_cycles=200_000)
    assert not failures, "; ".join(failures)

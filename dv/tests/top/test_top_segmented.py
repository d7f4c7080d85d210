"""Segmented long-code jobs: a 1023-chip code searched in 256- and 512-point frames, bit-exact."""
import random

import cocotb

from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import segment as model_segment
from test_top_corners import SNAPSHOT_SAMPLES, wait_frames, wait_running
from test_top_jobs import JobBench, compare_dump, seed
from top_env import TopEnv
from top_fw import ST_ABORTED, ST_OK, Firmware, Report

PRN = 3
BIN_HZ = 500.0
SAMPLES = 12 * 20460


def ca_job(log2n, detector, passes, nrot=3, rot_first=-1, **fields):
    values = dict(code_length=1023, rate=model_fw.RATE_20M, log2n=log2n, detector=detector, passes=passes,
                  nrot=nrot, rot_first=rot_first, generator=model_cgen.ca_fields(PRN), excl_points=3,
                  excl_bins=1, tag=0x90 + detector, dump=True, thresh_db=6.0)
    values.update(fields)
    return model_fw.Job(**values)


class SegmentedBench(JobBench):
    async def run_segmented(self, job, segments, offset=0):
        """Push a segmented job, compare its report and dump with the segmented model."""
        job.start_tick = self.t0 + offset
        job.dump_addr = self.dump_next
        self.dump_next += 0x4_0000
        desc = model_segment.descriptor(job, segments, BIN_HZ)
        expected = model_segment.run(desc, self.codes_i[offset:], self.codes_q[offset:], model_job.generator(desc))
        result = await self.fw.push(desc)
        assert result.accepted, f"push refused with reason {result.reason}"
        (report,) = await self.fw.wait_reports(1, timeout_cycles=4_000_000)
        await self.fw.consume(1)
        words = list(expected.report)
        words[0] |= result.seq | model_fw.unpack(desc, "tag") << 32 | ST_OK << 40
        assert report.status == ST_OK, f"job status {report.status}"
        differences = [f"word {k}: design 0x{a:016x}, model 0x{b:016x}"
                       for k, (a, b) in enumerate(zip(report.words, words)) if a != b]
        assert not differences, "report differs from the model: " + "; ".join(differences[:8])
        compare_dump(self.env.mem.qwords(job.dump_addr, len(expected.dump)), expected.dump, desc)
        return report, Report.decode(words)


async def capture(tb, doppler, rng_seed):
    bench = SegmentedBench(tb)
    sat = model_gen.Satellite(code=model_codes.ca(PRN), cn0_dbhz=50.0, doppler=doppler, code_phase=417.3)
    await bench.capture([sat], samples=SAMPLES, rng_seed=rng_seed, wait_all=True)
    return bench


@cocotb.test()
async def segmented_detectors(tb):
    """Coherent, PCND and PCDD with S = 4 segments of 256 points over three 500 Hz bins."""
    bench = await capture(tb, 480.0, seed() + 90)
    await bench.run_segmented(ca_job(9, model_fw.DET_COH, 1), 4)
    await bench.run_segmented(ca_job(9, model_fw.DET_PCND, 3), 4)
    report, _ = await bench.run_segmented(ca_job(9, model_fw.DET_PCDD, 3), 4)
    assert report.peaks[0].bin == 2, f"peak in bin {report.peaks[0].bin}, signal in bin 2"


@cocotb.test()
async def segmented_windows_and_planes(tb):
    """A window of two rows that wraps the code period, and two planes with HOFF 1."""
    bench = await capture(tb, -20.0, seed() + 91)
    await bench.run_segmented(ca_job(9, model_fw.DET_PCND, 2, win_start=3 * 256, win_len=2 * 256), 4)
    await bench.run_segmented(ca_job(9, model_fw.DET_PCDD, 3, planes=2, hoff=1), 4)


@cocotb.test()
async def segmented_random(tb):
    """Random segmented descriptors on a fixed seed, each bit-exact to the model."""
    rng = random.Random(seed() * 7727)
    bench = await capture(tb, rng.uniform(-900.0, 900.0), seed() + 92)
    for _ in range(3):
        log2n = rng.choice([8, 9])
        segments = 1024 * 2 // (1 << log2n)
        half = (1 << log2n) // 2
        rows = rng.randint(1, segments)
        fields = dict(win_start=rng.randrange(segments) * half, win_len=rows * half,
                      planes=rng.choice([1, 2]), hoff=rng.randint(0, 1))
        job = ca_job(log2n, rng.choice([model_fw.DET_COH, model_fw.DET_PCND, model_fw.DET_PCDD]),
                     rng.randint(1, 3), nrot=rng.randint(1, 4), rot_first=-1, **fields)
        tb._log.info("segmented job: N %d, S %d, %s", 1 << log2n, segments, fields)
        await bench.run_segmented(job, segments, offset=rng.randrange(1000))


def limit_words(log2n, nrot, rows, planes):
    half = 1 << (log2n - 1)
    return model_fw.pack(dict(segment=1, segments=8, band=2, log2n=log2n, nrot=nrot, nsub=1, planes=planes,
                              passes=1, p=1, win_start=0, win_len=rows * half, g1_len=10, g2_len=10,
                              gen_len=1022, rot_step=1, tag=0x6A))


@cocotb.test()
async def segmented_cell_limits(tb):
    """Segmented descriptors at the 16,384-cell limit and one step past it, in the refusal table's order."""
    env = TopEnv(tb)
    fw = Firmware(env)
    await env.start()
    await fw.setup_ring()
    cases = [limit_words(9, 4, 4, 4), limit_words(9, 4, 4, 5), limit_words(13, 2, 2, 1),
             limit_words(13, 3, 2, 1), limit_words(8, 8, 8, 2), limit_words(8, 8, 8, 3)]
    assert sum(model_fw.refusal(words) == model_fw.REFUSE_CELLS for words in cases) == 3
    failures = []
    accepted = 0
    for words in cases:
        expected = model_fw.refusal(words)
        cells = model_fw.unpack(words, "nrot") * model_fw.unpack(words, "win_len") * model_fw.unpack(words, "planes")
        result = await fw.push(words)
        got = 0 if result.accepted else result.reason
        if got != expected:
            failures.append(f"{cells} cells: push result {got}, expected {expected}")
        accepted += int(result.accepted)
    if accepted:
        # accepted jobs ask for band L5 on an L1 stream, so each ends at start with CONFIG
        await fw.wait_reports(accepted, timeout_cycles=200000)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def segmented_abort_while_wrapping(tb):
    """A segmented job following live capture is aborted mid-pass after the snapshot wrapped; the next
    segmented job is bit-exact."""
    bench = SegmentedBench(tb)
    sat = model_gen.Satellite(code=model_codes.ca(PRN), cn0_dbhz=50.0, doppler=300.0, code_phase=88.0)
    samples = SNAPSHOT_SAMPLES + 80000
    await bench.capture([sat], samples=samples, rng_seed=seed() + 93, wait_all=False)
    env, fw = bench.env, bench.fw

    # the job starts near the end of the first lap, so capture wraps under it
    live = ca_job(9, model_fw.DET_PCND, 6, tag=0x9E)
    live.start_tick = bench.t0 + SNAPSHOT_SAMPLES - 40000
    result = await fw.push(model_segment.descriptor(live, 4, BIN_HZ))
    assert result.accepted, f"push refused with reason {result.reason}"
    await wait_running(fw, result.seq, timeout_cycles=2_000_000)
    waited = 0
    while not (await env.read("snap", "STATUS")) >> 2 & 1:
        assert waited < 2_000_000, "capture did not wrap"
        await env.cycles(2000)
        waited += 2000
    await wait_frames(env, 30)
    await fw.write("ABORT", result.seq)
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    await fw.consume(1)
    assert report.seq == result.seq and report.status == ST_ABORTED, f"status {report.status}"
    assert report.words[1:] == [0] * 31

    # a job on samples of the second lap
    await bench.stream.wait_captured(bench.t0 + samples - 8, timeout_cycles=2_000_000)
    await bench.run_segmented(ca_job(9, model_fw.DET_PCND, 2), 4, offset=SNAPSHOT_SAMPLES + 10000)

"""Pass-time target and the acceptance case at full C/A length."""
import os

import cocotb
import numpy as np

import acceptance
import top_jobs
from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from test_top_jobs import JobBench, check_report, seed
from top_fw import ST_OK

PASS_TARGET_CYCLES = 36000
POLL_CYCLES = 64
CA_SAMPLES_PER_MS = 20460


def ca_job(passes, detector=model_fw.DET_PCND, tag=0xE0, dump=False):
    """1 ms, 2048-point, 16-bin C/A job at 20.46 Msps."""
    return model_fw.Job(code_length=1023, rate=top_jobs.RATE_20M, log2n=11, nrot=16, rot_first=-8,
                        passes=passes, detector=detector, tag=tag, dump=dump,
                        det_scale=model_fw.det_scale(ref_exp=4),
                        generator=model_cgen.ca_fields(7))


async def wait_job_running(env, seq, timeout_cycles):
    """Wait until the control unit reports the job with this sequence number as running."""
    waited = 0
    while True:
        status = await env.read("ctl", "QUEUE_STATUS")
        running = await env.read("ctl", "RUNNING_SEQ")
        if status >> 8 & 1 and running == seq:
            return
        assert waited < timeout_cycles, f"job {seq} did not start"
        await env.cycles(8)
        waited += 8


async def pass_times(env, passes, bins, timeout_cycles):
    """Core cycle of each pass completion. Pass p is complete once the grid has accumulated
    (p + 1) x bins frames of the running job (FRAMES restarts with every job, where
    LAST_FRAME still shows the previous job's last frame until the first new one lands).
    The register is polled every POLL_CYCLES, so each time carries that uncertainty."""
    times = {}
    waited = 0
    while len(times) < passes:
        frames = await env.read("det", "FRAMES")
        for pass_index in range(min(frames // bins, passes)):
            if pass_index not in times:
                times[pass_index] = env.now_cycles()
        assert waited < timeout_cycles, f"only {len(times)} of {passes} passes seen"
        await env.cycles(POLL_CYCLES)
        waited += POLL_CYCLES
    return [times[p] for p in sorted(times)]


@cocotb.test()
async def pass_time_target(tb):
    """Eight 1 ms, 2048-point, 16-bin passes: every interval between pass completions is under 36,000 cycles."""
    passes = 8
    bench = JobBench(tb)
    prn = model_codes.ca(7)
    await bench.capture([model_gen.Satellite(code=prn, cn0_dbhz=45.0, doppler=1200.0, code_phase=300.0)],
                        samples=(passes + 1) * CA_SAMPLES_PER_MS, rng_seed=seed() + 20, wait_all=False)
    env, fw = bench.env, bench.fw

    # A pass takes about 35,000 cycles and capture adds 1 ms every 61,380, so
    # four captured milliseconds keep every pass of both jobs ahead of capture.
    await bench.stream.wait_captured(bench.t0 + 4 * CA_SAMPLES_PER_MS, timeout_cycles=2_000_000)

    # single isolated pass
    result = await fw.push(bench.place(ca_job(1, tag=0xE1), 0))
    start = env.now_cycles()
    await wait_job_running(env, result.seq, timeout_cycles=4000)
    (first,) = await pass_times(env, 1, 16, timeout_cycles=400000)
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    await fw.consume(1)
    single = first - start
    assert report.status == ST_OK and report.seq == result.seq

    desc = bench.place(ca_job(passes, tag=0xE2), 0)
    expected = model_job.run(desc, bench.codes_i, bench.codes_q)
    result = await fw.push(desc)
    await wait_job_running(env, result.seq, timeout_cycles=4000)
    times = await pass_times(env, passes, 16, timeout_cycles=passes * 80000)
    intervals = [int(value) for value in np.diff(times)]
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    await fw.consume(1)
    tb._log.info("pass completions %s", times)
    tb._log.info("pass intervals %s cycles, worst %d, target under %d", intervals, max(intervals),
                 PASS_TARGET_CYCLES)
    tb._log.info("single-pass latency from push %d cycles", single)
    (env.build_dir / "pass_time.txt").write_text(
        f"intervals {intervals}\nworst {max(intervals)}\ntarget {PASS_TARGET_CYCLES}\n"
        f"single_pass_latency {single}\npoll_cycles {POLL_CYCLES}\n")
    problems = []
    try:
        check_report(report, expected, desc, result.seq)
    except AssertionError as error:
        problems.append(f"full-length report differs from the model: {error}")
    if max(intervals) >= PASS_TARGET_CYCLES:
        problems.append(f"worst pass interval {max(intervals)} cycles")
    assert not problems, "; ".join(problems)


async def acceptance_cold_search_25dbhz(tb):
    """Acceptance case 1 on the design: the first passes of the model's cold search, bit-exact.

    The descriptor is the one that dv/model/acceptance.py judges over its full
    pass count (PCDD, P = 2, two 500 Hz sub-offsets by eight rotations, 2048
    points, 20.46 Msps), with the signal of its first seed. The design runs
    only MGN_ACCEPT_PASSES passes (4 by default), because every pass needs
    2 ms of live capture. The report and the grid dump must equal the model's.
    Detection is not checked here, since a few passes at 25 dB-Hz cannot show
    it. Where the peak lands is logged for the record.
    """
    passes = int(os.environ.get("MGN_ACCEPT_PASSES", "4"))
    job = acceptance.cold_search(passes, scaled_for=acceptance.PASSES)
    job.tag = 0xEE
    job.dump = True
    sat = acceptance.satellite(0)

    bench = JobBench(tb)
    await bench.capture([sat], samples=(2 * passes + 2) * CA_SAMPLES_PER_MS, rng_seed=seed() + 21,
                        wait_all=False)
    report, _ = await bench.run(job, offset=0, timeout_cycles=(passes + 4) * 200000)
    peak = report.peaks[0]
    chip = model_gen.satellite_chips(sat, (report.ref_tick - bench.t0) / model_gen.FS_FE) % 1023
    truth = (-chip * 2048 / 1023 - 0.5) % 2048
    tb._log.info("%d passes bit-exact; peak point %d bin %d (%.2f dB), signal at point %.1f and %.0f Hz",
                 passes, peak.point, peak.bin, report.psnr_db, truth, sat.doppler)


# long run, registered only with MGN_LONG=1 so the default run skips nothing
if os.environ.get("MGN_LONG") == "1":
    acceptance_cold_search_25dbhz = cocotb.test()(acceptance_cold_search_25dbhz)

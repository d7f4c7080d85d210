"""The shortest C/A job on the synthesized netlist: one bin, one pass, report and dump against the model."""
import time

import cocotb
import numpy as np

import top_fe
import top_jobs
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from test_gls_reset import PortWatch
from test_top_jobs import JobBench, check_report, compare_dump, job, seed

CODE_LENGTH = 127
LOG2_POINTS = 8

# The chip rate is raised so that one code period spans exactly 256 samples at
# 20.46 Msps. Capture then takes 768 core cycles instead of the 7,620 of a
# code at 1.023 Mcps, and the chain is the same from the player to the dump.
SAMPLES_PER_PERIOD = 1 << LOG2_POINTS
CHIP_RATE = CODE_LENGTH * model_gen.RATE_HZ[top_jobs.RATE_20M] / SAMPLES_PER_PERIOD

# quiet player lines before the first sample, fewer than the RTL benches use
QUIET_LINES = 8

SESSION_WAIT_CYCLES = 2000
REPORT_WAIT_CYCLES = 20000
REPORT_POLL_CYCLES = 32


def with_quiet_lines(samples, count):
    quiet = model_gen.idle(count)
    return model_gen.FrontEndSamples(
        *(np.concatenate([getattr(quiet, name), getattr(samples, name)]) for name in ("i", "q", "mode", "valid")))


@cocotb.test()
async def coherent_127_256_one_bin_netlist(tb):
    """Coherent job, 127-chip code over 256 samples, 256 points, one bin, one pass, dump and report bit-exact."""
    bench = JobBench(tb)
    env = bench.env
    watch = PortWatch(tb, progress=100)
    cocotb.start_soon(watch.run())
    started = time.monotonic()

    # job and stimulus
    job_model = job(code=CODE_LENGTH, chip_rate=CHIP_RATE, log2n=LOG2_POINTS, detector=model_fw.DET_COH,
                    nrot=1, passes=1, dump=True)
    assert model_fw.unpack(job_model.descriptor(), "spp") == SAMPLES_PER_PERIOD << 24
    samples = -(-top_jobs.samples_needed(job_model.descriptor()) // 8) * 8
    chips = model_codes.test127()
    signal = model_gen.Satellite(code=chips, chip_rate=CHIP_RATE, cn0_dbhz=62.0, code_phase=37.25)
    source = model_gen.Stream(rate=model_gen.FS_FE, satellites=[signal])
    played = model_gen.front_end(source, samples, np.random.default_rng(seed()), bits=2)
    bench.codes_i, bench.codes_q = top_fe.snapshot_codes(played, bench.stream.threshold)

    # set-up and capture
    await env.start()
    await bench.fw.setup_ring()
    await bench.stream.configure(rate=top_jobs.RATE_20M)
    await bench.stream.start_capture()
    path = env.build_dir / "samples.txt"
    model_gen.write_sample_file(path, with_quiet_lines(played, QUIET_LINES),
                                model_gen.idle(samples + QUIET_LINES))
    env.player.play(path)

    # The job needs the tick of the first captured sample, so we poll the
    # session tag rather than wait a fixed time.
    first_cycle = env.now_cycles()
    while await bench.stream.session_tag() == 0:
        assert env.now_cycles() - first_cycle < SESSION_WAIT_CYCLES, "capture started no session"
    bench.t0 = await bench.stream.session_tick()
    session_cycle = env.now_cycles()

    # push while capture runs
    desc = bench.place(job_model)
    expected = model_job.run(desc, bench.codes_i, bench.codes_q)
    tb._log.info("model: %d samples, %d dump words, %d valid peaks, strongest at point %d",
                 samples, len(expected.dump), model_fw.report_fields(expected.report)["peaks_count"],
                 model_fw.report_fields(expected.report)["peaks"][0]["point"])
    result = await bench.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await bench.fw.wait_reports(1, timeout_cycles=REPORT_WAIT_CYCLES, poll_cycles=REPORT_POLL_CYCLES)
    done_cycle = env.now_cycles()

    # report and dump against the model
    check_report(report, expected, desc, result.seq)
    assert len(expected.dump) == SAMPLES_PER_PERIOD
    words = env.mem.qwords(model_fw.unpack(desc, "dump_addr"), len(expected.dump))
    compare_dump(words, expected.dump, desc)

    elapsed = time.monotonic() - started
    tb._log.info("session at core cycle %d, report at %d; %d cycles watched in %.0f s (%.2f cycles/s)",
                 session_cycle, done_cycle, watch.cycles, elapsed, watch.cycles / elapsed)
    tb._log.info("report peaks valid %d, %d dump words equal to the model", report.peaks_valid, len(words))
    watch.check(tb._log)

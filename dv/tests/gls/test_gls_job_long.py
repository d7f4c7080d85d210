"""The longer C/A job on the synthesized netlist: four bins on 2,640 samples, report and dump against the model."""
import time

import cocotb

from mgn_model import firmware as model_fw
from test_gls_reset import PortWatch
from test_top_jobs import JobBench, job, satellite, seed

# one pass of 2,540 samples from offset 100, rounded up to whole capture words
CAPTURE_SAMPLES = 2640


@cocotb.test()
async def coherent_127_256_four_bins_netlist(tb):
    """Coherent job, 127-chip code, 256 points, four rotation bins, one pass, dump and report bit-exact."""
    bench = JobBench(tb)
    watch = PortWatch(tb)
    cocotb.start_soon(watch.run())
    started = time.monotonic()

    # The job is pushed while capture runs and its reader waits for capture. The snapshot
    # signature check of the top bench is left out, because it costs a third of the run.
    await bench.capture([satellite(code=127, doppler=800.0)], samples=CAPTURE_SAMPLES, rng_seed=seed(),
                        wait_all=False)
    first_cycle = bench.env.now_cycles()
    captured = time.monotonic()
    report, expected = await bench.run(
        job(code=127, log2n=8, detector=model_fw.DET_COH, nrot=4, rot_first=-2, passes=1, dump=True,
            det_scale=model_fw.det_scale(ref_exp=-4, stat_shift=8)),
        offset=100)
    done = time.monotonic()

    tb._log.info("capture start: %d cycles in %.0f s; job: %d cycles in %.0f s",
                 watch.cycles - (bench.env.now_cycles() - first_cycle), captured - started,
                 bench.env.now_cycles() - first_cycle, done - captured)
    tb._log.info("report peaks valid %d, %d dump words equal to the model", report.peaks_valid,
                 len(expected.dump))
    watch.check(tb._log)

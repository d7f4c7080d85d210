"""Acceptance case 1 at full length: the 25 dB-Hz C/A cold search through mgn_top."""
import json
import os
import pathlib
import subprocess
import sys
import time

import cocotb
import numpy as np

import accept_rtl
import top_jobs
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from test_top_jobs import compare_dump
from top_env import TopEnv
from top_fw import ST_OK, Firmware, Report

DUMP_BASE = 0x0800_0000
# one 2 ms pass of live capture
PASS_CYCLES = 122_760
POLL_CYCLES = 250_000


def stimulus_folder():
    return pathlib.Path(os.environ["MGN_ACCEPT_DIR"])


@cocotb.test()
async def cold_search_full_length(tb):
    """PCDD, 2 ms folded blocks, 16 bins, 2048 points over the whole code and every pass: the report
    and grid dump equal the model's, and the strongest peak sits at the signal's code phase and bin."""
    folder = stimulus_folder()
    truth = json.loads((folder / "stimulus.json").read_text())
    passes = truth["passes"]
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    stream = top_jobs.StreamSetup(env)
    started = time.time()

    # capture the prepared samples
    await env.start()
    await fw.setup_ring()
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.start_capture(threshold=accept_rtl.SNAP_THRESH)
    env.player.play(folder / "samples.txt")
    await env.cycles(3 * (accept_rtl.LEAD_IN + 64))
    t0 = await stream.session_tick()
    desc = accept_rtl.descriptor(passes, truth["thresh_db"], start_tick=t0, dump_addr=DUMP_BASE)

    # the model runs beside the simulation
    model = subprocess.Popen(
        [sys.executable, str(pathlib.Path(accept_rtl.__file__)), "expect", "--out", str(folder),
         "--passes", str(passes), "--thresh-db", str(truth["thresh_db"]), "--start-tick", str(t0),
         "--dump-addr", str(DUMP_BASE)],
        stdout=open(folder / "model.log", "w"), stderr=subprocess.STDOUT)

    result = await fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    pushed = env.now_cycles()
    progress = env.build_dir / "progress.txt"
    deadline = pushed + (passes + 8) * PASS_CYCLES
    while (await fw.written() - fw.consumed) % 65536 == 0:
        assert env.now_cycles() < deadline, "no report in time"
        frames = await env.read("det", "FRAMES")
        progress.write_text(f"{frames // 16} of {passes} passes after {time.time() - started:.0f} s\n")
        await env.cycles(POLL_CYCLES)
    report = fw.report_at(fw.consumed)
    job_cycles = env.now_cycles() - pushed
    sim_seconds = time.time() - started

    assert model.wait() == 0, "the model run failed (see model.log)"
    expected = np.load(folder / "expected.npz")
    words = [int(w) for w in expected["report"]]
    words[0] |= result.seq | model_fw.unpack(desc, "tag") << 32 | ST_OK << 40
    model_report = Report.decode(words)

    # where the signal is at the report's reference tick
    sat = accept_rtl.acceptance.satellite(truth["seed"])
    report_dict = model_fw.report_fields(words)
    report_dict["ref_tick"] -= t0
    point, doppler = accept_rtl.acceptance.true_cell(sat, desc, report_dict)
    verdict = accept_rtl.acceptance.judge(desc, model_fw.report_fields(report.words), point, doppler)

    summary = dict(passes=passes, seed=truth["seed"], doppler=doppler, true_point=point,
                   peak_point=report.peaks[0].point, peak_bin=report.peaks[0].bin, found_hz=verdict["found_hz"],
                   psnr_db=report.psnr_db, decision=report.decision, thresh_db=truth["thresh_db"],
                   grid_sat=report.grid_sat, fft_sat=report.fft_sat, job_cycles=job_cycles,
                   wall_seconds=round(sim_seconds), detected=verdict["detected"])
    (env.build_dir / "acceptance_rtl.json").write_text(json.dumps(summary, indent=1))
    tb._log.info("acceptance on the RTL: %s", summary)

    problems = []
    if report.status != ST_OK or report.seq != result.seq:
        problems.append(f"status {report.status}, sequence {report.seq} for {result.seq}")
    differences = [k for k, (a, b) in enumerate(zip(report.words, words)) if a != b]
    if differences:
        problems.append(f"report words {differences} differ from the model")
    try:
        compare_dump(env.mem.qwords(DUMP_BASE, len(expected["dump"])), expected["dump"], desc)
    except AssertionError as error:
        problems.append(str(error))
    if model_report.peaks[0].point != report.peaks[0].point:
        problems.append("peak differs from the model")
    if not verdict["detected"]:
        problems.append(f"peak at point {report.peaks[0].point}, {verdict['found_hz']:.0f} Hz; "
                        f"signal at point {point:.1f}, {doppler:.0f} Hz")
    assert not problems, "; ".join(problems)

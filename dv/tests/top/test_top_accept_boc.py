"""The BOC acceptance case through the top for one seed: nine single-bin segmented jobs, bit-exact to the model."""
import json
import os
import time

import cocotb
import numpy as np

import accept_boc
import top_jobs
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import segment as model_segment
from test_top_jobs import check_report, compare_dump
from top_env import TopEnv
from top_fw import Firmware

SIGNAL_SEED = int(os.environ.get("MGN_BOC_SEED", "0"))
PASSES = int(os.environ.get("MGN_BOC_PASSES", str(accept_boc.cold_passes())))
JOBS = int(os.environ.get("MGN_BOC_JOBS", str(2 * len(accept_boc.BINS))))
DUMP_BASE = 0x0800_0000
PASS_CYCLES = accept_boc.SEGMENTS * (1 + 2 * 2) * (2 * accept_boc.HALF) + 2000


async def load_memory(env, memory, base, length):
    await env.write("cgen", "MEM_ADDR", base)
    for offset in range(-(-length // 32)):
        await env.write("cgen", "MEM_DATA", memory.read(base + offset))


@cocotb.test()
async def boc_search_one_seed(tb):
    """An E1-like BOC(1,1) signal at 34 dB-Hz per component captured one-shot at 4.092 Msps, then all 18
    single-bin jobs of the search (two half-code windows for each of nine bins) on the frozen snapshot: every report and grid dump equals the model's, and
    the strongest job holds the signal's cell and bin."""
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    started = time.time()
    await env.start()
    await fw.setup_ring()
    await top_jobs.configure_front_end(env, 0, top_jobs.RATE_4M, model_fw.BAND_L1)
    await top_jobs.configure_front_end(env, 1, top_jobs.RATE_20M, model_fw.BAND_L1)

    # both streams get the same ports; stream B at full rate gives the tick of the first sample
    data, pilot = accept_boc.satellites(SIGNAL_SEED)
    stream = model_gen.Stream(rate=model_gen.FS_FE, satellites=[data, pilot])
    count = 5 * (accept_boc.SNAPSHOT_SAMPLES + 40_000)
    ports = model_gen.front_end(stream, count, np.random.default_rng(SIGNAL_SEED + 7919), bits=2,
                                step=model_gen.AGC_STEP[2])
    full = top_jobs.StreamSetup(env, stream=1)
    await full.start_capture()
    await full.play_samples(ports, ports, name="boc_samples.txt")
    await env.cycles(3 * (top_jobs.LEAD_IN + 64))
    t0 = await full.session_tick()
    out = model_fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, model_fe.RATE_4M, first_tick=t0)
    threshold = int(round(model_gen.SNAP_THRESHOLD * np.std(np.concatenate([out.i, out.q]).astype(np.float64))))
    snap = top_jobs.StreamSetup(env, stream=0)
    snap.rate = top_jobs.RATE_4M
    tag = await snap.session_tag()
    await snap.start_capture(one_shot=True, threshold=threshold)
    waited = 0
    while await snap.session_tag() == tag:
        assert waited < 50_000, "no capture session on stream A"
        await env.cycles(100)
        waited += 100
    first = await snap.session_tick()
    index = int(np.searchsorted(out.tick, first))
    assert out.tick[index] == first, f"session tick {first} is no sample of the model's stream A"
    window = slice(index, index + accept_boc.SNAPSHOT_SAMPLES)
    codes_i = model_gen.snap_quantize(out.i[window], threshold)
    codes_q = model_gen.snap_quantize(out.q[window], threshold)
    assert len(codes_i) == accept_boc.SNAPSHOT_SAMPLES, "the played samples do not fill the snapshot"
    await snap.wait_captured(first + 5 * (accept_boc.SNAPSHOT_SAMPLES - 8),
                             timeout_cycles=15 * accept_boc.SNAPSHOT_SAMPLES + 200_000)

    memory = accept_boc.memory_for(accept_boc.codes_for(SIGNAL_SEED)[1])
    await load_memory(env, memory, accept_boc.PILOT_BASE, accept_boc.CODE_LENGTH)

    results, problems = [], []
    for desc in accept_boc.jobs(PASSES, start_tick=first, dump_addr=DUMP_BASE)[:JOBS]:
        expected = model_segment.run(desc, codes_i, codes_q, model_job.generator(desc, memory=memory))
        pushed = env.now_cycles()
        result = await fw.push(desc)
        assert result.accepted, f"push refused with reason {result.reason}"
        (report,) = await fw.wait_reports(1, timeout_cycles=PASSES * PASS_CYCLES + 400_000)
        await fw.consume(1)
        try:
            check_report(report, expected, desc, result.seq)
            compare_dump(env.mem.qwords(DUMP_BASE, len(expected.dump)), expected.dump, desc)
        except AssertionError as error:
            problems.append(f"job {model_fw.unpack(desc, 'tag'):#x}: {error}")
        fields = model_fw.report_fields(report.words)
        word = report.words[8]
        results.append(dict(tag=model_fw.unpack(desc, "tag"), psnr=fields["psnr"] / 256.0, ref_tick=fields["ref_tick"] - t0,
                            point=(model_fw.unpack(desc, "win_start") + ((word >> 32) & 0xFFFF))
                            % accept_boc.PERIOD_POINTS, carrier=accept_boc.job_carrier(desc),
                            job_cycles=env.now_cycles() - pushed))
        tb._log.info("job %s", results[-1])

    best = max(results, key=lambda r: r["psnr"])
    # sample 0 of the played ports is time 0 of the signal, and the cells hold the code phase at the job start,
    # as it left the decimation filter
    point = accept_boc.true_point(pilot, first - t0 - model_fe.GROUP_DELAY_TICKS[model_fe.RATE_4M])
    distance = accept_boc.circular_distance(best["point"], point, accept_boc.PERIOD_POINTS)
    right_bin = abs(best["carrier"] - pilot.doppler) <= accept_boc.BIN_HZ / 2 + accept_boc.EDGE_HZ
    summary = dict(seed=SIGNAL_SEED, passes=PASSES, jobs=len(results), threshold=threshold, best=best,
                   true_point=round(point, 2), doppler=pilot.doppler, distance=distance, right_bin=right_bin,
                   wall_seconds=round(time.time() - started))
    (env.build_dir / "acceptance_boc_rtl.json").write_text(json.dumps(summary, indent=1))
    tb._log.info("BOC acceptance on the RTL: %s", summary)
    if JOBS == 2 * len(accept_boc.BINS) and not (right_bin and distance <= accept_boc.CELL_POINTS):
        problems.append(f"strongest job {best}, signal at point {point:.1f} and {pilot.doppler:.0f} Hz")
    assert not problems, "; ".join(problems)

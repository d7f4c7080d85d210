"""L2C jobs on stream B: CL code planes across the end of the CL code, and acceptance case 4's first passes."""
import os

import cocotb
import numpy as np

import accept_l2c
import top_confirm
import top_fe
import top_jobs
from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import gpc as model_gpc
from mgn_model import job as model_job
from mgn_model import pk as model_pk
from mgn_model import segment as model_segment
from mgn_model import snap as model_snap
from test_top_frontend import arm_capture, session_start
from test_top_jobs import DUMP_BASE, check_report, compare_dump, seed
from top_env import TopEnv
from top_fw import ST_OK, Firmware, Report

PRN = 14
ROLLOVER_SAMPLES = 20000
# Both codes cut to their first 1024 chips, so that the load's seek to a chip index
# near the end takes hundreds of cycles instead of the 767,000 of the whole CL code.
ROLLOVER_CHIPS = 1024
ROLLOVER_CODE_PHASE = ROLLOVER_CHIPS - 300
ROLLOVER_PLANE = 2
ROLLOVER_POINT = 100
ROLLOVER_SEGMENTS = 2
ROLLOVER_PERIOD = 256

# a candidate from a code plane above 31: the code is cut long enough that no two of the planes repeat
HIGH_PLANES = 38
HIGH_PLANE = 37
HIGH_CHIPS = 6144
HIGH_SAMPLES = 48000
GPCDD_PLANES = 16


class L2cBench:
    """Stream B set to band L2, captured alone, and segmented jobs checked against the model."""

    def __init__(self, tb):
        self.tb = tb
        self.env = TopEnv(tb)
        self.fw = Firmware(self.env, ring_log2=4)
        self.stream = top_jobs.StreamSetup(self.env, stream=1)
        self.codes_i = None
        self.codes_q = None
        self.t0 = None
        self.dump_next = DUMP_BASE

    async def capture_20m(self, satellites, samples, rng_seed):
        env = self.env
        await env.start()
        await self.fw.setup_ring()
        await top_jobs.configure_front_end(env, 1, model_fw.RATE_20M, model_fw.BAND_L2)
        self.stream.rate = model_fw.RATE_20M
        rng = np.random.default_rng(rng_seed)
        played = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=satellites), samples, rng,
                                     bits=2)
        await self.stream.start_capture()
        await self.stream.play_samples(model_gen.idle(samples), played)
        self.codes_i, self.codes_q = top_fe.snapshot_codes(played, self.stream.threshold)
        await env.cycles(3 * (top_jobs.LEAD_IN + 64))
        self.t0 = await self.stream.session_tick()
        await self.stream.wait_captured(self.t0 + samples // 8 * 8 - 1, timeout_cycles=4 * samples + 10000)

    async def capture_2m(self, satellites, fe_samples, rng_seed):
        """Stream B at 2.046 Msps. Stream A runs at 20.46 Msps on the same lines, so a first
        capture of A gives the tick of B's first input sample, which the decimators need."""
        env = self.env
        await env.start()
        await self.fw.setup_ring()
        await top_jobs.configure_front_end(env, 0, model_fw.RATE_20M, model_fw.BAND_L1)
        await top_jobs.configure_front_end(env, 1, model_fw.RATE_2M, model_fw.BAND_L2)
        rng = np.random.default_rng(rng_seed)
        ports_b = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=satellites), fe_samples, rng,
                                      bits=2)
        ports_a = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE), fe_samples, rng, bits=2)
        old_tag = await arm_capture(env, 0, self.stream.threshold)
        await self.stream.play_samples(ports_a, ports_b, name="l2c_samples.txt")
        first_tick = await session_start(env, 0, old_tag)

        out = model_fe.run_stream(ports_b.i, ports_b.q, ports_b.mode, ports_b.valid, model_fw.RATE_2M,
                                  first_tick=first_tick)
        level = np.sqrt(np.mean(out.i.astype(np.float64) ** 2 + out.q.astype(np.float64) ** 2) / 2.0)
        threshold = int(round(model_gen.SNAP_THRESHOLD * level))
        self.stream.rate = model_fw.RATE_2M
        self.stream.threshold = threshold
        self.t0 = await session_start(env, 1, await arm_capture(env, 1, threshold))
        self.codes_i, self.codes_q = model_snap.job_samples(out, threshold, self.t0, model_fw.RATE_2M)
        await top_fe.check_snapshot(env, self.t0, self.codes_i, self.codes_q, count=512)

    def place(self, desc):
        """The descriptor with its start tick at the first capture and its own dump area."""
        words = list(desc)
        cells = len(model_segment.SegGrid(words).grid.sr.reshape(-1))
        fields = {"start_tick": self.t0, "dump": 1, "dump_addr": self.dump_next}
        self.dump_next += (8 * cells + 0xFFF) & ~0xFFF
        for name, value in fields.items():
            word, lsb, width = model_fw.FIELDS[name]
            mask = ((1 << width) - 1) << lsb
            whole = words[word] | words[word + 1] << 32 if lsb + width > 32 else words[word]
            whole = (whole & ~mask) | (value << lsb & mask)
            words[word] = whole & 0xFFFFFFFF
            if lsb + width > 32:
                words[word + 1] = whole >> 32 & 0xFFFFFFFF
        return words

    async def run(self, desc, timeout_cycles):
        """Push a segmented descriptor; the report and dump must equal the model's."""
        desc = self.place(desc)
        assert model_segment.samples_needed(desc) <= len(self.codes_i), "capture too short for the job"
        expected = model_segment.run(desc, self.codes_i, self.codes_q, model_job.generator(desc))
        result = await self.fw.push(desc)
        assert result.accepted, f"push refused with reason {result.reason}"
        (report,) = await self.fw.wait_reports(1, timeout_cycles=timeout_cycles)
        await self.fw.consume(1)
        words = list(expected.report)
        words[0] |= result.seq | model_fw.unpack(desc, "tag") << 32 | ST_OK << 40
        assert report.status == ST_OK, f"job status {report.status}"
        differences = [f"word {k}: design 0x{a:016x}, model 0x{b:016x}"
                       for k, (a, b) in enumerate(zip(report.words, words)) if a != b]
        assert not differences, "report differs from the model: " + "; ".join(differences[:8])
        compare_dump(self.env.mem.qwords(model_fw.unpack(desc, "dump_addr"), len(expected.dump)), expected.dump,
                     desc)
        return report, Report.decode(words), desc


def rollover_code(chip_count=ROLLOVER_CHIPS):
    """The multiplex of the first chip_count chips of CM and CL, from the code tables."""
    chips = np.empty(2 * chip_count, dtype=np.uint8)
    chips[0::2] = model_codes.cm(PRN)[:chip_count]
    chips[1::2] = model_codes.cl(PRN)[:chip_count]
    return chips


def rollover_job(passes=2, planes=3, chip_count=ROLLOVER_CHIPS, code_phase=ROLLOVER_CODE_PHASE, nrot=2,
                 win_len=ROLLOVER_PERIOD):
    fields = dict(model_cgen.l2c_fields(PRN, slot_keep=model_cgen.SLOT_CL), code_phase=code_phase,
                  gen_len=chip_count - 1, g1_reset=0)
    setup = model_fw.Job(code_length=ROLLOVER_PERIOD, chip_rate=1.023e6, stream=model_fw.STREAM_B,
                         band=model_fw.BAND_L2, rate=model_fw.RATE_20M, detector=model_fw.DET_PCND, log2n=8,
                         nrot=nrot, rot_first=0, passes=passes, planes=planes, code_planes=True, win_start=0,
                         win_len=win_len, excl_points=3, excl_bins=1, tag=0xCE, generator=fields)
    return model_segment.descriptor(setup, ROLLOVER_SEGMENTS, 2000.0)


def report_peaks(words):
    """The peak list a report describes, as the next job's CAND_SRC = 1 candidates see it."""
    peaks = []
    for word in words[8:16]:
        if word >> 63:
            peaks.append(model_pk.Peak(word & 0xFFFFFFFF, word >> 32 & 0xFFFF, word >> 48 & 0x7F, word >> 56 & 0x7F))
    return peaks


@cocotb.test()
async def cl_planes_across_code_end(tb):
    """CL code planes whose replicas run through the end of the code, bit-exact.

    The code is L2C cut to 1024 chip indices (GEN_LEN 1023), because a load seeks at one
    chip index per cycle. Three planes of 256 positions start 300 chip indices (600
    positions) before the end of the code, one position per point, so in pass 0 plane 2
    runs through the end and on from chip index 0. The signal sits in plane 2 at point
    100, and the CM slots of the replica are zero. The same run-on through the whole CL
    code's end is in acceptance_l2c_first_passes, where plane 74 crosses it.
    """
    x0 = 2 * ROLLOVER_CODE_PHASE
    start = (x0 + ROLLOVER_PLANE * ROLLOVER_PERIOD - ROLLOVER_POINT) % (2 * ROLLOVER_CHIPS)
    sat = model_gen.Satellite(code=rollover_code(), chip_rate=1.023e6,
                              carrier_hz=model_gen.CARRIER_HZ[model_fw.BAND_L2], cn0_dbhz=55.0, doppler=0.0,
                              code_phase=float(start), coupled=False)
    bench = L2cBench(tb)
    await bench.capture_20m([sat], ROLLOVER_SAMPLES, seed() + 96)
    report, model, desc = await bench.run(rollover_job(), timeout_cycles=400000)
    peak = report.peaks[0]
    position = model_segment.peak_position(desc, model_job.generator(desc), peak.plane, peak.point)
    tb._log.info("peak plane %d point %d bin %d, PSNR %.2f dB, long-code position %d", peak.plane, peak.point,
                 peak.bin, report.psnr_db, position)
    assert model.peaks[0].plane == ROLLOVER_PLANE and abs(model.peaks[0].point - ROLLOVER_POINT) <= 1, \
        f"model peak in plane {model.peaks[0].plane} at point {model.peaks[0].point}"
    assert peak.plane == ROLLOVER_PLANE
    assert abs(position - start) <= 2, f"peak position {position}, signal at {start} at data point 0"


@cocotb.test()
async def gpcdd_candidate_from_plane_above_31(tb):
    """A code-planes job puts its peak in plane 37, and a GPCDD job takes it with CAND_SRC = 1.

    Planes are carried at seven bits on the candidate path, so the peak is an active candidate.
    The GPCDD job has 16 planes, so that candidate never gets data while the peaks of lower
    planes do, and a plane cut to five bits (37 to 5) would give it the data of plane 5.
    The candidate table must also hold planes above 31 whole.
    """
    start = (HIGH_PLANE * ROLLOVER_PERIOD - ROLLOVER_POINT) % (2 * HIGH_CHIPS)
    sat = model_gen.Satellite(code=rollover_code(HIGH_CHIPS), chip_rate=1.023e6,
                              carrier_hz=model_gen.CARRIER_HZ[model_fw.BAND_L2], cn0_dbhz=55.0, doppler=0.0,
                              code_phase=float(start), coupled=False)
    bench = L2cBench(tb)
    env = bench.env
    await bench.capture_20m([sat], HIGH_SAMPLES, seed() + 98)

    # table words with planes above 31 read back whole
    written = [model_gpc.cand_word(plane, 3, 17 + plane) for plane in (33, HIGH_PLANE, 74, 127)]
    for index, word in enumerate(written):
        await env.write("gpc", f"CAND{index}", word)
    readback = [await env.read("gpc", f"CAND{index}") for index in range(len(written))]
    problems = [f"CAND{index} plane written {w >> 24 & 0x7F}, read {r >> 24 & 0x7F}"
                for index, (w, r) in enumerate(zip(written, readback)) if w != r]

    desc = rollover_job(passes=1, planes=HIGH_PLANES, chip_count=HIGH_CHIPS, code_phase=0, nrot=1,
                        win_len=ROLLOVER_PERIOD // 2)
    report, model, _ = await bench.run(desc, timeout_cycles=1_500_000)
    peak = report.peaks[0]
    tb._log.info("code-planes job: peak plane %d point %d bin %d, PSNR %.2f dB", peak.plane, peak.point, peak.bin,
                 report.psnr_db)
    assert peak.plane == HIGH_PLANE and abs(peak.point - ROLLOVER_POINT) <= 1, \
        f"peak in plane {peak.plane} at point {peak.point}, signal in plane {HIGH_PLANE} at {ROLLOVER_POINT}"
    peaks = report_peaks(model.words)

    # GPCDD on the same capture with the peaks as candidates
    job = top_confirm.confirmation_job(stream=model_fw.STREAM_B, band=model_fw.BAND_L2, passes=3,
                                       planes=GPCDD_PLANES, hoff=1, start_tick=bench.t0)
    lag_shift = 2
    await env.write("gpc", "CTRL", lag_shift)
    desc = model_gpc.with_fields(job.descriptor(), gpc_m=4, cand_n=len(peaks), cand_src=1)
    expected = model_gpc.run(desc, bench.codes_i, bench.codes_q, lag_shift, table=written, peaks=peaks)
    unit = expected.confirmation
    assert unit.candidates[0] == (HIGH_PLANE, peak.bin, peak.point), f"model candidate 0 {unit.candidates[0]}"
    result = await bench.fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (confirmed,) = await bench.fw.wait_reports(1, timeout_cycles=1_500_000)
    await bench.fw.consume(1)
    tb._log.info("GPCDD with CAND_SRC = 1: candidates %s, with data %s, TAPPED %d", unit.candidates,
                 [r.data for r in unit.results], unit.tapped)
    try:
        check_report(confirmed, expected, desc, result.seq)
    except AssertionError as error:
        problems.append(str(error))
    problems += await top_confirm.ConfirmBench.check_results(bench, unit)
    assert not problems, "; ".join(problems)
    assert not unit.results[0].data


async def acceptance_l2c_first_passes(tb):
    """Acceptance case 4 on the design: the first passes of its CM job and of its CL job, bit-exact.

    The signal is seed MGN_L2C_SEED (0 by default) of dv/model/accept_l2c.py, the seed
    whose CL code ends inside the snapshot. The CM job is the one of the ten whose rows
    hold the signal's CM phase, run for MGN_L2C_CM_PASSES passes (2 by default) with the
    grid scaling of its full pass count. The CL job is built around the true CM phase and
    bin and runs MGN_L2C_CL_PASSES passes (1 by default) of its 75 planes. Detection is
    not judged here, only equality with the model. These runs take over ten million
    core cycles and run under Verilator only.
    """
    trial = int(os.environ.get("MGN_L2C_SEED", "0"))
    cm_passes = int(os.environ.get("MGN_L2C_CM_PASSES", "2"))
    cl_passes = int(os.environ.get("MGN_L2C_CL_PASSES", "1"))
    sat, truth = accept_l2c.satellite(trial)
    bench = L2cBench(tb)
    await bench.capture_2m([sat], int(0.075 * model_gen.FS_FE), seed() + 97)

    lag = accept_l2c.cm_lag(truth)
    first_row = int(lag // 1024) // accept_l2c.CM_ROWS * accept_l2c.CM_ROWS
    full = accept_l2c.fit_passes(lambda passes: accept_l2c.cm_job(truth.prn, truth.estimate, first_row, passes))
    desc = accept_l2c.cm_job(truth.prn, truth.estimate, first_row, cm_passes)
    desc[27] = full[27]
    report, _, _ = await bench.run(desc, timeout_cycles=(cm_passes + 1) * 3_000_000)
    peak = report.peaks[0]
    tb._log.info("CM job rows %d and %d, %d passes bit-exact: peak point %d bin %d, PSNR %.2f dB, "
                 "signal at point %.1f", first_row, first_row + 1, cm_passes,
                 (first_row * 1024 + peak.point) % accept_l2c.PERIOD_POINTS, peak.bin, report.psnr_db, lag)

    carriers = [truth.estimate + (accept_l2c.ROT_FIRST + r) * accept_l2c.BIN_HZ for r in range(accept_l2c.NROT)]
    carrier = carriers[int(np.argmin(np.abs(np.asarray(carriers) - truth.doppler)))]
    shift = ((accept_l2c.CL_TARGET_POINT - round(lag)) % accept_l2c.PERIOD_POINTS) * 20460 / 20480
    code_phase = int(round(shift / 2.0)) % model_codes.CL_LENGTH
    full = accept_l2c.fit_passes(lambda passes: accept_l2c.cl_job(truth.prn, carrier, code_phase, 0, passes))
    desc = accept_l2c.cl_job(truth.prn, carrier, code_phase, 0, cl_passes)
    desc[27] = full[27]
    report, _, _ = await bench.run(desc, timeout_cycles=(cl_passes + 1) * 12_000_000)
    peak = report.peaks[0]
    tb._log.info("CL job, %d passes of 75 planes bit-exact: peak plane %d point %d, PSNR %.2f dB", cl_passes,
                 peak.plane, peak.point, report.psnr_db)


# Registered only for make acceptance-l2c-rtl, so neither the default run nor MGN_LONG=1
# in the simulator meets a run of tens of millions of cycles.
if os.environ.get("MGN_L2C_RTL") == "1":
    acceptance_l2c_first_passes = cocotb.test()(acceptance_l2c_first_passes)

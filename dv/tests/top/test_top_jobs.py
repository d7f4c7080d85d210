"""Short-code acquisition jobs on stream A at 20.46 Msps, bit-exact against the model."""
import os
import random

import cocotb
import numpy as np

import top_fe
import top_jobs
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from top_env import TopEnv
from top_fw import ST_OK, Firmware, Report

DUMP_BASE = 0x0800_0000


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class JobBench:
    """One capture of stream A, then jobs that replay it."""

    def __init__(self, tb):
        self.tb = tb
        self.env = TopEnv(tb)
        self.fw = Firmware(self.env, ring_log2=5)
        self.stream = top_jobs.StreamSetup(self.env)
        self.codes_i = None
        self.codes_q = None
        self.t0 = None
        self.dump_next = DUMP_BASE

    async def capture(self, satellites, samples, rng_seed, bits=2, wait_all=True):
        env = self.env
        await env.start()
        await self.fw.setup_ring()
        await self.stream.configure(rate=top_jobs.RATE_20M)
        rng = np.random.default_rng(rng_seed)
        source = model_gen.Stream(rate=model_gen.FS_FE, satellites=satellites)
        played = model_gen.front_end(source, samples, rng, bits=bits)
        await self.stream.start_capture()
        await self.stream.play_samples(played)
        self.codes_i, self.codes_q = top_fe.snapshot_codes(played, self.stream.threshold)
        await env.cycles(3 * (top_jobs.LEAD_IN + 64))
        self.t0 = await self.stream.session_tick()
        if wait_all:
            whole_words = samples // 8 * 8
            await self.stream.wait_captured(self.t0 + whole_words - 1, timeout_cycles=4 * samples + 10000)
            await top_fe.check_snapshot(env, self.t0, self.codes_i, self.codes_q, count=min(samples, 4096))

    def place(self, job, offset=0):
        """Descriptor words of a model Job starting offset samples into the capture."""
        job.start_tick = self.t0 + offset
        if job.dump:
            job.dump_addr = self.dump_next
            cells = job.planes * job.nrot * job.nsub * (job.win_len or job.n)
            self.dump_next += (8 * cells + 0xFFF) & ~0xFFF
        return job.descriptor()

    async def run(self, job, offset=0, timeout_cycles=2_000_000):
        """Push a model Job, wait for the report and compare report and dump with the model."""
        desc = self.place(job, offset)
        needed = top_jobs.samples_needed(desc)
        assert offset + needed <= len(self.codes_i), "capture too short for the job"
        expected = model_job.run(desc, self.codes_i[offset:], self.codes_q[offset:])
        result = await self.fw.push(desc)
        assert result.accepted, f"push refused with reason {result.reason}"
        (report,) = await self.fw.wait_reports(1, timeout_cycles=timeout_cycles)
        await self.fw.consume(1)
        check_report(report, expected, desc, result.seq)
        if model_fw.unpack(desc, "dump"):
            address = model_fw.unpack(desc, "dump_addr")
            words = self.env.mem.qwords(address, len(expected.dump))
            compare_dump(words, expected.dump, desc)
        return report, expected


def check_report(report, expected, desc, seq):
    words = list(expected.report)
    words[0] |= seq | model_fw.unpack(desc, "tag") << 32 | ST_OK << 40
    model = Report.decode(words)
    assert report.status == ST_OK, f"job status {report.status}"
    assert report.seq == seq
    differences = [f"word {k}: design 0x{a:016x}, model 0x{b:016x}"
                   for k, (a, b) in enumerate(zip(report.words, words)) if a != b]
    assert not differences, "report differs from the model: " + "; ".join(differences[:8])
    assert model.peaks_valid == report.peaks_valid


def compare_dump(words, expected, desc):
    expected = [int(word) & (2**64 - 1) for word in expected]
    mismatches = [k for k, (a, b) in enumerate(zip(words, expected)) if a != b]
    assert len(words) == len(expected)
    if mismatches:
        first = mismatches[0]
        raise AssertionError(f"{len(mismatches)} of {len(expected)} dump words differ, first at {first}: "
                             f"design 0x{words[first]:016x}, model 0x{expected[first]:016x}")


def satellite(code=255, cn0=52.0, doppler=0.0, code_phase=37.25, data=None, data_periods=20):
    chips = model_codes.test127() if code == 127 else model_codes.test255()
    return model_gen.Satellite(code=chips, chip_rate=1.023e6, cn0_dbhz=cn0, doppler=doppler,
                               code_phase=code_phase, data=data, data_periods=data_periods)


def job(code=255, **fields):
    values = dict(tag=0x40, thresh_db=6.0)
    values.update(fields)
    return top_jobs.short_job_model(code=code, **values)


@cocotb.test()
async def coherent_127_256(tb):
    """Coherent job, 127-chip code, 256 points, four rotation bins, dump and report bit-exact."""
    bench = JobBench(tb)
    await bench.capture([satellite(code=127, doppler=800.0)], samples=16000, rng_seed=seed())
    await bench.run(job(code=127, log2n=8, detector=model_fw.DET_COH, nrot=4, rot_first=-2, passes=2,
                        dump=True, det_scale=model_fw.det_scale(ref_exp=-4, stat_shift=8)),
                    offset=100)


@cocotb.test()
async def pcnd_255_512_planes(tb):
    """PCND, 255-chip code, 512 points, eight rotations by two sub-offsets, two planes, a window."""
    bench = JobBench(tb)
    await bench.capture([satellite(doppler=-1500.0, code_phase=101.5)], samples=24000, rng_seed=seed() + 1)
    await bench.run(job(log2n=9, detector=model_fw.DET_PCND, nrot=8, nsub=2, sub_step=500.0, rot_first=-4,
                        planes=2, hoff=1, passes=3, win_start=120, win_len=200, dump=True))


@cocotb.test()
async def pcdd_after_coherent(tb):
    """PCDD 250 Hz off the carrier right after a coherent job, from a random start state."""
    bench = JobBench(tb)
    await bench.capture([satellite(doppler=250.0)], samples=28000, rng_seed=seed() + 2)
    await bench.run(job(log2n=9, detector=model_fw.DET_COH, nrot=4, rot_first=-2, passes=2, dump=True,
                        det_scale=model_fw.det_scale(ref_exp=-2, stat_shift=6)))
    await bench.run(job(log2n=9, detector=model_fw.DET_PCDD, nrot=4, rot_first=-2, passes=5, dump=True,
                        det_scale=model_fw.det_scale(ref_exp=0, prev_exp=-6)))


@cocotb.test()
async def outer_bin_many_passes(tb):
    """Signal near rotation bin +7 over 16 passes: the per-bin code-phase offsets follow the model."""
    bench = JobBench(tb)
    bin_hz = 1.023e6 / 127
    await bench.capture([satellite(code=127, cn0=50.0, doppler=7 * bin_hz * 0.998)], samples=42000,
                        rng_seed=seed() + 3)
    report, _ = await bench.run(job(code=127, log2n=8, detector=model_fw.DET_PCND, nrot=16, rot_first=-8,
                                    passes=16, dump=True))
    assert report.peaks_valid > 0
    # with the default scaling the grid holds the signal, so the offsets had something to follow
    assert not report.grid_sat, "grid saturated, so the peak says nothing about the offsets"
    assert report.peaks[0].bin == 15, f"strongest peak in bin {report.peaks[0].bin}, signal in bin 15"



@cocotb.test()
async def prefilter_orders(tb):
    """Coherent pre-filter folding P = 2 and 3 code periods per block."""
    bench = JobBench(tb)
    await bench.capture([satellite(code=127, cn0=48.0, doppler=300.0)], samples=24000, rng_seed=seed() + 4)
    for periods in (2, 3):
        await bench.run(job(code=127, log2n=8, detector=model_fw.DET_PCND, nrot=4, rot_first=-2, p=periods,
                            passes=2, dump=True))


@cocotb.test()
async def random_jobs(tb):
    """Random valid short-code jobs on a fixed seed, each bit-exact to the model.

    One job by default, three with MGN_LONG=1, and MGN_RANDOM_JOBS sets the count
    (the coverage run asks for 30).
    """
    rng = random.Random(seed() * 104729)
    bench = JobBench(tb)
    long_run = os.environ.get("MGN_LONG") == "1"
    count = int(os.environ.get("MGN_RANDOM_JOBS", "3" if long_run else "1"))
    await bench.capture([satellite(code=127, cn0=50.0, doppler=rng.uniform(-2000.0, 2000.0),
                                   code_phase=rng.uniform(0, 127))], samples=100000 if count > 1 else 36000,
                        rng_seed=seed() + 5)
    for index in range(count):
        log2n = rng.choice([8, 9])
        nrot = rng.choice([1, 2, 4, 8])
        win_len = rng.choice([0, rng.randint(1, 1 << log2n)])
        scale = model_fw.det_scale(ref_exp=rng.randint(-4, 2), prev_exp=rng.randint(-8, -4),
                                   stat_shift=rng.randint(0, 10))
        fields = dict(log2n=log2n, nrot=nrot, nsub=rng.choice([1, 2]), sub_step=500.0, rot_first=-(nrot // 2),
                      planes=rng.choice([1, 2, 3]), hoff=rng.randint(0, 2), passes=rng.randint(1, 4),
                      p=rng.choice([1, 2]), win_start=rng.randrange(1 << log2n), win_len=win_len,
                      detector=rng.choice([model_fw.DET_COH, model_fw.DET_PCND, model_fw.DET_PCDD]),
                      excl_points=rng.randint(1, 4), dump=True, det_scale=scale)
        tb._log.info("random job %d of %d: %s", index + 1, count, fields)
        await bench.run(job(code=127, **fields), offset=rng.randrange(2000))

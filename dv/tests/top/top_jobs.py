"""Stream set-up, stimulus and job helpers of the top bench, built on the model package."""
import itertools
import random

import numpy as np

from mgn_model import cgen as model_cgen
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import wipe as model_wipe

RATE_2M = model_fw.RATE_2M
RATE_4M = model_fw.RATE_4M
RATE_20M = model_fw.RATE_20M
TICKS_PER_SAMPLE = {RATE_2M: 10, RATE_4M: 5, RATE_20M: 1}

# quiet lines in front of every sample file, so capture starts on a known line
LEAD_IN = 64


def pause_factory(seed, busy):
    """Factory of pause generators for the AXI channels: paused with probability busy."""
    rng = random.Random(seed)

    def factory():
        local = random.Random(rng.random())
        return (local.random() < busy for _ in itertools.count())

    return factory


def lead_in(samples):
    """The samples behind LEAD_IN cycles without a valid sample."""
    quiet = model_gen.idle(LEAD_IN)
    return model_gen.FrontEndSamples(
        *(np.concatenate([getattr(quiet, name), getattr(samples, name)]) for name in ("i", "q", "mode", "valid")))


class StreamSetup:
    """Front end and snapshot set-up through APB, and the samples played into the ports."""

    def __init__(self, env, stream=0):
        self.env = env
        self.stream = stream
        self.rate = RATE_20M
        # 2-bit input lands on output levels 16 and 48, so 32 keeps both levels apart
        self.threshold = 32
        self.bits = 2
        self.played_a = None
        self.played_b = None

    async def configure(self, rate=RATE_20M, both=False, band=0):
        """Set the stream rate and band of stream A (and B with both) in the front-end window."""
        self.rate = rate
        assert "fe" in self.env.regs, "no register table for the front-end window"
        await configure_front_end(self.env, 0, rate, band)
        if both:
            await configure_front_end(self.env, 1, rate, band)

    async def play_samples(self, samples_a, samples_b=None, name="samples.txt"):
        """Play front-end samples (model FrontEndSamples) after LEAD_IN quiet lines."""
        count = len(samples_a.i)
        if samples_b is None:
            samples_b = model_gen.idle(count)
        self.played_a = samples_a
        self.played_b = samples_b
        path = self.env.build_dir / name
        model_gen.write_sample_file(path, lead_in(samples_a), lead_in(samples_b))
        self.env.player.play(path)

    async def play_noise(self, cycles, both=False, seed=1):
        rng = np.random.default_rng(seed)
        stream = model_gen.Stream(rate=model_gen.FS_FE)
        samples_a = model_gen.front_end(stream, cycles, rng, bits=self.bits)
        samples_b = model_gen.front_end(stream, cycles, rng, bits=self.bits) if both else None
        await self.play_samples(samples_a, samples_b)

    async def start_capture(self, one_shot=False, threshold=None):
        if threshold is not None:
            self.threshold = threshold
        await self.env.write("snap", "THRESH", self.threshold)
        await self.env.write("snap", "CTRL", 0)
        await self.env.write("snap", "CTRL", 1 | int(one_shot) << 1 | self.stream << 2)

    async def read_tick(self, name):
        low = await self.env.read("snap", f"{name}_LO")
        high = await self.env.read("snap", f"{name}_HI")
        return low | (high & 0xFFFF) << 32

    async def session_tag(self):
        return await self.env.read("snap", "STATUS") >> 16

    async def session_tick(self):
        return await self.read_tick("SESSION_TICK")

    async def last_tick(self):
        return await self.read_tick("LAST_TICK")

    async def wait_captured(self, tick, timeout_cycles=2_000_000):
        """Wait until capture holds the sample of this tick. Capture writes whole words of
        eight samples, so the bench asks only for samples of complete words."""
        waited = 0
        while await self.last_tick() < tick:
            assert waited < timeout_cycles, f"capture did not reach tick {tick}"
            await self.env.cycles(1000)
            waited += 1000

    async def gap_status_check(self, expect_a, expect_b):
        await front_end_gap_check(self.env, expect_a, expect_b)


async def configure_front_end(env, stream, rate, band, if_freq=0):
    """Stream rate, band and IF through the front-end registers, with DC removal off."""
    prefix = "AB"[stream]
    await env.write("fe", f"{prefix}_DC_CTRL", 0)
    await env.write("fe", f"{prefix}_IF_FREQ", if_freq)
    await env.write("fe", f"{prefix}_CTRL", 1 | rate << 1 | band << 3)


async def front_end_gap_check(env, expect_a, expect_b):
    """The front end's own gap status bits and counters show the gaps."""
    status = await env.read("fe", "STATUS")
    assert bool(status & 1) == expect_a, f"fe STATUS.GAP_A is {status & 1}"
    assert bool(status & 2) == expect_b, f"fe STATUS.GAP_B is {status >> 1 & 1}"
    if expect_a:
        assert await env.read("fe", "A_GAP_COUNT") > 0
    if expect_b:
        assert await env.read("fe", "B_GAP_COUNT") > 0


def short_job_model(rate=RATE_20M, code=255, log2n=8, passes=2, detector=model_fw.DET_PCND, **fields):
    """A short-code job in physical terms (model Job)."""
    generator = model_cgen.test127_fields() if code == 127 else model_cgen.test255_fields()
    values = dict(code_length=code, rate=rate, log2n=log2n, passes=passes, detector=detector,
                  generator=generator)
    values.update(fields)
    return model_fw.Job(**values)


async def short_job(stream, passes=2, tag=0, live=False, dump=False, dump_addr=0, **fields):
    """Descriptor words of a short job on the captured stream.

    The job starts at the oldest captured sample, or ahead of capture with live set.
    """
    start = await stream.last_tick() + 2000 if live else await stream.session_tick()
    job = short_job_model(rate=stream.rate, passes=passes, tag=tag, dump=dump, dump_addr=dump_addr,
                          start_tick=start, **fields)
    return job.descriptor()


def dump_words_expected(words):
    cfg = model_job.det.DetConfig.from_descriptor(words)
    return model_fw.unpack(words, "planes") * cfg.bins * cfg.window


def samples_needed(words):
    return model_wipe.samples_needed(words)


def reference_code(length):
    return model_codes.test127() if length == 127 else model_codes.test255()

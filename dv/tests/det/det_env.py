"""Drivers and monitors for the grid accumulation bench."""
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from det_ref import Frame, Grid, signed
from mgn_watchdog import wait_until
import regbus
from unit_reset import start_unit

WAIT_CYCLES = 100_000


def random_frames(job, rng, amplitude=2000, exp_choices=(0,), signal=None):
    """Every pass of every plane, bins in order; signal = (plane, bin, point, amplitude, turn)."""
    frames = []
    for pass_index in range(job.passes):
        for plane in range(job.planes):
            exp = rng.choice(exp_choices)
            for bin_index in range(job.bins):
                cells = [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
                         for _ in range(job.points)]
                if signal is not None and signal[0] == plane and signal[1] == bin_index:
                    _, _, point, level, turn = signal
                    index = (point + job.offset(bin_index, pass_index)) % job.points
                    phase = [(level, 0), (0, level), (-level, 0), (0, -level)][(turn * pass_index) % 4]
                    cells[index] = (max(-32768, min(32767, cells[index][0] + phase[0])),
                                    max(-32768, min(32767, cells[index][1] + phase[1])))
                frames.append(Frame(pass_index, plane, bin_index, exp, cells,
                                    last_pass=pass_index == job.passes - 1))
    frames[-1].last = True
    return frames


INPUTS = ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_start", "ctl_job_desc",
          "ctl_job_abort", "fft_out_valid", "fft_out_re", "fft_out_im", "fft_out_idx", "fft_out_sof", "fft_out_eof",
          "fft_out_pass", "fft_out_plane", "fft_out_bin", "fft_out_seg", "fft_out_row", "fft_out_exp",
          "fft_out_last_pass", "fft_out_last", "pk_zone_req", "pk_zone_none", "pk_zone_plane", "pk_zone_bin",
          "pk_zone_point", "use_pk", "ctl_rb_req_pk", "fft_sat_count", "ctl_rpt_idx")


class DetBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.writebacks = []
        self.eofs = 0
        self.zone = []
        self.dump_words = []
        self.dump_last_seen = 0
        self.acc_done = 0
        self.done = 0
        self.pk_done = 0
        self.dump_ready_prob = 1.0
        self.wb_after_abort = 0
        self.watch_abort = False

    @classmethod
    async def started(cls, dut, seed=1):
        bench = cls(dut, seed)
        await bench.start()
        return bench

    async def start(self):
        await start_unit(self.dut, INPUTS, ones=["ctl_dump_ready"])
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.dump_sink())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if dut.det_wb_valid.value:
                self.writebacks.append((int(dut.det_wb_value.value), int(dut.det_wb_point.value),
                                        int(dut.det_wb_bin.value), int(dut.det_wb_plane.value),
                                        bool(dut.det_wb_final.value)))
                if self.watch_abort:
                    self.wb_after_abort += 1
            if dut.det_wb_eof.value:
                self.eofs += 1
            if dut.det_zone_valid.value:
                self.zone.append(int(dut.det_zone_value.value))
            if dut.det_acc_done.value:
                self.acc_done += 1
            if dut.det_done.value:
                self.done += 1
            if dut.pk_done.value:
                self.pk_done += 1

    async def dump_sink(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            dut.ctl_dump_ready.value = 1 if self.rng.random() < self.dump_ready_prob else 0
            await ReadOnly()
            # both values now hold up to the next edge, which takes the word
            if dut.det_dump_valid.value and dut.ctl_dump_ready.value:
                self.dump_words.append(int(dut.det_dump_data.value))
                if dut.det_dump_last.value:
                    self.dump_last_seen += 1

    async def job_start(self, job):
        dut = self.dut
        # the controller starts a job only when every unit is idle
        await wait_until(dut.clk_core, lambda: dut.det_idle.value and dut.pk_idle.value, WAIT_CYCLES,
                         "det_idle and pk_idle before the job start")
        dut.ctl_job_desc.value = job.descriptor()
        dut.ctl_job_start.value = 1
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        for _ in range(2):
            await RisingEdge(dut.clk_core)

    async def send_frames(self, job, frames, gaps=(0,), abort_at=None):
        """Send frames with a gap drawn from gaps before each; abort_at = (frame, cell)."""
        dut = self.dut
        for number, frame in enumerate(frames):
            gap = self.rng.choice(gaps)
            for _ in range(gap):
                await RisingEdge(dut.clk_core)
            await wait_until(dut.clk_core, lambda: dut.det_frame_ready.value, WAIT_CYCLES,
                             f"det_frame_ready before frame {number}")
            stream = frame.stream(job.log2n)
            for position, (index, re, im) in enumerate(stream):
                if abort_at == (number, position):
                    dut.fft_out_valid.value = 0
                    dut.ctl_job_abort.value = 1
                    await RisingEdge(dut.clk_core)
                    dut.ctl_job_abort.value = 0
                    return
                dut.fft_out_valid.value = 1
                dut.fft_out_re.value = re & 0xFFFF
                dut.fft_out_im.value = im & 0xFFFF
                dut.fft_out_idx.value = index
                dut.fft_out_sof.value = int(position == 0)
                dut.fft_out_eof.value = int(position == len(stream) - 1)
                dut.fft_out_pass.value = frame.pass_index
                dut.fft_out_plane.value = frame.plane
                dut.fft_out_bin.value = frame.bin_index
                dut.fft_out_seg.value = getattr(frame, "seg", 0)
                dut.fft_out_row.value = getattr(frame, "row", 0)
                dut.fft_out_exp.value = frame.exp & 63
                dut.fft_out_last_pass.value = int(frame.last_pass)
                dut.fft_out_last.value = int(frame.last)
                await RisingEdge(dut.clk_core)
            dut.fft_out_valid.value = 0
            dut.fft_out_sof.value = 0
            dut.fft_out_eof.value = 0

    async def report(self):
        words = []
        for index in range(32):
            self.dut.ctl_rpt_idx.value = index
            await Timer(1, unit="ps")
            words.append(int(self.dut.pk_rpt_word.value))
        return words

    async def zone_request(self, plane, bin_index, point, none=False):
        dut = self.dut
        dut.pk_zone_req.value = 1
        dut.pk_zone_none.value = int(none)
        dut.pk_zone_plane.value = plane
        dut.pk_zone_bin.value = bin_index
        dut.pk_zone_point.value = point
        await RisingEdge(dut.clk_core)
        dut.pk_zone_req.value = 0
        dut.pk_zone_none.value = 0

    async def wait_for(self, attribute, count, limit):
        for _ in range(limit):
            if getattr(self, attribute) >= count:
                return True
            await RisingEdge(self.dut.clk_core)
        return False

    async def reg_access(self, addr, write=False, data=0):
        value, error, cycles = await regbus.access_rising(self.dut, "det", addr, write, data)
        return value, bool(error), cycles


async def run_job(bench, job, frames, gaps=(0,), zone=None, zone_none=False, limit=200000,
                  grid=None):
    """Run a whole job; zone = (plane, bin, point) or None for the strongest final cell."""
    grid = grid if grid is not None else Grid(job)
    for frame in frames:
        grid.frame(frame)
    start_wb = len(bench.writebacks)
    start_zone = len(bench.zone)
    start_dump = len(bench.dump_words)
    start_done = bench.done
    start_acc = bench.acc_done
    await bench.job_start(job)
    await bench.send_frames(job, frames, gaps=gaps)
    assert await bench.wait_for("acc_done", start_acc + 1, limit), "det_acc_done never came"
    if zone is None:
        finals = [wb for wb in grid.result.writebacks if wb[4]]
        best = max(finals, key=lambda wb: wb[0])
        zone = (best[3], best[2], best[1])
    await bench.zone_request(*zone, none=zone_none)
    assert await bench.wait_for("done", start_done + 1, limit), "det_done never came"
    return dict(grid=grid, writebacks=bench.writebacks[start_wb:], zone=bench.zone[start_zone:],
                dump=bench.dump_words[start_dump:], zone_cell=zone)


async def abort_settles(bench, quiet_cycles):
    """After an abort from send_frames: idle within 40 cycles, then quiet_cycles more with no write-back from
    the second cycle after the abort on and no done pulse."""
    dut = bench.dut
    bench.watch_abort = False
    for cycle in range(40):
        await ReadOnly()
        if cycle == 1:
            bench.watch_abort = True
        if dut.det_idle.value:
            break
        await RisingEdge(dut.clk_core)
    else:
        raise AssertionError("not idle 40 cycles after the abort")
    for _ in range(quiet_cycles):
        await RisingEdge(dut.clk_core)
    assert bench.wb_after_abort == 0, f"{bench.wb_after_abort} write-backs after the abort"
    bench.watch_abort = False
    assert bench.done == 0 and bench.acc_done == 0


async def run_checked(bench, job, frames, expect_dump=False, zone_none=False, **options):
    """Run a whole job and check it against the reference; returns what run_job returns."""
    result = await run_job(bench, job, frames, zone_none=zone_none, **options)
    check_job(result, job, expect_dump=expect_dump, zone_none=zone_none)
    return result


def check_job(result, job, expect_dump=False, zone_none=False):
    grid = result["grid"]
    expected = grid.result.writebacks
    got = result["writebacks"]
    assert len(got) == len(expected), f"{len(got)} write-backs, expected {len(expected)}"
    for number, (have, want) in enumerate(zip(got, expected)):
        assert have == want, f"write-back {number}: got {have}, expected {want}"
    if expect_dump:
        want_dump = grid.dump()
        assert len(result["dump"]) == len(want_dump), (
            f"{len(result['dump'])} dump words, expected {len(want_dump)}")
        for number, (have, want) in enumerate(zip(result["dump"], want_dump)):
            assert have == want, f"dump word {number}: got {have:#018x}, expected {want:#018x}"
    else:
        assert not result["dump"], "dump words without DUMP"
    if zone_none:
        assert not result["zone"], "zone cells after pk_zone_none"
    else:
        want_zone = sorted(grid.zone_values(*result["zone_cell"]))
        assert sorted(result["zone"]) == want_zone, (
            f"zone values differ: {len(result['zone'])} cells against {len(want_zone)}")


def signed32(value):
    return signed(value, 32)

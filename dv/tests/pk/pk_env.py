"""Grid-side driver for the peak search bench: write-backs, zone read-back and det_done."""
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from det_ref import near
from pk_ref import PeakSearch
from mgn_watchdog import wait_until
import regbus
from unit_reset import start_unit

WAIT_CYCLES = 100_000


class FinalCells:
    """The final-pass cells sent so far, standing in for the grid."""

    def __init__(self, job):
        self.job = job
        self.values = {}

    def near(self, plane_a, bin_a, point_a, plane_b, bin_b, point_b):
        return near(self.job, plane_a, bin_a, point_a, plane_b, bin_b, point_b)

    def zone_values(self, plane, bin_index, point):
        return [value for (cell_plane, cell_bin, cell_point), value in self.values.items()
                if self.near(plane, bin_index, point, cell_plane, cell_bin, cell_point)]


class PkBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.done = 0
        self.zone_requests = []

    async def start(self):
        await start_unit(self.dut, ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_start",
                                    "ctl_job_desc", "ctl_job_abort", "det_wb_valid", "det_wb_value", "det_wb_point",
                                    "det_wb_bin", "det_wb_plane", "det_wb_final", "det_wb_eof", "det_acc_done",
                                    "det_passes_done", "det_zone_valid", "det_zone_value", "det_done",
                                    "det_sat_count", "fft_sat_count", "ctl_rpt_idx"))
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_core)
            await ReadOnly()
            if dut.pk_done.value:
                self.done += 1
            if dut.pk_zone_req.value:
                self.zone_requests.append((bool(dut.pk_zone_none.value), int(dut.pk_zone_plane.value),
                                           int(dut.pk_zone_bin.value), int(dut.pk_zone_point.value)))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_core)

    async def job_start(self, job):
        dut = self.dut
        await wait_until(dut.clk_core, lambda: dut.pk_idle.value, WAIT_CYCLES, "pk_idle before the job start")
        dut.ctl_job_desc.value = job.descriptor()
        dut.ctl_job_start.value = 1
        await RisingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        await self.cycles(2)

    async def send(self, cells, gap_prob=0.0):
        """cells: (value, point, bin, plane, final) in stream order."""
        dut = self.dut
        for value, point, bin_index, plane, final in cells:
            while self.rng.random() < gap_prob:
                dut.det_wb_valid.value = 0
                await RisingEdge(dut.clk_core)
            dut.det_wb_valid.value = 1
            dut.det_wb_value.value = value
            dut.det_wb_point.value = point
            dut.det_wb_bin.value = bin_index
            dut.det_wb_plane.value = plane
            dut.det_wb_final.value = int(final)
            await RisingEdge(dut.clk_core)
        dut.det_wb_valid.value = 0

    async def finish(self, zone_values, passes_done, fft_sat, grid_sat, limit=4000):
        dut = self.dut
        dut.det_passes_done.value = passes_done
        dut.fft_sat_count.value = fft_sat
        dut.det_sat_count.value = grid_sat
        requests = len(self.zone_requests)
        done = self.done
        dut.det_acc_done.value = 1
        await RisingEdge(dut.clk_core)
        dut.det_acc_done.value = 0
        for _ in range(200):
            if len(self.zone_requests) > requests:
                break
            await RisingEdge(dut.clk_core)
        else:
            raise AssertionError("no pk_zone_req after det_acc_done")
        request = self.zone_requests[-1]
        await self.cycles(self.rng.randint(1, 30))
        if not request[0]:
            for value in zone_values(request):
                dut.det_zone_valid.value = 1
                dut.det_zone_value.value = value
                await RisingEdge(dut.clk_core)
            dut.det_zone_valid.value = 0
        await self.cycles(self.rng.randint(1, 5))
        dut.det_done.value = 1
        await RisingEdge(dut.clk_core)
        dut.det_done.value = 0
        for cycles in range(limit):
            if self.done > done:
                return request, cycles
            await RisingEdge(dut.clk_core)
        raise AssertionError("no pk_done")

    async def report(self):
        dut = self.dut
        words = []
        for index in range(32):
            dut.ctl_rpt_idx.value = index
            await Timer(1, unit="ps")
            words.append(int(dut.pk_rpt_word.value))
        return words

    async def reg_access(self, addr, write=False, data=0):
        value, error, _ = await regbus.access_rising(self.dut, "pk", addr, write, data)
        return value, bool(error)


async def run_pk_job(bench, job, cells, passes_done=None, fft_sat=0, grid_sat=0, gap_prob=0.0):
    finals = FinalCells(job)
    for value, point, bin_index, plane, final in cells:
        if final:
            finals.values[(plane, bin_index, point)] = value
    model = PeakSearch(job, finals)
    model.run(cells)
    await bench.job_start(job)
    await bench.send(cells, gap_prob=gap_prob)
    request, latency = await bench.finish(lambda request: finals.zone_values(*request[1:]),
                                          job.passes if passes_done is None else passes_done,
                                          fft_sat, grid_sat)
    expected_request = model.zone_request()
    if expected_request is None:
        assert request[0], "zone request should say there is no peak"
    else:
        assert not request[0] and request[1:] == expected_request, (
            f"zone request {request}, expected {expected_request}")
    words = await bench.report()
    expected = model.report(job.passes if passes_done is None else passes_done, fft_sat, grid_sat)
    for index, (have, want) in enumerate(zip(words, expected)):
        assert have == want, f"report word {index}: got {have:#018x}, expected {want:#018x}"
    return model, words, latency

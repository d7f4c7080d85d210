"""Confirmation jobs of the top bench: candidate tables, GPCDD and MCDD runs, result registers."""
import top_jobs
from mgn_model import codes as model_codes
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import gpc as model_gpc
from mgn_model import job as model_job
from test_top_jobs import JobBench, check_report


def confirmation_job(code=127, detector=model_fw.DET_GPCDD, **fields):
    """A short-code confirmation job with the tap outputs scaled near 2^11."""
    values = dict(tag=0x50, thresh_db=6.0, detector=detector)
    values.update(fields)
    job = top_jobs.short_job_model(code=code, **values)
    job.det_scale = model_gpc.det_scale(job)
    return job


def signal_cells(desc, codes_i, codes_q, count=3):
    """Grid cells of the strongest model peaks of the same job run as PCND, strongest first."""
    words = list(desc)
    words[0] = (words[0] & ~(7 << 5)) | model_fw.DET_PCND << 5
    result = model_job.run(words, codes_i, codes_q)
    return [(peak.plane, peak.bin, peak.point) for peak in result.peaks.peaks[:count]]


def nh_satellite(bits, phase, doppler, code_phase=10.25, cn0=50.0):
    """127-chip signal whose code period j carries overlay bit (j + phase) mod L."""
    overlay = tuple(int(bits[(j + phase) % len(bits)]) for j in range(len(bits)))
    return model_gen.Satellite(code=model_codes.test127(), chip_rate=1.023e6, cn0_dbhz=cn0, doppler=doppler,
                               code_phase=code_phase, overlay=overlay)


class ConfirmBench(JobBench):
    """JobBench with the confirmation window: candidate table, lag shift and results."""

    def __init__(self, tb):
        super().__init__(tb)
        self.table = [0] * model_gpc.CANDS_MAX
        self.previous_peaks = []

    async def load_table(self, cells):
        for index, cell in enumerate(cells):
            word = model_gpc.cand_word(*cell)
            if self.table[index] != word:
                await self.env.write("gpc", f"CAND{index}", word)
                self.table[index] = word

    async def run_confirmation(self, job, offset=0, branches=2, cells=(), cand_n=None, cand_src=0, lag_shift=0,
                               timeout_cycles=2_000_000):
        """Push a GPCDD or MCDD job, compare its report and the result registers with the model."""
        env = self.env
        if cells:
            await self.load_table(cells)
        cand_n = cand_n or len(cells)
        await env.write("gpc", "CTRL", lag_shift)
        desc = model_gpc.with_fields(self.place(job, offset), gpc_m=branches, cand_n=cand_n, cand_src=cand_src)
        expected = model_gpc.run(desc, self.codes_i[offset:], self.codes_q[offset:], lag_shift,
                                 table=self.table, peaks=self.previous_peaks)
        result = await self.fw.push(desc)
        assert result.accepted, f"push refused with reason {result.reason}"
        (report,) = await self.fw.wait_reports(1, timeout_cycles=timeout_cycles)
        await self.fw.consume(1)
        self.previous_peaks = list(expected.peaks.peaks)
        problems = []
        try:
            check_report(report, expected, desc, result.seq)
        except AssertionError as error:
            problems.append(str(error))
        problems += await self.check_results(expected.confirmation)
        assert not problems, "; ".join(problems)
        return report, expected

    async def run_plain(self, job, offset=0):
        """A job of another detector; its peaks become the next CAND_SRC = 1 candidates."""
        report, expected = await self.run(job, offset)
        self.previous_peaks = list(expected.peaks.peaks)
        return report, expected

    async def check_results(self, unit):
        """STATUS, TAPPED and every candidate's result registers against the model."""
        env = self.env
        problems = []
        status = await env.read("gpc", "STATUS")
        expected_status = 1 | 1 << 1 | int(unit.lag_sat) << 2 | int(unit.dft_sat) << 3
        if status & 0xF != expected_status:
            problems.append(f"gpc STATUS 0x{status:x}, model 0x{expected_status:x}")
        tapped = await env.read("gpc", "TAPPED")
        if tapped != unit.tapped:
            problems.append(f"TAPPED {tapped}, model {unit.tapped}")
        for index, result in enumerate(unit.results):
            await env.write("gpc", "RES_SEL", index)
            info = await env.read("gpc", "RES_INFO")
            expected_info = (int(result.data) | int(result.amb_lo) << 1 | int(result.amb_hi) << 2
                             | int(result.lower_seen) << 3 | int(result.upper_seen) << 4
                             | int(result.centre_seen) << 5 | result.k << 8 | result.phase << 16)
            stat = await env.read("gpc", "RES_STAT_LO") | await env.read("gpc", "RES_STAT_HI") << 32
            following = await env.read("gpc", "RES_NEXT_LO") | await env.read("gpc", "RES_NEXT_HI") << 32
            roles = [await env.read("gpc", name) for name in ("RES_CENTRE", "RES_LOWER", "RES_UPPER")]
            seen = (info, stat, following, roles)
            model = (expected_info, result.stat, result.next, [result.centre, result.lower, result.upper])
            if seen != model:
                problems.append(f"candidate {index}: design info 0x{info:x} stat {stat} next {following} "
                                f"roles {roles}, model info 0x{expected_info:x} stat {result.stat} next "
                                f"{result.next} roles {model[3]}")
        return problems[:6]


def nh_bits_value(bits):
    return sum(int(bit) << index for index, bit in enumerate(bits))


def mcdd_job(bits, passes, **fields):
    """MCDD job: P = 1, overlay length and bits in the generator fields, overlay not applied."""
    job = confirmation_job(detector=model_fw.DET_MCDD, passes=passes, **fields)
    job.generator = dict(job.generator, ovl_len=len(bits), ovl_en=0, overlay=nh_bits_value(bits))
    return job


def nh_codes(length):
    return model_codes.NH10 if length == 10 else model_codes.NH20

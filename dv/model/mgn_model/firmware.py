"""Firmware helpers: job descriptors from physical parameters, and report decoding."""
import math
from dataclasses import dataclass, field

from . import boc, gen

DESC_WORDS = 32

# CTRL values
STREAM_A, STREAM_B = 0, 1
BAND_L1, BAND_L2, BAND_L5 = 0, 1, 2
RATE_2M, RATE_4M, RATE_20M = 0, 1, 2
DET_COH, DET_PCND, DET_PCDD, DET_GPCDD, DET_MCDD = range(5)
GEN_GOLD, GEN_SINGLE, GEN_CMCL = 0, 1, 2

# (word, lsb, width) of every descriptor field
FIELDS = {
    "stream": (0, 0, 1),
    "band": (0, 1, 2),
    "rate": (0, 3, 2),
    "detector": (0, 5, 3),
    "dump": (0, 8, 1),
    "excise": (0, 9, 1),
    "segment": (0, 10, 1),
    "pcdd_real": (0, 11, 1),
    "segments": (0, 16, 8),
    "log2n": (0, 12, 4),
    "tag": (0, 24, 8),
    "nrot": (1, 0, 8),
    "nsub": (1, 8, 4),
    "planes": (1, 16, 7),
    "code_planes": (1, 23, 1),
    "hoff": (1, 24, 8),
    "rot_first": (2, 0, 16),
    "rot_step": (2, 16, 16),
    "passes": (3, 0, 16),
    "p": (3, 16, 5),
    "win_start": (4, 0, 16),
    "win_len": (4, 16, 16),
    "start_tick": (5, 0, 48),
    "spp": (7, 0, 48),
    "point_rate": (9, 0, 32),
    "carr_freq": (10, 0, 32),
    "carr_rate": (11, 0, 32),
    "carr_phase": (12, 0, 32),
    "sub_freq": (13, 0, 32),
    "rot_freq": (14, 0, 32),
    "code_slip": (15, 0, 32),
    "gen_mode": (16, 0, 2),
    "g1_len": (16, 4, 5),
    "g2_len": (16, 9, 5),
    "ovl_len": (16, 14, 5),
    "ovl_en": (16, 19, 1),
    "slot_keep": (16, 20, 2),
    "ovl_mem": (16, 22, 1),
    "boc_k": (16, 24, 4),
    "boc_cos": (16, 28, 1),
    "gen_len": (17, 0, 20),
    "g1_taps": (18, 0, 27),
    "g1_init": (19, 0, 27),
    "g2_taps": (20, 0, 27),
    "g2_init": (21, 0, 27),
    "g1_reset": (22, 0, 20),
    "overlay": (23, 0, 20),
    "chip_rate": (24, 0, 32),
    "code_phase": (25, 0, 20),
    "scale": (26, 0, 32),
    "det_scale": (27, 0, 32),
    "thresh": (28, 0, 16),
    "dump_addr": (29, 0, 32),
    "excl_points": (30, 0, 13),
    "excl_bins": (30, 16, 8),
    "sub_slip": (31, 0, 32),
}


def pack(values):
    """Descriptor words from a dict of field values; signed values wrap to the field width."""
    words = [0] * DESC_WORDS
    for name, value in values.items():
        word, lsb, width = FIELDS[name]
        value = int(value) & ((1 << width) - 1)
        for index in range((lsb + width + 31) // 32):
            words[word + index] |= ((value << lsb) >> (32 * index)) & 0xFFFFFFFF
    return words


def unpack(words, name, signed=False):
    word, lsb, width = FIELDS[name]
    whole = 0
    for index in range((lsb + width + 31) // 32):
        whole |= (words[word + index] & 0xFFFFFFFF) << (32 * index)
    value = (whole >> lsb) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def fixed(value, fraction_bits):
    return int(round(value * (1 << fraction_bits)))


def nearest(numerator, denominator):
    """Integer quotient rounded to nearest, halves up."""
    return (2 * numerator + denominator) // (2 * denominator)


def freq_word(hz, rate_hz):
    """Cycles per sample times 2^32, wrapped to 32 bits."""
    return fixed(hz / rate_hz, 32) & 0xFFFFFFFF


def det_scale(ref_exp=0, prev_exp=0, stat_shift=0, seg_exp=0):
    return (ref_exp & 0xFF) | ((prev_exp & 0x3F) << 8) | ((stat_shift & 0x3F) << 16) | ((seg_exp & 0xFF) << 24)


# grid scaling targets, in bits of the sums
WIPE_AMPLITUDE = 127
PCND_NOISE_MEAN_BITS = 24
PCDD_NOISE_BITS = 20
PREV_NOISE_BITS = 11
COH_NOISE_BITS = 16
COH_STAT_NOISE_BITS = 12


def noise_bits(n, samples_per_block, threshold=gen.SNAP_THRESHOLD):
    """log2 of the noise rms of one component of an inverse frame output, in true units.

    True units are those of the exponents: wiped samples of 127 times the 2-bit level,
    chips of +1 and -1, and the inverse transform without its 1/N.
    """
    high = math.erfc(threshold / math.sqrt(2.0))
    level_power = (1.0 - high) + 9.0 * high
    return math.log2(n * WIPE_AMPLITUDE * math.sqrt(level_power * samples_per_block))


def default_det_scale(detector, n, samples_per_block, passes):
    """DET_SCALE that puts the noise of every sum well inside its word.

    The PCND noise mean sits near 2^24 and the PCDD and coherent noise rms near 2^20 and
    2^16, which leaves room for strong signals.
    """
    level = noise_bits(n, samples_per_block)
    passes_bits = math.log2(max(passes, 1))

    def clamp(value, bits):
        return min((1 << (bits - 1)) - 1, max(-(1 << (bits - 1)), int(round(value))))

    if detector == DET_COH:
        ref_exp = clamp(level + passes_bits / 2.0 - COH_NOISE_BITS, 8)
        power_bits = 2.0 * (level - ref_exp) + 1.0 + passes_bits
        return det_scale(ref_exp, 0, min(63, max(0, int(round(power_bits - COH_STAT_NOISE_BITS)))))
    if detector == DET_PCDD:
        prev_exp = clamp(math.ceil(level) - PREV_NOISE_BITS, 6)
        ref_exp = clamp(2.0 * level + 0.5 + math.log2(max(passes - 1, 1)) / 2.0 - PCDD_NOISE_BITS, 8)
        return det_scale(ref_exp, prev_exp, 0)
    return det_scale(clamp(2.0 * level + 1.0 + passes_bits - PCND_NOISE_MEAN_BITS, 8), 0, 0)


def scale_word(forward, inverse):
    return (forward & 0xFFFF) | ((inverse & 0xFFFF) << 16)


def full_schedule(log2n):
    """Halve after every stage: output is the DFT divided by N."""
    return (1 << log2n) - 1


# the last four inverse stages halved keeps a 55 dB-Hz peak below full scale at every N and P
DEFAULT_INVERSE_SCHEDULE = 0x000F


def default_scale(log2n):
    return scale_word(full_schedule(log2n), DEFAULT_INVERSE_SCHEDULE)


@dataclass
class Job:
    """A job in physical terms. Frequencies in Hz, rates in Hz/s, phases in cycles."""

    code_length: int
    chip_rate: float = 1.023e6
    stream: int = STREAM_A
    band: int = BAND_L1
    rate: int = RATE_2M
    detector: int = DET_PCND
    log2n: int = 11
    nrot: int = 1
    nsub: int = 1
    planes: int = 1
    hoff: int = 0
    rot_first: int = 0
    rot_step: int = 1
    passes: int = 1
    p: int = 1
    win_start: int = 0
    win_len: int = 0
    start_tick: int = 0
    carrier: float = 0.0
    carrier_rate: float = 0.0
    carrier_phase: float = 0.0
    sub_step: float = 0.0
    periods_per_block: int = 1
    code_phase: int = 0
    scale: int = None
    det_scale: int = None
    thresh_db: float = 0.0
    pcdd_real: bool = False
    code_planes: bool = False
    dump: bool = False
    dump_addr: int = 0
    excl_points: int = 2
    excl_bins: int = 1
    tag: int = 0
    generator: dict = field(default_factory=dict)

    @property
    def rate_hz(self):
        return gen.RATE_HZ[self.rate]

    @property
    def carrier_hz(self):
        return gen.CARRIER_HZ[self.band]

    @property
    def n(self):
        return 1 << self.log2n

    def code_rate(self):
        """Chip rate with the code Doppler that the job carrier implies."""
        return self.chip_rate * (1.0 + self.carrier / self.carrier_hz)

    def spp_exact(self):
        return self.periods_per_block * self.code_length * self.rate_hz / self.code_rate()

    def fields(self):
        spp = fixed(self.spp_exact(), 24)
        scale = self.scale
        if scale is None:
            scale = default_scale(self.log2n)
        grid_scale = self.det_scale
        if grid_scale is None:
            grid_scale = default_det_scale(self.detector, self.n, self.p * spp / 2.0**24, self.passes)
        rot_hz = self.rate_hz * (1 << 24) / spp

        # A carrier above the job's shortens the code period, so its peak moves to
        # lower points from pass to pass (the grid stores cell k at k - offset).
        slip_per_hz = -self.p * self.n / self.carrier_hz
        values = {
            "stream": self.stream,
            "band": self.band,
            "rate": self.rate,
            "detector": self.detector,
            "pcdd_real": int(self.pcdd_real),
            "dump": int(self.dump),
            "log2n": self.log2n,
            "tag": self.tag,
            "nrot": self.nrot,
            "nsub": self.nsub,
            "planes": self.planes,
            "code_planes": int(self.code_planes),
            "hoff": self.hoff,
            "rot_first": self.rot_first,
            "rot_step": self.rot_step,
            "passes": self.passes,
            "p": self.p,
            "win_start": self.win_start,
            "win_len": self.win_len,
            "start_tick": self.start_tick,
            "spp": spp,
            "point_rate": nearest(self.n << 52, spp),
            "carr_freq": freq_word(self.carrier, self.rate_hz),
            "carr_rate": fixed(self.carrier_rate / self.rate_hz**2, 48) & 0xFFFFFFFF,
            "carr_phase": fixed(self.carrier_phase % 1.0, 32) & 0xFFFFFFFF,
            "sub_freq": freq_word(self.sub_step, self.rate_hz),
            "rot_freq": nearest(1 << 56, spp) & 0xFFFFFFFF,
            "code_slip": fixed(rot_hz * slip_per_hz, 24),
            "sub_slip": fixed(self.sub_step * slip_per_hz, 24),
            "chip_rate": int(round(self.periods_per_block * self.code_length * (1 << 28) / self.n)),
            "code_phase": self.code_phase,
            "gen_len": self.code_length - 1,
            "scale": scale,
            "det_scale": grid_scale,
            "thresh": fixed(self.thresh_db, 8),
            "dump_addr": self.dump_addr,
            "excl_points": self.excl_points,
            "excl_bins": self.excl_bins,
        }
        values.update(self.generator)
        return values

    def descriptor(self):
        return pack(self.fields())


def report_fields(words):
    """Decode a 32-word report record into a dict."""
    w0, w1, w2 = words[0], words[1], words[2]
    peaks = []
    for i in range(8):
        w = words[8 + i]
        peaks.append(
            {
                "value": w & 0xFFFFFFFF,
                "point": (w >> 32) & 0x1FFF,
                "bin": (w >> 48) & 0x7F,
                "plane": (w >> 56) & 0x7F,
                "valid": (w >> 63) & 1,
                "carrier": words[16 + i] & 0xFFFFFFFF,
            }
        )
    psnr = w2 & 0xFFFF
    return {
        "seq": w0 & 0xFFFFFFFF,
        "tag": (w0 >> 32) & 0xFF,
        "status": (w0 >> 40) & 0xFF,
        "decision": (w0 >> 48) & 1,
        "fft_sat": (w0 >> 49) & 1,
        "grid_sat": (w0 >> 50) & 1,
        "dump_err": (w0 >> 51) & 1,
        "ref_tick": w1 & ((1 << 48) - 1),
        "passes_done": (w1 >> 48) & 0xFFFF,
        "psnr": psnr - 0x10000 if psnr & 0x8000 else psnr,
        "peaks_count": (w2 >> 16) & 0xF,
        "noise_cells": (w2 >> 32) & 0xFFFFFFFF,
        "noise_sum": words[3],
        "noise_sumsq": words[4] | (words[5] << 64),
        "fft_sat_count": words[6] & 0xFFFFFFFF,
        "grid_sat_count": (words[6] >> 32) & 0xFFFFFFFF,
        "peaks": peaks,
    }


# push refusal codes, in the order the checks are applied
REFUSE_FULL, REFUSE_LOG2N, REFUSE_CELLS, REFUSE_BINS, REFUSE_PLANES = 1, 2, 3, 4, 5
REFUSE_PASSES, REFUSE_PREFILT, REFUSE_WINDOW, REFUSE_RATE, REFUSE_DETECTOR = 6, 7, 8, 9, 10
REFUSE_UNSUPPORTED, REFUSE_GEN, REFUSE_ROT, REFUSE_DUMP_ADDR = 11, 12, 13, 14
REFUSE_BRANCHES, REFUSE_CANDS, REFUSE_OVERLAY = 15, 16, 17
REFUSE_SEG_DETECTOR, REFUSE_CODE_PLANES, REFUSE_SLOT_KEEP = 18, 19, 20
REFUSE_MEM_RATE, REFUSE_MEM_RANGE, REFUSE_MEM_OVL, REFUSE_BOC_RATE = 21, 22, 23, 24
GEN_MEMORY = 3
MAX_PLANES, MAX_CODE_PLANES = 20, 75
QUEUE_DEPTH = 16


def refusal(words, queued=0):
    """Reason code a push of this descriptor gets, or 0 when it is accepted."""
    def field(name):
        return unpack(words, name)

    log2n = field("log2n")
    nrot, nsub = field("nrot"), field("nsub")
    n = 1 << log2n
    window = field("win_len") or n
    if field("segment"):
        # a segmented window is whole rows of N/2 points within the code period
        half = n // 2
        period = field("segments") * half
        bad_window = (field("segments") < 2 or field("win_len") == 0 or field("win_len") > 8192
                      or field("win_start") >= period or field("win_len") > period
                      or field("win_start") % half or field("win_len") % half)
    else:
        bad_window = field("win_start") >= n or field("win_len") > n
    checks = (
        (REFUSE_FULL, queued >= QUEUE_DEPTH),
        (REFUSE_LOG2N, not 8 <= log2n <= 13),
        (REFUSE_BINS, not 1 <= nrot <= 128 or not 1 <= nsub <= 8 or nrot * nsub > 128
         or (field("segment") and nsub != 1)),
        (REFUSE_PLANES, not 1 <= field("planes") <= (MAX_CODE_PLANES if field("code_planes") else MAX_PLANES)),
        (REFUSE_PASSES, not 1 <= field("passes") <= 2000),
        (REFUSE_PREFILT, not 1 <= field("p") <= 20 or (field("segment") and field("p") != 1)),
        (REFUSE_WINDOW, bad_window),
        (REFUSE_CELLS, nrot * nsub * window * field("planes") > (16384 if field("segment") else 32768)),
        (REFUSE_RATE, field("rate") == 3),
        (REFUSE_DETECTOR, field("detector") > 4),
        # the register overlay still applies in mode 3, so its length is checked in every mode
        (REFUSE_GEN, field("gen_mode") != GEN_MEMORY and (not 1 <= field("g1_len") <= 27
                                                          or not 1 <= field("g2_len") <= 27)
         or field("ovl_len") > 20),
        (REFUSE_ROT, unpack(words, "rot_step") == 0 and nrot > 1),
        (REFUSE_DUMP_ADDR, field("dump") and field("dump_addr") % 8 != 0),
        (REFUSE_BRANCHES, field("detector") == DET_GPCDD and not 2 <= (words[3] >> 24 & 0x1F) <= 16),
        (REFUSE_CANDS, field("detector") == DET_GPCDD and not 1 <= (words[28] >> 16 & 0x7F) <= 64
         or field("detector") == DET_MCDD and not 1 <= (words[28] >> 16 & 0x7F) <= 4),
        (REFUSE_OVERLAY, field("detector") == DET_MCDD and (field("ovl_len") not in (10, 20) or field("p") != 1)),
        (REFUSE_SEG_DETECTOR, field("segment") and field("detector") in (DET_GPCDD, DET_MCDD)),
        (REFUSE_CODE_PLANES, field("code_planes") and (not field("segment") or field("hoff") != 0)),
        (REFUSE_SLOT_KEEP, field("slot_keep") == 3 or (field("slot_keep") != 0 and field("gen_mode") != GEN_CMCL)),
    )
    for code, failed in checks:
        if failed:
            return code
    return boc.push_refusal(field)

"""Bit-accurate code generator and the register settings firmware programs for each code."""
import numpy as np

from . import boc, codes

L2C_BOTH, L2C_CM, L2C_CL = 0, 1, 2
SLOT_ALL, SLOT_CM, SLOT_CL = 0, 1, 2


def register_output(taps, init, length, chips):
    """Output chips of a Fibonacci register: stage k is bit k-1, output from stage L."""
    mask = (1 << length) - 1
    taps &= mask
    state = init & mask
    out = np.empty(chips, dtype=np.uint8)
    top = length - 1
    for j in range(chips):
        out[j] = (state >> top) & 1
        feedback = bin(state & taps).count("1") & 1
        state = ((state << 1) & mask) | feedback
    return out


class Generator:
    """The acquisition generator after a load, as a function of its chip index."""

    def __init__(self, fields, l2c_sel=L2C_BOTH, memory=None):
        self.gen_mode = fields.get("gen_mode", 0)
        self.mode = 1 if self.gen_mode == 3 else self.gen_mode
        self.g1_len = fields["g1_len"]
        self.g2_len = fields.get("g2_len", 1)
        self.g1_taps = fields["g1_taps"]
        self.g1_init = fields["g1_init"]
        self.g2_taps = fields.get("g2_taps", 0)
        self.g2_init = fields.get("g2_init", 0)
        self.gen_len = fields["gen_len"]
        self.g1_reset = fields.get("g1_reset", 0)
        self.ovl_len = fields.get("ovl_len", 0)
        self.ovl_en = fields.get("ovl_en", 0)
        self.overlay = fields.get("overlay", 0)
        self.ovl_mem = fields.get("ovl_mem", 0)
        self.boc_k = fields.get("boc_k", 0)
        self.boc_cos = fields.get("boc_cos", 0)
        self.memory = boc.as_memory(memory)
        self.l2c_sel = 1 if l2c_sel == 3 else l2c_sel
        self.slot_keep = fields.get("slot_keep", SLOT_ALL)
        if self.mode == 2 and self.slot_keep != SLOT_ALL:
            self.l2c_sel = L2C_BOTH
        length = self.gen_len + 1
        if self.gen_mode == 3:
            # the memory code runs as G1 alone; G2 is idle
            if self.memory is None:
                raise ValueError("a memory code needs the code memory image")
            self.mem_base = self.g1_taps & 0x1FFF
            self.ovl_base = self.g2_taps & 0x1FFF
            self.ovl_mlen = self.g1_reset & 0xFFF
            self.g1 = self.memory.bits(self.mem_base, np.arange(length))
            self.g2 = np.zeros(length, dtype=np.uint8)
            return
        g1_period = length if self.g1_reset == 0 else min(self.g1_reset, length)
        self.g1 = register_output(self.g1_taps, self.g1_init, self.g1_len, g1_period)
        self.g2 = register_output(self.g2_taps, self.g2_init, self.g2_len, length)

    @property
    def both(self):
        return self.mode == 2 and self.l2c_sel == L2C_BOTH

    @property
    def chips_per_period(self):
        return 2 * (self.gen_len + 1) if self.both else self.gen_len + 1

    def chips(self, first, count):
        """Chips first .. first+count-1 of the output stream, counted from a load at index 0."""
        position = np.arange(first, first + count, dtype=np.int64) % self.chips_per_period
        if self.both:
            index, slot = position >> 1, position & 1
        else:
            index, slot = position, np.zeros_like(position)
        g1 = self.g1[index % len(self.g1)]
        g2 = self.g2[index]
        if self.mode == 0:
            return g1 ^ g2
        if self.mode == 1:
            return g1
        if self.l2c_sel == L2C_CL:
            return g2
        if self.l2c_sel == L2C_CM:
            return g1
        return np.where(slot == 0, g1, g2).astype(np.uint8)

    def period_chips(self):
        """Chips of one whole code period by position, computed once."""
        if getattr(self, "_period", None) is None:
            self._period = self.chips(0, self.chips_per_period)
        return self._period

    def slots(self, positions):
        """cgen_acq_slot at these positions: 1 in a CL slot of both codes, else 0."""
        positions = np.asarray(positions, dtype=np.int64)
        if self.both:
            return (positions & 1).astype(np.uint8)
        return np.zeros(positions.shape, dtype=np.uint8)

    def kept(self, positions):
        """Chips that enter a code block under SLOT_KEEP; the dropped ones enter as zero."""
        slot = self.slots(positions)
        if self.slot_keep == SLOT_CM:
            return slot == 0
        if self.slot_keep == SLOT_CL:
            return slot == 1
        return np.ones(slot.shape, dtype=bool)

    @property
    def memory_overlay(self):
        return self.gen_mode == 3 and self.ovl_mem

    @property
    def overlay_length(self):
        """Overlay periods before the overlay repeats (0 without an overlay)."""
        return self.ovl_mlen if self.memory_overlay else self.ovl_len

    def overlay_of_period(self, period):
        """Overlay bit of overlay periods (already reduced modulo the overlay length)."""
        period = np.asarray(period, dtype=np.int64)
        if self.memory_overlay:
            return self.memory.bits(self.ovl_base, period)
        return ((self.overlay >> period) & 1).astype(np.uint8)

    def overlay_bits(self, first, count, start_period=0):
        position = np.arange(first, first + count, dtype=np.int64)
        length = self.overlay_length
        if not self.ovl_en or length == 0:
            return np.zeros(count, dtype=np.uint8)
        period = (start_period + position // self.chips_per_period) % length
        return self.overlay_of_period(period)

    def subcarrier(self, phi):
        return boc.subcarrier_sign(phi, self.boc_k, self.boc_cos)

    def seek(self, target):
        """Stream position of a seek to chip index target (slot 0)."""
        if target > self.gen_len:
            target = 0
        return 2 * target if self.both else target


def memory_fields(length, mem_base, overlay_base=None, overlay_len=0, boc_k=2, boc_cos=False):
    return boc.memory_fields(length, mem_base, overlay_base, overlay_len, boc_k, boc_cos)


def bits_to_init(chips):
    """Initial state holding these first L chips: chip 0 in stage L, chip L-1 in stage 1."""
    length = len(chips)
    value = 0
    for j, chip in enumerate(chips):
        value |= int(chip) << (length - 1 - j)
    return value


def taps_value(taps):
    value = 0
    for t in taps:
        value |= 1 << (t - 1)
    return value


def ca_fields(prn):
    """C/A: G1 XOR G2 with G2 loaded with the first ten delayed G2 chips."""
    g2, _ = codes.fibonacci(codes.CA_G2_TAPS, codes.ca_g2_init(prn), 10)
    return {
        "gen_mode": 0,
        "g1_len": 10,
        "g2_len": 10,
        "g1_taps": taps_value(codes.CA_G1_TAPS),
        "g1_init": 0x3FF,
        "g2_taps": taps_value(codes.CA_G2_TAPS),
        "g2_init": bits_to_init(g2),
        "gen_len": codes.CA_LENGTH - 1,
        "g1_reset": 0,
    }


def l5_fields(prn, quadrature=False, overlay=True):
    """I5 or Q5 with XA short-cycled at 8190 and its NH overlay."""
    xb = codes.l5_xb_init(prn, quadrature)
    nh = codes.NH20 if quadrature else codes.NH10
    fields = {
        "gen_mode": 0,
        "g1_len": codes.L5_STAGES,
        "g2_len": codes.L5_STAGES,
        "g1_taps": taps_value(codes.L5_XA_TAPS),
        "g1_init": (1 << codes.L5_STAGES) - 1,
        "g2_taps": taps_value(codes.L5_XB_TAPS),
        "g2_init": sum(bit << k for k, bit in enumerate(xb)),
        "gen_len": codes.L5_LENGTH - 1,
        "g1_reset": codes.L5_XA_RESET,
    }
    if overlay:
        fields.update(ovl_en=1, ovl_len=len(nh), overlay=sum(bit << k for k, bit in enumerate(nh)))
    return fields


def l2c_fields(prn, sel=L2C_BOTH, slot_keep=SLOT_ALL):
    """CM in G1 and CL in G2, each loaded with the first 27 chips of its modular register.

    With slot_keep set, both codes run and the dropped slots enter the code blocks as zero.
    """
    cm_init, cl_init = codes.L2C_STATES[prn - 1][:2]
    cm_first, _ = codes.l2c_galois(cm_init, codes.L2C_STAGES)
    cl_first, _ = codes.l2c_galois(cl_init, codes.L2C_STAGES)
    taps = taps_value(codes.L2C_POLY_TAPS)
    long_code = sel == L2C_CL or slot_keep == SLOT_CL or (sel == L2C_BOTH and slot_keep == SLOT_ALL)
    return {
        "gen_mode": 2,
        "g1_len": codes.L2C_STAGES,
        "g2_len": codes.L2C_STAGES,
        "g1_taps": taps,
        "g1_init": bits_to_init(cm_first),
        "g2_taps": taps,
        "g2_init": bits_to_init(cl_first),
        "gen_len": (codes.CL_LENGTH if long_code else codes.CM_LENGTH) - 1,
        "g1_reset": codes.CM_LENGTH if long_code else 0,
        "slot_keep": slot_keep,
    }


def msequence_fields(taps, length, init=None):
    """G1 alone, a maximal-length register of this many stages."""
    stages = max(taps)
    return {
        "gen_mode": 1,
        "g1_len": stages,
        "g2_len": 1,
        "g1_taps": taps_value(taps),
        "g1_init": (1 << stages) - 1 if init is None else init,
        "gen_len": length - 1,
        "g1_reset": 0,
    }


def test127_fields():
    return msequence_fields(codes.TEST127_TAPS, 127)


def test255_fields():
    return msequence_fields(codes.TEST255_TAPS, 255)

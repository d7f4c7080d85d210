"""Confirmation arithmetic as doc/gpc.rst specifies it, for the unit bench."""
import math

MASK64 = (1 << 64) - 1
COS = [round(16384 * math.cos(2 * math.pi * n / 32)) for n in range(32)]
SIN = [round(16384 * math.sin(2 * math.pi * n / 32)) for n in range(32)]


def rs(value, shift):
    """value x 2^shift, rounded half up for negative shifts."""
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> -shift


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return (min(max(value, low), high), value < low or value > high)


def lag_term(new, old, shift):
    """rs(y x conj(h), -shift) per component."""
    zr = new[0] * old[0] + new[1] * old[1]
    zi = new[1] * old[0] - new[0] * old[1]
    return rs(zr, -shift), rs(zi, -shift)


def add_sum(total, term):
    re, clip_re = sat(total[0] + term[0], 32)
    im, clip_im = sat(total[1] + term[1], 32)
    return (re, im), clip_re or clip_im


def dft_peak(values, step):
    """Largest bin power of the zero-padded DFT, its bin and the clip flag."""
    bins = 32 // step
    best, best_k, clipped = 0, 0, False
    for k in range(bins):
        xr = xi = 0
        for j, (re, im) in enumerate(values):
            n = (j * k * step) % 32
            xr += re * COS[n] + im * SIN[n]
            xi += im * COS[n] - re * SIN[n]
        ur, clip_r = sat(rs(xr, -18), 32)
        ui, clip_i = sat(rs(xi, -18), 32)
        clipped = clipped or clip_r or clip_i
        power = ur * ur + ui * ui
        if k == 0 or power > best:
            best, best_k = power, k
    return best, best_k, clipped


class Confirmation:
    """Lag sums of one job, fed with the tap outputs in arrival order."""

    def __init__(self, mcdd, branches, cands, shift, overlay_len=20, overlay=0):
        self.mcdd = mcdd
        self.branches = branches
        self.cands = cands
        self.shift = shift
        self.overlay_len = overlay_len
        self.overlay = overlay
        self.history = {}
        self.sums = {}
        self.slot = {}
        self.data = set()
        self.lag_sat = False

    def output(self, cand, pass_index, value):
        self.data.add(cand)
        if self.mcdd:
            slot = self.slot.get(cand, 0)
            residue = slot % self.overlay_len
            for lag in range(1, 20):
                old = self.history.get((cand, (slot - lag) % 20), (0, 0))
                key = (cand, residue, lag)
                self.sums[key], clip = add_sum(self.sums.get(key, (0, 0)), lag_term(value, old, self.shift))
                self.lag_sat |= clip
            self.history[(cand, slot)] = value
            self.slot[cand] = (slot + 1) % 20
        else:
            for lag in range(1, self.branches + 1):
                old = self.history.get((cand, (pass_index - lag) % 16), (0, 0))
                key = (cand, lag)
                self.sums[key], clip = add_sum(self.sums.get(key, (0, 0)), lag_term(value, old, self.shift))
                self.lag_sat |= clip
            self.history[(cand, pass_index % 16)] = value

    def sign(self, index):
        return -1 if (self.overlay >> (index % self.overlay_len)) & 1 else 1

    def combine(self, cand):
        """(stat, next, k, phase, dft clip) of one candidate with data."""
        if not self.mcdd:
            values = [self.sums.get((cand, lag), (0, 0)) for lag in range(1, self.branches + 1)]
            stat, k, clip = dft_peak(values, 2)
            return stat, 0, k, 0, clip
        scores = []
        clipped = False
        length = self.overlay_len
        for phase in range(length):
            values = []
            for lag in range(1, 20):
                cr = ci = 0
                for residue in range(length):
                    weight = self.sign(residue + phase) * self.sign((residue + phase - lag) % length)
                    dr, di = self.sums.get((cand, residue, lag), (0, 0))
                    cr += weight * dr
                    ci += weight * di
                re, clip_r = sat(rs(cr, -4), 32)
                im, clip_i = sat(rs(ci, -4), 32)
                clipped |= clip_r or clip_i
                values.append((re, im))
            score, k, clip = dft_peak(values, 1)
            clipped |= clip
            scores.append((score, k))
        best_phase = 0
        for phase in range(1, length):
            if scores[phase][0] > scores[best_phase][0]:
                best_phase = phase
        others = [scores[phase][0] for phase in range(length) if phase != best_phase]
        return scores[best_phase][0], max(others), scores[best_phase][1], best_phase, clipped

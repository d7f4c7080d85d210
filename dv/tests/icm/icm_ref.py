"""Sweep of the interference monitor (doc/icm.rst) and the excision ranges (doc/fft.rst), step by step."""
import math
import numpy as np


def twiddles():
    def rnd(v):
        return int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)
    wc = [rnd(32767 * math.cos(2 * math.pi * e / 1024)) for e in range(512)]
    ws = [rnd(32767 * math.sin(2 * math.pi * e / 1024)) for e in range(512)]
    return wc, ws


WC, WS = twiddles()


def sat16(v):
    return max(-32768, min(32767, v))


def lag_sums(xi, xq, K):
    xi = np.asarray(xi, dtype=np.int64)
    xq = np.asarray(xq, dtype=np.int64)
    re = np.zeros(1024, dtype=np.int64)
    im = np.zeros(1024, dtype=np.int64)
    for g in range(64):
        base = 1024 + g * (K + 16) + 16
        n = np.arange(base, base + K)
        for j in range(16):
            m = 16 * g + j
            yi, yq = xi[n - m], xq[n - m]
            re[m] = np.sum(xi[n] * yi + xq[n] * yq)
            im[m] = np.sum(xq[n] * yi - xi[n] * yq)
    return re, im


def spectrum(re, im):
    a = 0
    for m in range(1, 1023):
        for v in (int(re[m]), int(im[m])):
            a |= v if v >= 0 else -v - 1
    s = max(0, a.bit_length() - 15)
    yr = [0] * 1024
    yi = [0] * 1024
    for m in range(1, 1023):
        yr[m] = int(re[m]) >> s
        yi[m] = int(im[m]) >> s
    for t in range(10):
        h = 512 >> t
        for b in range(0, 1024, 2 * h):
            for i in range(h):
                ar, ai, cr, ci = yr[b + i], yi[b + i], yr[b + i + h], yi[b + i + h]
                yr[b + i] = (ar + cr) >> 1
                yi[b + i] = (ai + ci) >> 1
                dr, di = (ar - cr) >> 1, (ai - ci) >> 1
                e = i << t
                yr[b + i + h] = sat16((dr * WC[e] + di * WS[e] + (1 << 14)) >> 15)
                yi[b + i + h] = sat16((di * WC[e] - dr * WS[e] + (1 << 14)) >> 15)
    power = [0] * 1024
    for p in range(1024):
        b = int(format(p, "010b")[::-1], 2)
        power[b] = yr[p] ** 2 + yi[p] ** 2
    return s, power


def peaks(power, thresh):
    found = []
    for b in range(1024):
        p = power[b]
        if p > thresh and p > power[(b - 1) % 1024] and p >= power[(b + 1) % 1024]:
            found.append((p, b))
    top = []
    for p, b in found:
        pos = len(top)
        for k, (q, _) in enumerate(top):
            if p > q:
                pos = k
                break
        top.insert(pos, (p, b))
        top = top[:4]
    return len(found), top


def peak_list(power, thresh):
    count, top = peaks(power, thresh)
    return min(count, 4), top


def sweep(xi, xq, K, thresh):
    """Normalization shift, peak count and the sorted peaks (power, bin) of one sweep."""
    re, im = lag_sums(xi, xq, K)
    s, power = spectrum(re, im)
    count, top = peak_list(power, thresh)
    return s, count, top


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def excision_words(fields, tones, half, widest):
    """Report words 24 to 27 of a job; tones lists (valid, frequency) of the job's stream."""
    n_points = 1 << fields["log2n"]
    period = fields["spp"] >> 16
    rate = signed32(fields["carr_rate"])
    sub = signed32(fields["sub_freq"])
    span = fields["passes"] * fields["folds"] + (fields["planes"] - 1) * fields["hoff"]
    a = min((abs(rate) * period) >> 16, 2 ** 32 - 1)
    b = min((a * period) >> 24, 2 ** 32 - 1)
    w = min((b * span) >> 16, 2 ** 16 - 1)
    u = ((abs(sub) * period) >> 32) * (fields["nsub"] - 1)
    words, ranges = [], []
    for valid, freq in tones:
        d = signed32(freq - fields["carr_freq"])
        c = (abs(d) * period) >> 32
        c = -c if d < 0 else c
        lo = c - half - (w if rate > 0 else 0) - (u if sub > 0 else 0)
        hi = c + half + (w if rate < 0 else 0) + (u if sub < 0 else 0)
        first = (lo + 255) >> 8
        last = hi >> 8
        width = last - first + 1
        applied = fields["excise"] and valid and 1 <= width <= widest
        ranges.append((applied, first % n_points, width))
        low = (1 << 31 | (last % n_points) << 16 | (first % n_points)) if applied else 0
        high = freq if valid else 0
        words.append((high << 32 | low) if fields["excise"] else 0)
    return words, ranges


def zeroed(ranges, k, n_points):
    return any(applied and (k - first) % n_points < width for applied, first, width in ranges)


class ToneTable:
    """Tone table of one stream and its update rules."""

    def __init__(self):
        self.valid = [False] * 4
        self.bin = [0] * 4
        self.power = [0] * 4
        self.age = [0] * 4

    def update(self, top, match, age_max):
        """Returns (seeded entries, new, lost) for the sorted peaks of one sweep."""
        touched = [False] * 4
        seeded, new, lost = [], False, False
        for power, b in top:
            near = [t for t in range(4) if self.valid[t] and not touched[t]
                    and min((self.bin[t] - b) % 1024, (b - self.bin[t]) % 1024) <= match]
            if near:
                target = near[0]
            elif not all(self.valid):
                target = self.valid.index(False)
                seeded.append(target)
                new = True
            else:
                free = [t for t in range(4) if not touched[t]]
                if not free:
                    continue
                target = min(free, key=lambda t: (self.power[t], t))
                if power <= self.power[target]:
                    continue
                seeded.append(target)
                new = lost = True
            touched[target] = True
            self.valid[target] = True
            self.bin[target] = b
            self.power[target] = power
            self.age[target] = 0
        for t in range(4):
            if self.valid[t] and not touched[t]:
                self.age[t] = min(self.age[t] + 1, 255)
                if self.age[t] > age_max:
                    self.valid[t] = False
                    lost = True
        return seeded, new, lost

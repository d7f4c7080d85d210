"""Peak search and decision reference, written from doc/pk.rst."""
import math

PEAKS = 8
LOG2_TABLE = [math.floor(4096 * math.log2(1 + index / 256) + 0.5) for index in range(256)]
DB_SCALE = 6165


def log2_fixed(value):
    msb = value.bit_length() - 1
    index = (value << (8 - msb) if msb < 8 else value >> (msb - 8)) - 256
    return 4096 * msb + LOG2_TABLE[index]


def psnr_fixed(peaks, num, den):
    if peaks == 0 or num <= 0:
        return -32768
    if den == 0:
        return 32767
    ratio = 2 * log2_fixed(num) - log2_fixed(den)
    value = (ratio * DB_SCALE + (1 << 15)) >> 16
    return max(-32768, min(32767, value))


def psnr_float(num, den):
    return 10 * math.log10(num / math.sqrt(den))


class PeakSearch:
    def __init__(self, job, grid):
        self.job = job
        self.grid = grid
        self.entries = []  # [value, point, bin, plane]
        self.cells = 0
        self.sum = 0
        self.sumsq = 0

    def cell(self, value, point, bin_index, plane):
        near = [entry for entry in self.entries
                if self.grid.near(plane, bin_index, point, entry[3], entry[2], entry[1])]
        self.cells += 1
        self.sum += value
        self.sumsq += value * value
        if any(entry[0] >= value for entry in near):
            return
        kept = [entry for entry in self.entries if entry not in near]
        position = sum(1 for entry in kept if entry[0] >= value)
        kept.insert(position, [value, point, bin_index, plane])
        self.entries = kept[:PEAKS]

    def run(self, writebacks):
        for value, point, bin_index, plane, final in writebacks:
            if final:
                self.cell(value, point, bin_index, plane)
        if self.entries:
            top = self.entries[0]
            for value in self.grid.zone_values(top[3], top[2], top[1]):
                self.cells -= 1
                self.sum -= value
                self.sumsq -= value * value

    def zone_request(self):
        if not self.entries:
            return None
        top = self.entries[0]
        return (top[3], top[2], top[1])

    def num_den(self):
        if not self.entries:
            return 0, 0
        peak = self.entries[0][0]
        return self.cells * peak - self.sum, self.cells * self.sumsq - self.sum * self.sum

    def psnr(self):
        num, den = self.num_den()
        return psnr_fixed(len(self.entries), num, den)

    def decision(self):
        return bool(self.entries) and self.psnr() >= self.job.thresh

    def ref_tick(self):
        job = self.job
        rate = {0: 10, 1: 5}.get(job.rate, 1)
        first = job.start_tick + (rate - 1 - job.start_tick % rate) % rate
        middle = job.passes // 2
        product = middle * job.prefilter * job.spp
        periods = -(-product // (1 << 24))
        return (first + rate * periods) % (1 << 48)

    def carrier(self, bin_index):
        job = self.job
        row, sub = divmod(bin_index, job.nsub)
        return (job.carr_freq + sub * job.sub_freq + job.rotation(row) * job.rot_freq) % (1 << 32)

    def report(self, passes_done, fft_sat_count, grid_sat_count):
        job = self.job
        words = [0] * 32
        words[0] = ((int(self.decision()) << 48) | (int(fft_sat_count != 0) << 49)
                    | (int(grid_sat_count != 0) << 50))
        words[1] = self.ref_tick() | (passes_done << 48)
        words[2] = (self.psnr() & 0xFFFF) | (len(self.entries) << 16) | (self.cells << 32)
        words[3] = self.sum
        words[4] = self.sumsq & ((1 << 64) - 1)
        words[5] = self.sumsq >> 64
        words[6] = fft_sat_count | (grid_sat_count << 32)
        middle = job.passes // 2
        for number, (value, point, bin_index, plane) in enumerate(self.entries):
            reported = (point + job.offset(bin_index, middle)) % job.points
            words[8 + number] = value | (reported << 32) | (bin_index << 48) | (plane << 56) | (1 << 63)
            words[16 + number] = self.carrier(bin_index)
        return words

"""Interference monitor: MCDD lag products, tone spectrum, tone table and excision ranges."""
from dataclasses import dataclass, field

import numpy as np

from . import cgen, floatmodel
from .firmware import unpack

LAGS = 1022
SPECTRUM_POINTS = 1024
TONES = 4
GROUPS = 64
GROUP_LAGS = 16
DELAY = 1024
MASK32 = (1 << 32) - 1

# register defaults
THRESH_RESET = 0x04000000
MATCH_RESET = 1
AGE_MAX_RESET = 2
EXC_HALF_RESET = 0x0180
EXC_MAX_RESET = 0x0010


# floating-point layer

def lag_products(x, lags=LAGS):
    """Omega(m) = sum over k >= m of x(k) conj(x(k - m)), m = 1 .. lags."""
    x = np.asarray(x, dtype=np.complex128)
    size = 1 << int(np.ceil(np.log2(len(x) + lags + 1)))
    spectrum = np.fft.fft(x, size)
    circular = np.fft.ifft(spectrum * np.conj(spectrum))
    return circular[1:lags + 1]


def tone_spectrum(omega, points=SPECTRUM_POINTS):
    """FFT over lag of Omega(m) placed at index m (index 0 and the tail are zero)."""
    padded = np.zeros(points, dtype=np.complex128)
    padded[1:len(omega) + 1] = omega
    return np.fft.fft(padded)


def bin_frequency(k, rate_hz, points=SPECTRUM_POINTS):
    """A tone at f turns every lag product by 2 pi f / rate, so it lands in bin f / rate x points."""
    k = np.asarray(k)
    return np.where(k >= points // 2, k - points, k) * rate_hz / points


def frequency_bin(freq, rate_hz, points=SPECTRUM_POINTS):
    return int(np.round(freq / rate_hz * points)) % points


def find_tones(spectrum, threshold, tones=TONES, guard=2):
    """Largest local peaks of |spectrum| above threshold, strongest first, as (bin, magnitude)."""
    magnitude = np.abs(spectrum)
    points = len(magnitude)
    found = []
    left = np.roll(magnitude, 1)
    right = np.roll(magnitude, -1)
    candidates = np.nonzero((magnitude >= left) & (magnitude > right) & (magnitude > threshold))[0]
    for k in candidates[np.argsort(-magnitude[candidates])]:
        if all(min((k - j) % points, (j - k) % points) > guard for j, _ in found):
            found.append((int(k), float(magnitude[k])))
        if len(found) == tones:
            break
    return found


def excision_bins(tone_hz, carrier_hz, carrier_rate, block_seconds, job_seconds, n, half_width=1):
    """Bins of the signal spectrum that a tone occupies during a job.

    The tone sits at (f_tone - f_carrier) x block duration bins. The job carrier moves by
    carrier_rate x job_seconds over the job, so the range is widened by that many bins.
    """
    centre = (tone_hz - carrier_hz) * block_seconds
    spread = abs(carrier_rate) * job_seconds * block_seconds
    first = int(np.floor(centre - spread)) - half_width
    last = int(np.ceil(centre + spread)) + half_width
    return np.arange(first, last + 1) % n


def excised_run(desc, samples, zero_bins, l2c_sel=cgen.L2C_BOTH, detectors=("pcnd",)):
    """Floating-point grids with the given signal spectrum bins zeroed before every product."""
    job = floatmodel.FloatJob.from_descriptor(desc)
    names = ("gen_mode", "g1_len", "g2_len", "g1_taps", "g1_init", "g2_taps", "g2_init",
             "gen_len", "g1_reset", "ovl_len", "ovl_en", "overlay")
    from .firmware import unpack

    generator = cgen.Generator({name: unpack(desc, name) for name in names}, l2c_sel)
    code_spectrum = np.conj(np.fft.fft(floatmodel.replica(job, generator)))
    mask = np.ones(job.n)
    mask[np.asarray(zero_bins, dtype=np.int64) % job.n] = 0.0
    bins = job.nrot * job.nsub
    shape = (job.planes, bins, job.n)
    power = np.zeros(shape)
    coherent = np.zeros(shape, dtype=np.complex128)
    for p in range(job.passes):
        for h in range(job.planes):
            for s in range(job.nsub):
                spectrum = np.fft.fft(floatmodel.block(job, samples, p, h, s)) * mask
                for r in range(job.nrot):
                    b = r * job.nsub + s
                    rot = floatmodel.rotation(job, r) % job.n
                    y = np.fft.ifft(np.roll(spectrum, -rot) * code_spectrum)
                    y = np.roll(y, -floatmodel.offset(job, b, p))
                    power[h, b] += np.abs(y) ** 2
                    coherent[h, b] += y
    window = job.n if job.win_len == 0 else job.win_len
    points = (job.win_start + np.arange(window)) % job.n
    grids = {"pcnd": power, "coherent": np.abs(coherent) ** 2}
    return {name: grids[name][:, :, points] for name in detectors}, points, job


# bit-accurate layer

def _round_away(values):
    return (np.sign(values) * np.floor(np.abs(values) + 0.5)).astype(np.int64)


TWIDDLE_C = _round_away(32767.0 * np.cos(2.0 * np.pi * np.arange(512) / 1024.0))
TWIDDLE_S = _round_away(32767.0 * np.sin(2.0 * np.pi * np.arange(512) / 1024.0))


def clamp_log2k(log2k):
    return min(13, max(10, log2k))


def sweep_length(log2k):
    k = 1 << clamp_log2k(log2k)
    return DELAY + GROUPS * (k + GROUP_LAGS)


def lag_sums(x_re, x_im, log2k):
    """Omega(m) for m = 0 .. 1023, each group on its own K samples, exact."""
    k = 1 << clamp_log2k(log2k)
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    if len(x_re) < sweep_length(log2k):
        raise ValueError("too few samples for one sweep")
    omega_re = np.zeros(SPECTRUM_POINTS, dtype=np.int64)
    omega_im = np.zeros(SPECTRUM_POINTS, dtype=np.int64)
    for g in range(GROUPS):
        first = DELAY + g * (k + GROUP_LAGS) + GROUP_LAGS
        n = np.arange(first, first + k)
        for m in range(GROUP_LAGS * g, GROUP_LAGS * (g + 1)):
            yr, yi = x_re[n - m], x_im[n - m]
            xr, xi = x_re[n], x_im[n]
            omega_re[m] = int(np.sum(xr * yr + xi * yi))
            omega_im[m] = int(np.sum(xi * yr - xr * yi))
    return omega_re, omega_im


def normalize(omega_re, omega_im):
    """16-bit FFT input z and the shift s."""
    used = slice(1, LAGS + 1)
    folded = np.bitwise_or.reduce(np.concatenate([omega_re[used] ^ (omega_re[used] >> 31),
                                                  omega_im[used] ^ (omega_im[used] >> 31)]))
    shift = max(0, int(folded).bit_length() - 15)
    z_re = np.zeros(SPECTRUM_POINTS, dtype=np.int64)
    z_im = np.zeros(SPECTRUM_POINTS, dtype=np.int64)
    z_re[used] = omega_re[used] >> shift
    z_im[used] = omega_im[used] >> shift
    return z_re, z_im, shift


def _rnd(x):
    return np.clip((x + (1 << 14)) >> 15, -32768, 32767)


def spectrum(z_re, z_im):
    """In-place radix-2 DIF FFT of the lag store; returns Y by bin (natural order)."""
    y_re = np.array(z_re, dtype=np.int64)
    y_im = np.array(z_im, dtype=np.int64)
    for stage in range(10):
        half = 512 >> stage
        base = np.arange(0, SPECTRUM_POINTS, 2 * half)
        i = np.arange(half)
        top = (base[:, None] + i[None, :]).ravel()
        bottom = top + half
        e = np.tile(i << stage, len(base))
        a_re, a_im, c_re, c_im = y_re[top], y_im[top], y_re[bottom], y_im[bottom]
        d_re, d_im = (a_re - c_re) >> 1, (a_im - c_im) >> 1
        y_re[top], y_im[top] = (a_re + c_re) >> 1, (a_im + c_im) >> 1
        wc, ws = TWIDDLE_C[e], TWIDDLE_S[e]
        y_re[bottom] = _rnd(d_re * wc + d_im * ws)
        y_im[bottom] = _rnd(d_im * wc - d_re * ws)
    position = np.arange(SPECTRUM_POINTS)
    reversed_position = np.array([int(f"{p:010b}"[::-1], 2) for p in position])
    out_re = np.empty_like(y_re)
    out_im = np.empty_like(y_im)
    out_re[reversed_position] = y_re
    out_im[reversed_position] = y_im
    return out_re, out_im


def powers(y_re, y_im):
    return (y_re * y_re + y_im * y_im).astype(np.int64)


def peaks(power, threshold):
    """Up to four peaks (bin, power), strongest first, lower bin first on equal power."""
    left = np.roll(power, 1)
    right = np.roll(power, -1)
    found = np.nonzero((power > threshold) & (power > left) & (power >= right))[0]
    listed = []
    for b in found.tolist():
        value = int(power[b])
        if len(listed) == TONES and value <= listed[-1][1]:
            continue
        position = len(listed)
        while position > 0 and listed[position - 1][1] < value:
            position -= 1
        listed.insert(position, (b, value))
        del listed[TONES:]
    return listed


@dataclass
class Sweep:
    shift: int
    peaks: list
    power: np.ndarray
    omega_re: np.ndarray
    omega_im: np.ndarray


def sweep(x_re, x_im, log2k, threshold=THRESH_RESET):
    """One sweep of the monitor on samples from n = 0."""
    omega_re, omega_im = lag_sums(x_re, x_im, log2k)
    z_re, z_im, shift = normalize(omega_re, omega_im)
    power = powers(*spectrum(z_re, z_im))
    return Sweep(shift, peaks(power, threshold), power, omega_re, omega_im)


def bin_freq(b):
    """Table frequency of a bin: bin x 2^22 as 32-bit two's complement."""
    return (b << 22) & MASK32


@dataclass
class Entry:
    valid: bool = False
    bin: int = 0
    freq: int = 0
    power: int = 0
    age: int = 0


@dataclass
class ToneTable:
    match: int = MATCH_RESET
    age_max: int = AGE_MAX_RESET
    entries: list = field(default_factory=lambda: [Entry() for _ in range(TONES)])

    def clear(self):
        for entry in self.entries:
            entry.valid = False

    def update(self, found, written=None):
        """Update from one sweep's peaks; returns (new, lost, seeded entries).

        With written set, the update stops after that many peaks and before the ageing, as one
        that a flush gap cuts short does.
        """
        touched = set()
        new = lost = False
        seeded = []
        for b, power in found[:written]:
            target = None
            for t, entry in enumerate(self.entries):
                distance = min((b - entry.bin) % SPECTRUM_POINTS, (entry.bin - b) % SPECTRUM_POINTS)
                if entry.valid and t not in touched and distance <= self.match:
                    target = t
                    break
            if target is not None:
                entry = self.entries[target]
                entry.bin, entry.freq, entry.power, entry.age = b, bin_freq(b), power, 0
                touched.add(target)
                continue
            free = [t for t, entry in enumerate(self.entries) if not entry.valid]
            if free:
                target = free[0]
                new = True
            else:
                others = [t for t in range(TONES) if t not in touched]
                if not others:
                    continue
                weakest = min(others, key=lambda t: (self.entries[t].power, t))
                if power <= self.entries[weakest].power:
                    continue
                target = weakest
                new = lost = True
            self.entries[target] = Entry(True, b, bin_freq(b), power, 0)
            touched.add(target)
            seeded.append(target)
        if written is not None:
            return new, lost, seeded
        for t, entry in enumerate(self.entries):
            if entry.valid and t not in touched:
                entry.age = min(entry.age + 1, 255)
                if entry.age > self.age_max:
                    entry.valid = False
                    lost = True
        return new, lost, seeded


def _signed(value, bits=32):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def excision_ranges(desc, tones, half=EXC_HALF_RESET, widest=EXC_MAX_RESET):
    """Excision range of each tone entry (valid, freq word) and report words 24 to 27."""
    n = 1 << unpack(desc, "log2n")
    excise = unpack(desc, "excise")
    period = unpack(desc, "spp") >> 16
    carr_rate = unpack(desc, "carr_rate", signed=True)
    sub_freq = unpack(desc, "sub_freq", signed=True)
    span = unpack(desc, "passes") * unpack(desc, "p") + (unpack(desc, "planes") - 1) * unpack(desc, "hoff")
    drift_a = min(abs(carr_rate) * period >> 16, MASK32)
    drift_b = min(drift_a * period >> 24, MASK32)
    widen = min(drift_b * span >> 16, 0xFFFF)
    sub = (abs(sub_freq) * period >> 32) * (unpack(desc, "nsub") - 1)
    ranges, words = [], []
    for valid, freq in tones:
        d = _signed(freq - unpack(desc, "carr_freq"))
        centre = (abs(d) * period >> 32) * (1 if d >= 0 else -1)
        low = centre - half - (widen if carr_rate > 0 else 0) - (sub if sub_freq > 0 else 0)
        high = centre + half + (widen if carr_rate < 0 else 0) + (sub if sub_freq < 0 else 0)
        first = (low + 255) // 256
        last = high // 256
        width = last - first + 1
        applied = bool(excise and valid and 1 <= width <= widest)
        ranges.append((first % n, width) if applied else None)
        if not excise:
            words.append(0)
        elif applied:
            words.append(first % n | (last % n) << 16 | 1 << 31 | (freq & MASK32) << 32)
        else:
            words.append((freq & MASK32) << 32)
    return ranges, words


def excision_mask(ranges, n):
    mask = np.zeros(n, dtype=bool)
    k = np.arange(n)
    for entry in ranges:
        if entry is not None:
            first, width = entry
            mask |= (k - first) % n < width
    return mask


def excised_job(desc, i_codes, q_codes, tones, half=EXC_HALF_RESET, widest=EXC_MAX_RESET, l2c_sel=cgen.L2C_BOTH):
    """Bit-accurate job with excision: the job result with report words 24 to 27."""
    from . import job

    ranges, words = excision_ranges(desc, tones, half, widest)
    mask = excision_mask(ranges, 1 << unpack(desc, "log2n")) if unpack(desc, "excise") else None
    result = job.accumulate(desc, job.engine(desc, i_codes, q_codes, l2c_sel, excised=mask))
    result.report[24:28] = words
    result.excision = ranges
    return result


# detection time

CORE_HZ = 61.38e6
# Normalization, the ten FFT stages and the power scan, with the table update.
# The short drain at the end of each FFT stage is not counted, so the real gap is a little longer.
PROCESSING_CYCLES = 2 * SPECTRUM_POINTS + 10 * (SPECTRUM_POINTS // 2) * 4 + (SPECTRUM_POINTS + 2) + 6


def processing_samples(rate_hz, core_hz=CORE_HZ):
    """Stream samples that arrive while a sweep is turned into a table update."""
    return int(np.ceil(PROCESSING_CYCLES * rate_hz / core_hz))


def sweep_starts(sweeps, log2k, rate_hz, core_hz=CORE_HZ):
    """First sample of each of back-to-back tap sweeps, sweep 0 starting at sample 0."""
    period = sweep_length(log2k) + processing_samples(rate_hz, core_hz)
    return [j * period for j in range(sweeps)]


def detection_bound(log2k, rate_hz, core_hz=CORE_HZ):
    """Latest time in seconds from tone onset to table entry.

    A tone that starts during a sweep is in the table at the end of the following sweep
    at the latest, so the bound is two sweeps with their processing.
    """
    return 2.0 * (sweep_length(log2k) / rate_hz + PROCESSING_CYCLES / core_hz)


def detection_time(onset, start, log2k, rate_hz, core_hz=CORE_HZ):
    """Seconds from the onset sample to the table update of the sweep that begins at start."""
    return (start + sweep_length(log2k) - onset) / rate_hz + PROCESSING_CYCLES / core_hz


def first_detection(x_re, x_im, starts, log2k, threshold, tone_bin, match=MATCH_RESET):
    """Index into starts of the first sweep whose peaks hold tone_bin within match bins, or None,
    with that sweep's peaks."""
    length = sweep_length(log2k)
    for index, start in enumerate(starts):
        if start + length > len(x_re):
            break
        found = sweep(x_re[start:start + length], x_im[start:start + length], log2k, threshold).peaks
        near = [b for b, _ in found
                if min((b - tone_bin) % SPECTRUM_POINTS, (tone_bin - b) % SPECTRUM_POINTS) <= match]
        if near:
            return index, found
    return None, []


# gaps of the tap

def empty_table(table):
    """Flush gap on the table's stream: every entry invalid; returns whether LOST is set."""
    lost = any(entry.valid for entry in table.entries)
    table.clear()
    return lost


@dataclass
class SweepResult:
    start: int
    sweep: Sweep
    new: bool
    lost: bool
    counted: bool = True


@dataclass
class GapEvent:
    index: int
    lost: bool
    discarded: str
    flush: bool = False
    other: bool = False


class TapSweeps:
    """Back-to-back tap sweeps of one stream with the gap rule.

    A gap with the flush flag empties the stream's table, and a plain gap keeps it. A gap of
    either kind restarts a sweep of the source that is still taking samples, but only a flush
    gap ends one that has all its samples. The spectrum and table update of a sweep are taken
    to last ``processing`` samples, which the model only estimates, so sweep starts are exact
    only up to the first sweep that follows a completed one.
    """

    def __init__(self, log2k, threshold=THRESH_RESET, tables=None, source=0, processing=None):
        self.log2k = log2k
        self.threshold = threshold
        self.tables = tables if tables is not None else [ToneTable(), ToneTable()]
        self.source = source
        self.processing = processing_samples(20.46e6) if processing is None else processing
        self.length = sweep_length(log2k)
        self.results = []
        self.gaps = []

    def run(self, x_re, x_im, gap, other_gap=None, flush=None, other_flush=None):
        """Walk the source's tap samples.

        gap and flush flag each sample of the source stream, other_gap and other_flush the
        sample of the other stream that arrives with it. Missing flush flags are taken as clear.
        """
        x_re = np.asarray(x_re, dtype=np.int64)
        x_im = np.asarray(x_im, dtype=np.int64)
        count = len(x_re)

        def flags(values):
            return np.zeros(count, dtype=bool) if values is None else np.asarray(values, dtype=bool)

        gap, other_gap, flush, other_flush = flags(gap), flags(other_gap), flags(flush), flags(other_flush)
        table = self.tables[self.source]
        other = self.tables[1 - self.source]
        start = 0
        busy_until = None
        index = 0
        while index < count:
            if other_gap[index]:
                lost = empty_table(other) if other_flush[index] else False
                self.gaps.append(GapEvent(index, lost, "none", bool(other_flush[index]), True))

            # gap on the source
            if gap[index]:
                lost = empty_table(table) if flush[index] else False
                if busy_until is not None:
                    if flush[index]:
                        # The sweep after the discarded one takes the gap sample as its sample 0, as a
                        # sweep started by a CTRL write in that cycle would.
                        discarded = "finishing"
                        busy_until = None
                        self.results[-1].counted = False
                        start = index
                    else:
                        discarded = "none"
                elif index > start:
                    discarded = "restarted"
                    start = index
                else:
                    discarded = "none"
                    start = index
                self.gaps.append(GapEvent(index, lost, discarded, bool(flush[index])))

            # sweep in processing
            if busy_until is not None:
                if index < busy_until:
                    index += 1
                    continue
                busy_until = None
                start = index

            # sweep complete
            if index - start + 1 == self.length:
                found = sweep(x_re[start:index + 1], x_im[start:index + 1], self.log2k, self.threshold)
                new, lost, _ = table.update(found.peaks)
                self.results.append(SweepResult(start, found, new, lost))
                busy_until = index + 1 + self.processing
            index += 1
        return self.results


# snapshot sweeps

STATUS_NEW = (1 << 0, 1 << 2)
STATUS_LOST = (1 << 1, 1 << 3)
STATUS_SWEEP = 1 << 4
STATUS_SNAP_ERR = 1 << 5

# Phases of a sweep that a gap or a CTRL write can meet. The sweep is reading while it asks for,
# waits for or takes window samples and while the lag engine finishes, then runs its spectrum
# (normalization, FFT and power scan) and ends with the table update, its last 6 cycles.
READING = "reading"
SPECTRUM = "spectrum"
UPDATE = "update"


class SnapshotSweeps:
    """Snapshot sweeps of one window with the CTRL-write and gap rules.

    The model has no clock, so every event names the phase of the sweep that it meets, and finish
    runs the sweep in progress to its end. A sweep that restarts asks for the same window again
    and takes every sample of it, so a completed sweep always equals sweep() of the whole window.
    """

    def __init__(self, levels_i, levels_q, log2k, threshold=THRESH_RESET, snap_stream=0, tables=None):
        self.length = sweep_length(log2k)
        self.levels_i = np.asarray(levels_i, dtype=np.int64)[:self.length]
        self.levels_q = np.asarray(levels_q, dtype=np.int64)[:self.length]
        self.log2k = log2k
        self.threshold = threshold
        self.snap_stream = snap_stream
        self.tables = tables if tables is not None else [ToneTable(), ToneTable()]
        self.enable = False
        self.requests = 0
        self.count = 0
        self.status = 0
        self.seeds = []
        self.results = []
        self.gaps = []
        self._found = None

    @property
    def found(self):
        """The sweep of the window, which every completed sweep gives."""
        if self._found is None:
            self._found = sweep(self.levels_i, self.levels_q, self.log2k, self.threshold)
        return self._found

    def start(self):
        """A CTRL write with ENABLE set and the snapshot source, while no sweep runs."""
        self.enable = True
        self.requests += 1

    def _complete(self):
        table = self.tables[self.snap_stream]
        new, lost, seeded = table.update(self.found.peaks)
        self.status |= STATUS_SWEEP | STATUS_NEW[self.snap_stream] * new | STATUS_LOST[self.snap_stream] * lost
        self.seeds += [(self.snap_stream, t) for t in seeded]
        self.results.append(SweepResult(0, self.found, new, lost))
        self.count += 1
        self.enable = False

    def _empty(self, stream):
        lost = empty_table(self.tables[stream])
        self.status |= STATUS_LOST[stream] * lost
        return lost

    def finish(self):
        """The sweep in progress takes its window and updates the table."""
        if self.enable:
            self._complete()

    def reader_error(self):
        """Reader 1 ends the window with an error, which ends the sweep without a table update."""
        if self.enable:
            self.status |= STATUS_SNAP_ERR
            self.enable = False

    def ctrl_write(self, enable, phase=READING):
        """A CTRL write of the snapshot source. It ends the sweep in progress without a table update,
        unless it meets the update, which then finishes and counts. With enable a new sweep starts."""
        if self.enable and phase == UPDATE:
            self._complete()
        self.enable = False
        if enable:
            self.start()

    def gap(self, stream, flush=False, phase=READING, written=0):
        """A gap-flagged tap sample of stream.

        A plain gap on the snapshot stream restarts the sweep unless it meets the table update,
        which then finishes and counts. A flush gap empties the stream's table and restarts the
        sweep in every phase. One that meets the update cuts it short after written peaks, whose
        seeds and NEW bit stay. A gap on the other stream acts on that stream's table only.
        """
        lost = False
        discarded = "none"
        if stream != self.snap_stream or not self.enable:
            if flush:
                lost = self._empty(stream)
        elif not flush and phase == UPDATE:
            self._complete()
        else:
            if flush and phase == UPDATE:
                new, _, seeded = self.tables[stream].update(self.found.peaks, written)
                self.status |= STATUS_NEW[stream] * new
                self.seeds += [(stream, t) for t in seeded]
            if flush:
                lost = self._empty(stream)
            discarded = "restarted"
            self.requests += 1
        self.gaps.append(GapEvent(len(self.gaps), lost, discarded, flush, stream != self.snap_stream))
        return self.gaps[-1]

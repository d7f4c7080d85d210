"""Bit-accurate loop assist: discriminators, loop filters, lock detectors, bit sync, time base, hand-off."""
import copy
from dataclasses import dataclass, field

from . import tickorder

MASK32 = 0xFFFFFFFF
MOD56 = 1 << 56
ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
LOW15, HIGH15 = -16384, 16383
RESULT_NONE, TAKEN, BUSY_CH, LATE, NO_REPORT, NO_PEAK, RANGE, MODE = range(8)
QUEUE_DEPTH = 32
# dump flag [4], set on a dump that holds slewed samples of a code jump
JUMP_FLAG = 0x10
TICKS_PER_SAMPLE = {0: 10, 1: 5, 2: 1}

# C/N0 in dB-Hz: round(4096 × log2(1 + (m + 0.5) / 64)) and round(2560 × log10(1000 / T)) for T = 1..20
LOG2_FRAC = (
    46, 137, 226, 315, 402, 487, 572, 655, 737, 818, 898, 977, 1054, 1131, 1207, 1282,
    1355, 1428, 1500, 1572, 1642, 1712, 1780, 1848, 1915, 1982, 2047, 2112, 2177, 2240, 2303, 2365,
    2427, 2488, 2548, 2608, 2667, 2725, 2783, 2841, 2897, 2954, 3009, 3065, 3119, 3174, 3227, 3280,
    3333, 3386, 3437, 3489, 3540, 3590, 3640, 3690, 3739, 3788, 3836, 3885, 3932, 3979, 4026, 4073)
CN_T = (7680, 6909, 6459, 6139, 5891, 5688, 5517, 5368, 5237, 5120,
        5014, 4917, 4828, 4746, 4669, 4597, 4530, 4467, 4406, 4349)
DB_PER_LOG2 = 12330
CN0_MAX = 65535


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def norm_shift(values):
    """Smallest s in 0..17 with every value >> s inside 15 bits."""
    for s in range(18):
        if all(LOW15 <= (v >> s) <= HIGH15 for v in values):
            return s
    return 17


def cordic(x0, y0):
    """Vectoring CORDIC on 15-bit inputs: (angle in 2^-16 cycle folded to a half turn, magnitude)."""
    if x0 == 0 and y0 == 0:
        return 0, 0
    x, y = (-x0, -y0) if x0 < 0 else (x0, y0)
    z = 0
    for i, angle in enumerate(ANGLES):
        if y >= 0:
            x, y, z = signed(x + (y >> i), 18), signed(y - (x >> i), 18), z + angle
        else:
            x, y, z = signed(x - (y >> i), 18), signed(y + (x >> i), 18), z - angle
    return signed(z, 16), x & 0x1FFFF


def log2_q12(x):
    """log2 of a positive integer in 1/4096, from its leading one and the six bits after it."""
    e = x.bit_length() - 1
    m = ((x << 6) >> e) - 64
    return 4096 * e + LOG2_FRAC[m]


def dump_offset(ms):
    """10 log10(1000 / T) in 1/256 dB; the tracking unit sends 1 to 20 ms, anything else counts as 20."""
    return CN_T[ms - 1] if 1 <= ms <= 20 else CN_T[19]


def cn0_dbhz(num, den, ms):
    """A closed window's CN0: C/N0 in dB-Hz as unsigned Q8.8."""
    if den <= 0:
        return CN0_MAX
    if num == 0:
        return 0
    ratio = ((log2_q12(num) - log2_q12(den)) * DB_PER_LOG2 + 32768) >> 16
    return min(max(ratio + dump_offset(ms), 0), CN0_MAX)


def dll_error(m_early, m_late):
    total = m_early + m_late
    if total == 0:
        return 0
    q = min(abs(m_early - m_late) * 2**15 // total, 32767)
    return q if m_early >= m_late else -q


@dataclass
class Coefficients:
    ck1: int = 0
    ck2: int = 0
    ckf: int = 0
    cg: int = 0
    dk1: int = 0
    dk2: int = 0
    dg: int = 0

    def words(self):
        """CARR_K, CARR_F and CODE_K register values."""
        return ((self.ck1 & 0xFFFF) | (self.ck2 & 0xFFFF) << 16,
                (self.ckf & 0xFFFF) | self.cg << 16 | self.dg << 24,
                (self.dk1 & 0xFFFF) | (self.dk2 & 0xFFFF) << 16)


@dataclass
class Settings:
    pl_on: int = 0x800
    pl_off: int = 0x1000
    pl_shift: int = 3
    cn_log2w: int = 5
    bs_min: int = 8
    cn_on: int = 0x2100
    cn_off: int = 0x1E00

    @property
    def window(self):
        return 1 << min(max(self.cn_log2w, 2), 8)

    @property
    def bitsync_min(self):
        return self.bs_min or 1


@dataclass
class ChannelState:
    gen: int = None
    w_carr: int = 0
    w_code: int = 0
    prev: tuple = None
    prev_sign: int = 0
    lock_avg: int = 16384
    plock: bool = False
    clock: bool = False
    cn_count: int = 0
    cn_shift: int = 0
    s1: int = 0
    s2: int = 0
    s3: int = 0
    cn0: int = 0
    bins: list = field(default_factory=lambda: [0] * 20)
    total: int = 0
    bitsync: int = None


@dataclass
class Outcome:
    """What one dump did: the NCO update, the discriminator values and the events."""

    stale: bool = False
    gap: bool = False
    update: tuple = None
    e_p: int = 0
    e_f: int = 0
    e_d: int = 0
    events: list = field(default_factory=list)
    bitsync: int = None
    side_peak: object = None


class LoopAssist:
    def __init__(self, settings=None):
        self.settings = settings or Settings()
        self.coefficients = [Coefficients() for _ in range(24)]
        self.override = 0
        self.state = [ChannelState() for _ in range(24)]
        self.noted = [None] * 24
        self.counts = dict(stale=0, gap=0, dumps=0)
        self.monitor = SidePeakMonitor()

    def bump_override(self, channel, trk_gen):
        """An OVERRIDE change of the channel: note the generation it leads to."""
        base = self.noted[channel] if self.noted[channel] is not None else trk_gen
        self.noted[channel] = (base + 1) % 16

    def bump(self, channel, trk_gen, override=True):
        """A generation bump sent to the tracking unit; only OVERRIDE changes send one."""
        if override:
            self.bump_override(channel, trk_gen)

    def handoff_taken(self, channel):
        self.noted[channel] = None

    def handle(self, dump, trk_gen):
        """One dump from the queue; trk_gen is the channel's generation as it leaves the queue.

        ``dump`` has ch, gen, ms, flags, epoch (the epoch its first sample was taken at),
        lost (it follows a dump of its channel dropped at a full queue), e_i, e_q, p_i,
        p_q, l_i, l_q, carr_freq and code_freq.
        """
        if getattr(dump, "epoch", None) is None:
            raise ValueError("a dump must carry the epoch of its first sample")
        out = Outcome()
        self.counts["dumps"] += 1
        out.side_peak = self.monitor.handle(dump, trk_gen, self.override >> dump.ch & 1)
        st = self.state[dump.ch]
        if dump.gen != trk_gen:
            self.counts["stale"] += 1
            out.stale = True
            return out
        settings = self.settings
        if st.gen is None or st.gen != dump.gen:
            fresh = ChannelState(gen=dump.gen, w_carr=(dump.carr_freq << 24) % MOD56,
                                 w_code=(dump.code_freq << 24) % MOD56)
            if st.gen is not None and self.noted[dump.ch] == dump.gen:
                # a generation that an OVERRIDE change began keeps bit sync
                fresh.bins, fresh.total, fresh.bitsync = st.bins, st.total, st.bitsync
            self.noted[dump.ch] = None
            st = self.state[dump.ch] = fresh
        ms = dump.ms
        if dump.flags & 1:
            self.counts["gap"] += 1
            out.gap = True
            st.prev = None
            return out
        if getattr(dump, "lost", False):
            # the dump before it was dropped, so it has no previous prompt
            st.prev = None

        # discriminators
        s_p = norm_shift((dump.p_i, dump.p_q))
        i_n, q_n = dump.p_i >> s_p, dump.p_q >> s_p
        e_p, _ = cordic(i_n, q_n)
        e_f = 0
        if st.prev is not None and st.prev[2] == ms:
            i_p, q_p = st.prev[0], st.prev[1]
            cross = i_p * q_n - q_p * i_n
            dot = i_p * i_n + q_p * q_n
            s_f = norm_shift((dot, cross))
            e_f, _ = cordic(dot >> s_f, cross >> s_f)
        s_el = norm_shift((dump.e_i, dump.e_q, dump.l_i, dump.l_q))
        _, m_e = cordic(dump.e_i >> s_el, dump.e_q >> s_el)
        _, m_l = cordic(dump.l_i >> s_el, dump.l_q >> s_el)
        e_d = dll_error(m_e, m_l)
        out.e_p, out.e_f, out.e_d = e_p, e_f, e_d

        # filters
        if not self.override >> dump.ch & 1:
            k = self.coefficients[dump.ch]
            st.w_carr = (st.w_carr + ((e_p * k.ck2) << k.cg) + ((e_f * k.ckf) << k.cg)) % MOD56
            carr = ((st.w_carr + ((e_p * k.ck1) << k.cg) + 2**23) >> 24) & MASK32
            st.w_code = (st.w_code + ((e_d * k.dk2) << k.dg)) % MOD56
            code = ((st.w_code + ((e_d * k.dk1) << k.dg) + 2**23) >> 24) & MASK32
            out.update = (carr, code)

        # phase lock
        st.lock_avg = (st.lock_avg + ((abs(e_p) - st.lock_avg) >> settings.pl_shift)) & 0x7FFF
        if not st.plock and st.lock_avg < settings.pl_on:
            st.plock = True
            out.events.append("lock")
        elif st.plock and st.lock_avg > settings.pl_off:
            st.plock = False
            out.events.append("loss")

        # C/N0
        if st.cn_count == 0:
            st.cn_shift = s_p
        i_w = min(max(dump.p_i >> st.cn_shift, LOW15), HIGH15)
        q_w = min(max(dump.p_q >> st.cn_shift, LOW15), HIGH15)
        st.s1 += abs(i_w)
        st.s2 += i_w * i_w + q_w * q_w
        # Q with the sign of I, so that its mean, a static phase error, is not counted as noise
        st.s3 += q_w if i_w >= 0 else -q_w
        st.cn_count += 1
        window = settings.window
        if st.cn_count >= window:
            num = st.s1 * st.s1
            den = st.s2 * window - num - st.s3 * st.s3
            st.cn0 = cn0_dbhz(num, den, ms)
            st.cn_count, st.s1, st.s2, st.s3 = 0, 0, 0, 0
            if st.cn0 >= settings.cn_on:
                st.clock = True
            elif st.cn0 < settings.cn_off and st.clock:
                st.clock = False
                out.events.append("cn_loss")

        # bit sync
        if dump.flags & 2 and st.bitsync is None:
            # a symbol-length dump is on its symbol edge already, so it is the decision, with no edge sent
            st.bitsync = 0
            out.events.append("bitsync")
        sign = 1 if dump.p_i < 0 else 0
        counts = (ms == 1 and not dump.flags & 3 and st.prev is not None and st.prev[2] == 1
                  and st.bitsync is None)
        if counts and sign != st.prev_sign:
            edge = dump.epoch % 20
            st.bins[edge] += 1
            st.total += 1
            if st.bins[edge] >= settings.bitsync_min and 2 * st.bins[edge] > st.total:
                st.bitsync = edge
                out.bitsync = edge
                out.events.append("bitsync")
            elif st.total >= 255:
                st.bins, st.total = [0] * 20, 0

        # history
        st.prev = (i_n, q_n, ms)
        st.prev_sign = sign
        return out


@dataclass
class SidePeakEvent:
    direction: int
    override: bool
    jump: tuple = None


@dataclass
class SpmWindow:
    gen: int
    shift: int
    count: int = 0
    s_ve: int = 0
    s_vl: int = 0
    s_p: int = 0


@dataclass
class SpmStatus:
    events: int = 0
    direction: int = 0
    override: bool = False

    def word(self):
        return self.events | self.direction << 8 | int(self.override) << 9


def spm_shift(values):
    """Smallest s in 0..19 with every value >> s inside [-4,096, 4,095], two bits under the power range."""
    for s in range(20):
        if all(-4096 <= (v >> s) <= 4095 for v in values):
            return s
    return 19


def spm_power(i, q, shift):
    i = min(max(i >> shift, LOW15), HIGH15)
    q = min(max(q >> shift, LOW15), HIGH15)
    return i * i + q * q


def side_wins(s_ve, s_vl, s_p, margin):
    """0 when VE wins, 1 when VL wins, None when neither; the larger sum when both, VE on a tie."""
    bar = (256 + margin) * s_p
    ve_wins, vl_wins = 256 * s_ve > bar, 256 * s_vl > bar
    if not (ve_wins or vl_wins):
        return None
    return 1 if vl_wins and (not ve_wins or s_vl > s_ve) else 0


class SidePeakMonitor:
    """Per channel: |VE|², |VL|² and |P|² summed over a window of dumps, against a margin."""

    def __init__(self):
        self.config = [(False, 1, 0)] * 24
        self.windows = [None] * 24
        self.waiting = [None] * 24
        self.status = [SpmStatus() for _ in range(24)]
        self.irq = False

    def configure(self, channel, on=True, window=1, margin=0):
        self.config[channel] = (bool(on), window & 0xFF, margin & 0xFF)

    def cfg_word(self, channel):
        on, window, margin = self.config[channel]
        return int(on) | window << 8 | margin << 16

    def handle(self, dump, trk_gen, override):
        """One dump as it leaves the queue; returns a SidePeakEvent when a side won."""
        c = dump.ch
        on, window, margin = self.config[c]

        # waiting for its own jump
        if self.waiting[c] is not None:
            if dump.gen == self.waiting[c] and not dump.flags & JUMP_FLAG:
                self.windows[c] = None
                return None
            self.waiting[c] = None

        if dump.gen != trk_gen:
            self.windows[c] = None
            return None
        if not on or not getattr(dump, "boc", False) or dump.flags & 0x11:
            self.windows[c] = None
            return None
        sums = (dump.ve_i, dump.ve_q, dump.vl_i, dump.vl_q, dump.p_i, dump.p_q)
        w = self.windows[c]
        if w is None or w.gen != dump.gen or getattr(dump, "lost", False):
            w = self.windows[c] = SpmWindow(gen=dump.gen, shift=spm_shift(sums))
        w.s_ve += spm_power(dump.ve_i, dump.ve_q, w.shift)
        w.s_vl += spm_power(dump.vl_i, dump.vl_q, w.shift)
        w.s_p += spm_power(dump.p_i, dump.p_q, w.shift)
        w.count += 1
        if w.count < (window or 1):
            return None
        self.windows[c] = None
        direction = side_wins(w.s_ve, w.s_vl, w.s_p, margin)
        if direction is None:
            return None
        st = self.status[c]
        st.events = min(st.events + 1, 255)
        st.direction = direction
        st.override = bool(override)
        self.irq = True
        jump = None
        if not override:
            jump = (c, w.gen, direction)
            self.waiting[c] = w.gen
        return SidePeakEvent(direction=direction, override=bool(override), jump=jump)


class DumpQueue:
    """The 32-entry dump queue with its per-channel lost and jump flags and the HOLD bit."""

    def __init__(self):
        self.entries = []
        self.lost = [False] * 24
        self.jump = [False] * 24
        self.hold = False
        self.dropped = 0

    def push(self, dump):
        """A dump enters; returns False when it is dropped at a full queue.

        A dropped dump with the JUMP flag passes the flag on to its channel's next dump that enters,
        which is queued as a copy so that the dump itself keeps the flags it was sent with."""
        if len(self.entries) >= QUEUE_DEPTH:
            self.dropped += 1
            self.lost[dump.ch] = True
            if dump.flags & JUMP_FLAG:
                self.jump[dump.ch] = True
            return False
        dump.lost = self.lost[dump.ch]
        self.lost[dump.ch] = False
        entry = dump
        if self.jump[dump.ch]:
            entry = copy.copy(dump)
            entry.flags = dump.flags | JUMP_FLAG
            self.jump[dump.ch] = False
        self.entries.append(entry)
        return True

    def take(self):
        if self.hold or not self.entries:
            return None
        return self.entries.pop(0)


# time base

def first_epoch(start):
    """EPOCH_START rounded up to a tick that is 9 modulo 10, in tick order (past the wrap too)."""
    return tickorder.grid_round(start)


def epoch_ticks(start, period, count):
    """The epochs from EPOCH_START, each 10 x EPOCH_PERIOD ticks on along the 9-modulo-10 grid."""
    period = period or 1
    ticks = [first_epoch(start)]
    while len(ticks) < count:
        ticks.append(tickorder.grid_add(ticks[-1], 10 * period))
    return ticks[:count]


# hand-off

@dataclass
class JobFields:
    start_tick: int
    rate: int
    carr_freq: int
    carr_rate: int
    point_rate: int
    chip_rate: int
    gen_len: int
    segment: int = 0
    segments: int = 0
    log2n: int = 0
    win_start: int = 0


@dataclass
class HandOff:
    result: int
    tick: int = 0
    chip: int = 0
    code_phase: int = 0
    code_freq: int = 0
    carr_freq: int = 0
    carr_phase: int = 0


def start_tick(t_cmd, margin):
    return first_epoch(tickorder.wrap(t_cmd + margin))


def code_point(job, point):
    """The peak's code-phase point p: the report's point, or in a segmented job its window index c from
    WIN_START around the code period of S x N/2 points."""
    if not job.segment:
        return point
    return (job.win_start + point) % (job.segments * 2 ** (job.log2n - 1))


def handoff(job, ref_tick, point, carrier, t_start, ratio):
    """Start words for a peak of a report (its point, or its window index in a segmented job), as the loop
    assist computes them."""
    r = TICKS_PER_SAMPLE[job.rate]
    length = job.gen_len + 1
    modulus = length << 32
    s_ref = ((ref_tick - job.start_tick) % 2**48) // r
    s_fwd = ((t_start - ref_tick) % 2**48) // r
    if s_ref >= 2**32 or s_fwd >= 2**32:
        return HandOff(result=RANGE)
    f_pk = signed(carrier, 32)
    rate = signed(job.carr_rate, 32)
    f_ref = (f_pk + ((rate * s_ref) >> 16)) & MASK32
    f_start = (f_ref + ((rate * s_fwd) >> 16)) & MASK32
    c_job = ((job.point_rate * job.chip_rate) >> 24) & MASK32
    job_carr = signed(job.carr_freq, 32)
    c_ref = (c_job + ((ratio * signed(f_ref - job_carr, 32)) >> 32)) & MASK32
    c_start = (c_job + ((ratio * signed(f_start - job_carr, 32)) >> 32)) & MASK32
    c_mid = (c_ref + c_start) // 2
    x = (2 * code_point(job, point) + 1) * job.chip_rate * 8
    phase = ((c_mid * s_fwd) % modulus - x % modulus) % modulus
    return HandOff(result=TAKEN, tick=t_start, chip=phase >> 32, code_phase=phase & MASK32, code_freq=c_start,
                   carr_freq=f_start, carr_phase=0)
